// ============================================================================
// mbp_axil_master.sv  AXI4-Lite host master model
// ============================================================================

module mbp_axil_master #(
    parameter int unsigned ADDR_WIDTH = 18,
    parameter logic [31:0] SEED_SALT = 32'h6d62_7031
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [          63:0] cycle_i,
    output logic [ADDR_WIDTH-1:0] awaddr_o,
    output logic                  awvalid_o,
    input  logic                  awready_i,
    output logic [          31:0] wdata_o,
    output logic [           3:0] wstrb_o,
    output logic                  wvalid_o,
    input  logic                  wready_i,
    input  logic [           1:0] bresp_i,
    input  logic                  bvalid_i,
    output logic                  bready_o,
    output logic [ADDR_WIDTH-1:0] araddr_o,
    output logic                  arvalid_o,
    input  logic                  arready_i,
    input  logic [          31:0] rdata_i,
    input  logic [           1:0] rresp_i,
    input  logic                  rvalid_i,
    output logic                  rready_o
);

  import mbp_tb_pkg::*;

  // ==========================================================================
  // Settings and statistics
  // ==========================================================================
  write_order_e           write_order = ORDER_TOGETHER;
  int unsigned            max_gap = 0;

  int unsigned            write_count = 0;
  int unsigned            read_count = 0;
  int unsigned            abort_count = 0;
  bit                     write_aborted = 1'b0;
  bit                     read_aborted = 1'b0;

  // Cycles of the handshakes of the last transaction on each channel
  longint unsigned        last_aw_cycle = 0;
  longint unsigned        last_w_cycle = 0;
  longint unsigned        last_b_cycle = 0;
  longint unsigned        last_ar_cycle = 0;
  longint unsigned        last_r_cycle = 0;

  logic            [31:0] random_state = SEED_SALT;
  bit                     write_busy = 1'b0;
  bit                     read_busy = 1'b0;
  logic                   write_active = 1'b0;
  logic                   read_active = 1'b0;

  initial begin
    awaddr_o  = '0;
    awvalid_o = 1'b0;
    wdata_o   = '0;
    wstrb_o   = '0;
    wvalid_o  = 1'b0;
    bready_o  = 1'b0;
    araddr_o  = '0;
    arvalid_o = 1'b0;
    rready_o  = 1'b0;
  end

  initial begin
    int unsigned seed;
    string order;
    if ($value$plusargs("tb_seed=%d", seed)) random_state = seed ^ SEED_SALT;
    if (random_state == 0) random_state = SEED_SALT;
    void'($value$plusargs("axil_max_gap=%d", max_gap));
    if ($value$plusargs("axil_order=%s", order)) begin
      case (order)
        "both":  write_order = ORDER_TOGETHER;
        "aw":    write_order = ORDER_AW_FIRST;
        "w":     write_order = ORDER_W_FIRST;
        default: note_error($sformatf("%m: +axil_order=%s is not both, aw or w", order));
      endcase
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned draw_gap();
    if (max_gap == 0) return 0;
    return next_random() % (max_gap + 1);
  endfunction

  task automatic set_write_order(input write_order_e order);
    write_order = order;
  endtask

  task automatic set_max_gap(input int unsigned cycles);
    max_gap = cycles;
  endtask

  task automatic wait_out_of_reset();
    if (!rst_ni) begin
      do @(posedge clk_i); while (!rst_ni);
    end
  endtask

  // Returns on the rising edge that ends cycle target - 1
  task automatic wait_for_cycle(input longint unsigned target, output bit missed);
    do @(posedge clk_i); while (cycle_i + 1 < target);
    missed = cycle_i + 1 != target;
  endtask

  function automatic void check_response(input string kind, input logic [ADDR_WIDTH-1:0] addr,
                                         input bit aborted, input logic [1:0] resp,
                                         input logic [1:0] expected);
    if (aborted) begin
      note_error($sformatf("%m: %s 0x%h was cut off by reset at cycle %0d", kind, addr, cycle_i));
    end else if (resp !== expected) begin
      note_error(
          $sformatf(
          "%m: %s 0x%h response %0d, expected %0d at cycle %0d", kind, addr, resp, expected, cycle_i
          ));
    end
  endfunction

  // ==========================================================================
  // Write channel pair
  // ==========================================================================
  task automatic issue_write(input logic [ADDR_WIDTH-1:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, input bit exact,
                             input longint unsigned start_cycle, output logic [1:0] resp);
    int unsigned aw_wait = 0;
    int unsigned w_wait = 0;
    int unsigned b_wait = 0;
    int unsigned lead;
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    bit missed;

    resp = 2'bxx;
    while (write_busy) @(posedge clk_i);
    write_busy = 1'b1;
    write_aborted = 1'b0;

    if (exact) begin
      wait_for_cycle(start_cycle, missed);
      if (missed) begin
        note_error(
            $sformatf(
            "%m: write 0x%h for cycle %0d found cycle %0d begun", addr, start_cycle, cycle_i + 1));
      end
    end else begin
      wait_out_of_reset();
      repeat (draw_gap()) @(posedge clk_i);
      lead = 1 + draw_gap();
      case (write_order)
        ORDER_AW_FIRST: w_wait = lead;
        ORDER_W_FIRST:  aw_wait = lead;
        default:        ;
      endcase
      b_wait = draw_gap();
    end

    awaddr_o <= addr;
    wdata_o  <= data;
    wstrb_o  <= strb;
    write_active = 1'b1;

    // Address and data
    while (!(aw_done && w_done)) begin
      awvalid_o <= !aw_done && aw_wait == 0;
      wvalid_o  <= !w_done && w_wait == 0;
      @(posedge clk_i);
      if (!rst_ni) begin
        abort_write(addr, exact && cycle_i == start_cycle);
        return;
      end
      if (bvalid_i) begin
        note_error($sformatf(
                   "%m: bvalid before the address and data of 0x%h at cycle %0d", addr, cycle_i));
      end
      if (awvalid_o && awready_i) begin
        aw_done = 1'b1;
        last_aw_cycle = cycle_i;
      end
      if (wvalid_o && wready_i) begin
        w_done = 1'b1;
        last_w_cycle = cycle_i;
      end
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
    end
    awvalid_o <= 1'b0;
    wvalid_o  <= 1'b0;

    // Response
    forever begin
      bready_o <= b_wait == 0;
      @(posedge clk_i);
      if (!rst_ni) begin
        abort_write(addr, 1'b0);
        return;
      end
      if (bvalid_i && bready_o) break;
      if (b_wait > 0) b_wait--;
    end
    resp = bresp_i;
    last_b_cycle = cycle_i;
    bready_o <= 1'b0;
    write_active = 1'b0;
    write_count++;
    write_busy = 1'b0;
  endtask

  task automatic abort_write(input logic [ADDR_WIDTH-1:0] addr, input bit in_start_cycle);
    if (in_start_cycle) begin
      note_error($sformatf("%m: write 0x%h presented in reset at cycle %0d", addr, cycle_i));
    end
    awvalid_o <= 1'b0;
    wvalid_o  <= 1'b0;
    bready_o  <= 1'b0;
    write_active = 1'b0;
    abort_count++;
    write_aborted = 1'b1;
    write_busy = 1'b0;
  endtask

  // ==========================================================================
  // Read channel pair
  // ==========================================================================
  task automatic issue_read(input logic [ADDR_WIDTH-1:0] addr, input bit exact,
                            input longint unsigned start_cycle, output logic [31:0] data,
                            output logic [1:0] resp);
    int unsigned r_wait = 0;
    bit missed;

    data = 'x;
    resp = 2'bxx;
    while (read_busy) @(posedge clk_i);
    read_busy    = 1'b1;
    read_aborted = 1'b0;

    if (exact) begin
      wait_for_cycle(start_cycle, missed);
      if (missed) begin
        note_error(
            $sformatf(
            "%m: read 0x%h for cycle %0d found cycle %0d begun", addr, start_cycle, cycle_i + 1));
      end
    end else begin
      wait_out_of_reset();
      repeat (draw_gap()) @(posedge clk_i);
      r_wait = draw_gap();
    end

    araddr_o <= addr;
    read_active = 1'b1;

    // Address
    arvalid_o <= 1'b1;
    do begin
      @(posedge clk_i);
      if (!rst_ni) begin
        abort_read(addr, exact && cycle_i == start_cycle);
        return;
      end
      if (rvalid_i) begin
        note_error($sformatf("%m: rvalid before the address of 0x%h at cycle %0d", addr, cycle_i));
      end
    end while (!arready_i);
    last_ar_cycle = cycle_i;
    arvalid_o <= 1'b0;

    // Data
    forever begin
      rready_o <= r_wait == 0;
      @(posedge clk_i);
      if (!rst_ni) begin
        abort_read(addr, 1'b0);
        return;
      end
      if (rvalid_i && rready_o) break;
      if (r_wait > 0) r_wait--;
    end
    data = rdata_i;
    resp = rresp_i;
    last_r_cycle = cycle_i;
    rready_o <= 1'b0;
    read_active = 1'b0;
    read_count++;
    read_busy = 1'b0;
  endtask

  task automatic abort_read(input logic [ADDR_WIDTH-1:0] addr, input bit in_start_cycle);
    if (in_start_cycle) begin
      note_error($sformatf("%m: read 0x%h presented in reset at cycle %0d", addr, cycle_i));
    end
    arvalid_o <= 1'b0;
    rready_o  <= 1'b0;
    read_active = 1'b0;
    abort_count++;
    read_aborted = 1'b1;
    read_busy    = 1'b0;
  endtask

  // ==========================================================================
  // Test interface
  // ==========================================================================
  task automatic write(input logic [ADDR_WIDTH-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF, input logic [1:0] expected = RESP_OKAY);
    logic [1:0] resp;
    issue_write(addr, data, strb, 1'b0, 0, resp);
    check_response("write", addr, write_aborted, resp, expected);
  endtask

  task automatic read(input logic [ADDR_WIDTH-1:0] addr, output logic [31:0] data,
                      input logic [1:0] expected = RESP_OKAY);
    logic [1:0] resp;
    issue_read(addr, 1'b0, 0, data, resp);
    check_response("read", addr, read_aborted, resp, expected);
  endtask

  task automatic read_check(input logic [ADDR_WIDTH-1:0] addr, input logic [31:0] expected_data,
                            input logic [31:0] mask = '1, input logic [1:0] expected = RESP_OKAY);
    logic [31:0] data;
    read(addr, data, expected);
    if (!read_aborted && expected == RESP_OKAY && (data & mask) !== (expected_data & mask)) begin
      note_error(
          $sformatf(
          "%m: read 0x%h data 0x%h, expected 0x%h under mask 0x%h", addr, data, expected_data, mask
          ));
    end
  endtask

  // The valids of an exact-cycle access are high from cycle start_cycle on.
  // The slave may still take the address later.
  task automatic write_at(input longint unsigned start_cycle, input logic [ADDR_WIDTH-1:0] addr,
                          input logic [31:0] data, input logic [3:0] strb = 4'hF,
                          input logic [1:0] expected = RESP_OKAY);
    logic [1:0] resp;
    issue_write(addr, data, strb, 1'b1, start_cycle, resp);
    check_response("write", addr, write_aborted, resp, expected);
  endtask

  task automatic read_at(input longint unsigned start_cycle, input logic [ADDR_WIDTH-1:0] addr,
                         output logic [31:0] data, input logic [1:0] expected = RESP_OKAY);
    logic [1:0] resp;
    issue_read(addr, 1'b1, start_cycle, data, resp);
    check_response("read", addr, read_aborted, resp, expected);
  endtask

  // Unchecked forms for tests whose outcome is free or cut off by a reset
  task automatic try_write(input logic [ADDR_WIDTH-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, output logic [1:0] resp);
    issue_write(addr, data, strb, 1'b0, 0, resp);
  endtask

  task automatic try_write_at(input longint unsigned start_cycle, input logic [ADDR_WIDTH-1:0] addr,
                              input logic [31:0] data, input logic [3:0] strb,
                              output logic [1:0] resp);
    issue_write(addr, data, strb, 1'b1, start_cycle, resp);
  endtask

  task automatic try_read(input logic [ADDR_WIDTH-1:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    issue_read(addr, 1'b0, 0, data, resp);
  endtask

  // ==========================================================================
  // Unrequested responses
  // ==========================================================================

  // A transaction may end on this edge before this block runs, so the
  // handshake cycle is excused.
  always @(posedge clk_i) begin
    if (rst_ni && bvalid_i === 1'b1 && !write_active && last_b_cycle != cycle_i) begin
      note_error($sformatf("%m: bvalid with no write outstanding at cycle %0d", cycle_i));
    end
    if (rst_ni && rvalid_i === 1'b1 && !read_active && last_r_cycle != cycle_i) begin
      note_error($sformatf("%m: rvalid with no read outstanding at cycle %0d", cycle_i));
    end
  end

endmodule
