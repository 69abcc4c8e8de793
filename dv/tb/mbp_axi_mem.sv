// ============================================================================
// mbp_axi_mem.sv  AXI4 system memory slave model
// ============================================================================

module mbp_axi_mem #(
    parameter int unsigned        ID_WIDTH        = 4,
    parameter int unsigned        ADDR_WIDTH      = 32,
    parameter int unsigned        MAX_OUTSTANDING = 16,
    parameter logic        [ 3:0] EXPECTED_CACHE  = 4'b0011,
    parameter logic        [ 2:0] EXPECTED_PROT   = 3'b000,
    parameter logic        [31:0] SEED_SALT       = 32'h6d62_7032
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [          63:0] cycle_i,
    input  logic [  ID_WIDTH-1:0] awid_i,
    input  logic [ADDR_WIDTH-1:0] awaddr_i,
    input  logic [           7:0] awlen_i,
    input  logic [           2:0] awsize_i,
    input  logic [           1:0] awburst_i,
    input  logic [           3:0] awcache_i,
    input  logic [           2:0] awprot_i,
    input  logic                  awvalid_i,
    output logic                  awready_o,
    input  logic [         127:0] wdata_i,
    input  logic [          15:0] wstrb_i,
    input  logic                  wlast_i,
    input  logic                  wvalid_i,
    output logic                  wready_o,
    output logic [  ID_WIDTH-1:0] bid_o,
    output logic [           1:0] bresp_o,
    output logic                  bvalid_o,
    input  logic                  bready_i,
    input  logic [  ID_WIDTH-1:0] arid_i,
    input  logic [ADDR_WIDTH-1:0] araddr_i,
    input  logic [           7:0] arlen_i,
    input  logic [           2:0] arsize_i,
    input  logic [           1:0] arburst_i,
    input  logic [           3:0] arcache_i,
    input  logic [           2:0] arprot_i,
    input  logic                  arvalid_i,
    output logic                  arready_o,
    output logic [  ID_WIDTH-1:0] rid_o,
    output logic [         127:0] rdata_o,
    output logic [           1:0] rresp_o,
    output logic                  rlast_o,
    output logic                  rvalid_o,
    input  logic                  rready_i
);

  import mbp_tb_pkg::*;

  localparam int unsigned ROW_SHIFT = 4;
  localparam int unsigned ROW_WIDTH = ADDR_WIDTH - ROW_SHIFT;
  localparam int unsigned MAX_BEATS = 16;
  localparam int unsigned PAGE_BYTES = 4096;

  // Returned with an error response, so a beat wrongly written is recognised
  localparam logic [127:0] ERROR_DATA = {4{32'hBAD0_DA7A}};

  typedef logic [ROW_WIDTH-1:0] row_t;

  typedef struct packed {
    logic [ID_WIDTH-1:0]   id;
    logic [ADDR_WIDTH-1:0] addr;
    logic [7:0]            len;
    logic [1:0]            resp;
  } burst_t;

  // ==========================================================================
  // Storage, settings and statistics
  // ==========================================================================
  logic        [127:0] memory                           [row_t];

  // Percentages of cycles in which a ready is held low or a valid is held back
  int unsigned         aw_stall = 0;
  int unsigned         w_stall = 0;
  int unsigned         ar_stall = 0;
  int unsigned         b_delay = 0;
  int unsigned         r_delay = 0;

  // Error injection, counted from the call that arms it
  int unsigned         read_error_countdown = 0;
  logic        [  1:0] read_error_resp = RESP_SLVERR;
  int unsigned         write_error_countdown = 0;
  logic        [  1:0] write_error_resp = RESP_SLVERR;
  bit                  address_error_read = 1'b0;
  bit                  address_error_write = 1'b0;
  row_t                address_error_row = '0;
  logic        [  1:0] address_error_resp = RESP_SLVERR;

  int unsigned         write_burst_count = 0;
  int unsigned         read_burst_count = 0;
  int unsigned         write_beat_count = 0;
  int unsigned         read_beat_count = 0;
  int unsigned         error_response_count = 0;
  int unsigned         uninitialized_reads = 0;
  int unsigned         max_outstanding_reads = 0;
  int unsigned         max_outstanding_writes = 0;
  int unsigned         max_outstanding_total = 0;

  burst_t              write_bursts                     [    $];
  burst_t              write_responses                  [    $];
  burst_t              read_bursts                      [    $];
  logic        [127:0] write_data                       [    $];
  logic        [ 15:0] write_strobes                    [    $];
  int unsigned         write_beat = 0;
  int unsigned         read_beat = 0;

  logic        [ 31:0] random_state = SEED_SALT;

  initial begin
    int unsigned seed;
    int unsigned percent;
    if ($value$plusargs("tb_seed=%d", seed)) random_state = seed ^ SEED_SALT;
    if (random_state == 0) random_state = SEED_SALT;
    if ($value$plusargs("axi_stall=%d", percent))
      set_backpressure(percent, percent, percent, percent, percent);
    if ($value$plusargs("axi_aw_stall=%d", percent)) aw_stall = percent;
    if ($value$plusargs("axi_w_stall=%d", percent)) w_stall = percent;
    if ($value$plusargs("axi_ar_stall=%d", percent)) ar_stall = percent;
    if ($value$plusargs("axi_b_delay=%d", percent)) b_delay = percent;
    if ($value$plusargs("axi_r_delay=%d", percent)) r_delay = percent;
    check_percentages();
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

  function automatic bit draw(input int unsigned percent);
    if (percent == 0) return 1'b0;
    return (next_random() % 100) < percent;
  endfunction

  function automatic void check_percentages();
    if (aw_stall > 100 || w_stall > 100 || ar_stall > 100 || b_delay > 100 || r_delay > 100) begin
      note_error($sformatf("%m: a backpressure percentage is over 100"));
    end
  endfunction

  function automatic int unsigned outstanding_writes();
    return write_bursts.size() + write_responses.size();
  endfunction

  function automatic int unsigned outstanding_reads();
    return read_bursts.size();
  endfunction

  function automatic void check_burst(input string kind, input logic [ADDR_WIDTH-1:0] addr,
                                      input logic [7:0] len, input logic [2:0] size,
                                      input logic [1:0] burst, input logic [3:0] cache,
                                      input logic [2:0] prot);
    string where = $sformatf("%m: %s burst 0x%h at cycle %0d", kind, addr, cycle_i);
    if (32'(len) + 1 > MAX_BEATS) begin
      note_error($sformatf("%s: burst length %0d beats is over %0d", where, len + 1, MAX_BEATS));
    end
    if (size !== SIZE_16_BYTES) note_error($sformatf("%s: size %0d is not 16 bytes", where, size));
    if (burst !== BURST_INCR) note_error($sformatf("%s: burst type %0d is not INCR", where, burst));
    if (addr[ROW_SHIFT-1:0] != 0) note_error($sformatf("%s: address not 16-byte aligned", where));
    if (32'(addr % PAGE_BYTES) + (32'(len) + 1) * 16 > PAGE_BYTES) begin
      note_error($sformatf("%s: %0d beats cross a 4 KiB boundary", where, len + 1));
    end
    if (cache !== EXPECTED_CACHE) note_error($sformatf("%s: cache 0x%h", where, cache));
    if (prot !== EXPECTED_PROT) note_error($sformatf("%s: prot 0x%h", where, prot));
  endfunction

  function automatic row_t row_of(input logic [ADDR_WIDTH-1:0] addr);
    return row_t'(addr >> ROW_SHIFT);
  endfunction

  // ==========================================================================
  // Write path
  // ==========================================================================
  function automatic void accept_write_address();
    burst_t burst;
    check_burst("write", awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i);
    burst.id   = awid_i;
    burst.addr = awaddr_i;
    burst.len  = awlen_i;
    burst.resp = RESP_OKAY;
    write_bursts.push_back(burst);
    write_burst_count++;
  endfunction

  function automatic void accept_write_beat();
    burst_t burst = write_bursts[0];
    string where = $sformatf(
        "%m: write burst 0x%h beat %0d at cycle %0d", burst.addr, write_beat, cycle_i
    );
    if (write_beat > 32'(burst.len)) begin
      note_error($sformatf("%s: write data beyond the burst of %0d beats", where, burst.len + 1));
    end else begin
      write_data.push_back(wdata_i);
      write_strobes.push_back(wstrb_i);
      if (write_beat == 32'(burst.len) && !wlast_i) begin
        note_error($sformatf("%s: wlast low on the last beat", where));
      end
      if (write_beat < 32'(burst.len) && wlast_i) begin
        note_error($sformatf("%s: wlast before the last beat", where));
      end
    end
    write_beat++;
    write_beat_count++;
    if (wlast_i) close_write_burst();
  endfunction

  // A burst that gets an error response leaves memory unchanged
  function automatic void close_write_burst();
    burst_t burst = write_bursts.pop_front();
    burst.resp = RESP_OKAY;
    if (write_error_countdown > 0) begin
      write_error_countdown--;
      if (write_error_countdown == 0) burst.resp = write_error_resp;
    end
    if (address_error_write) begin
      for (int unsigned beat = 0; beat < write_data.size(); beat++) begin
        if (row_of(burst.addr) + row_t'(beat) == address_error_row) burst.resp = address_error_resp;
      end
    end
    if (burst.resp == RESP_OKAY) begin
      for (int unsigned beat = 0; beat < write_data.size(); beat++) begin
        write_row_strobed(row_of(burst.addr) + row_t'(beat), write_data[beat], write_strobes[beat]);
      end
    end else begin
      error_response_count++;
    end
    write_responses.push_back(burst);
    write_data.delete();
    write_strobes.delete();
    write_beat = 0;
  endfunction

  // Bytes of a new row that no strobe covers are zero
  function automatic void write_row_strobed(input row_t row, input logic [127:0] data,
                                            input logic [15:0] strobes);
    logic [127:0] value;
    if (strobes == '0) return;
    value = memory.exists(row) ? memory[row] : '0;
    for (int byte_index = 0; byte_index < 16; byte_index++) begin
      if (strobes[byte_index]) value[8*byte_index+:8] = data[8*byte_index+:8];
    end
    memory[row] = value;
  endfunction

  // ==========================================================================
  // Read path
  // ==========================================================================
  function automatic void accept_read_address();
    burst_t burst;
    check_burst("read", araddr_i, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i);
    burst.id   = arid_i;
    burst.addr = araddr_i;
    burst.len  = arlen_i;
    burst.resp = RESP_OKAY;
    read_bursts.push_back(burst);
    read_burst_count++;
  endfunction

  function automatic void present_read_beat();
    burst_t burst = read_bursts[0];
    row_t row = row_of(burst.addr) + row_t'(read_beat);
    logic [1:0] resp = RESP_OKAY;
    logic [127:0] data = '0;

    if (memory.exists(row)) data = memory[row];
    else uninitialized_reads++;
    if (read_error_countdown > 0) begin
      read_error_countdown--;
      if (read_error_countdown == 0) resp = read_error_resp;
    end
    if (address_error_read && row == address_error_row) resp = address_error_resp;
    if (resp != RESP_OKAY) begin
      data = ERROR_DATA;
      error_response_count++;
    end

    rvalid_o <= 1'b1;
    rid_o    <= burst.id;
    rdata_o  <= data;
    rresp_o  <= resp;
    rlast_o  <= read_beat == 32'(burst.len);
  endfunction

  function automatic void retire_read_beat();
    read_beat_count++;
    if (rlast_o) begin
      void'(read_bursts.pop_front());
      read_beat = 0;
    end else begin
      read_beat++;
    end
  endfunction

  // ==========================================================================
  // Channel engine
  // ==========================================================================
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      write_bursts.delete();
      write_responses.delete();
      read_bursts.delete();
      write_data.delete();
      write_strobes.delete();
      write_beat = 0;
      read_beat  = 0;
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      bvalid_o  <= 1'b0;
      arready_o <= 1'b0;
      rvalid_o  <= 1'b0;
      rlast_o   <= 1'b0;
    end else begin
      // Handshakes of the cycle that just ended
      if (awvalid_i && awready_o) accept_write_address();
      if (wvalid_i && wready_o) accept_write_beat();
      if (bvalid_o && bready_i) void'(write_responses.pop_front());
      if (arvalid_i && arready_o) accept_read_address();
      if (rvalid_o && rready_i) retire_read_beat();

      if (outstanding_reads() > max_outstanding_reads) max_outstanding_reads = outstanding_reads();
      if (outstanding_writes() > max_outstanding_writes) begin
        max_outstanding_writes = outstanding_writes();
      end
      if (outstanding_reads() + outstanding_writes() > max_outstanding_total) begin
        max_outstanding_total = outstanding_reads() + outstanding_writes();
      end

      // Next cycle. Data is taken only for an accepted address.
      awready_o <= outstanding_writes() < MAX_OUTSTANDING && !draw(aw_stall);
      arready_o <= outstanding_reads() < MAX_OUTSTANDING && !draw(ar_stall);
      wready_o  <= write_bursts.size() > 0 && !draw(w_stall);

      if (!(bvalid_o && !bready_i)) begin
        if (write_responses.size() > 0 && !draw(b_delay)) begin
          bvalid_o <= 1'b1;
          bid_o    <= write_responses[0].id;
          bresp_o  <= write_responses[0].resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end

      if (!(rvalid_o && !rready_i)) begin
        if (read_bursts.size() > 0 && !draw(r_delay)) present_read_beat();
        else rvalid_o <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Test interface
  // ==========================================================================
  task automatic set_backpressure(input int unsigned aw_percent, input int unsigned w_percent,
                                  input int unsigned ar_percent, input int unsigned b_percent,
                                  input int unsigned r_percent);
    aw_stall = aw_percent;
    w_stall  = w_percent;
    ar_stall = ar_percent;
    b_delay  = b_percent;
    r_delay  = r_percent;
    check_percentages();
  endtask

  // beat = 1 hits the next read beat presented
  task automatic inject_read_error(input int unsigned beat, input logic [1:0] resp = RESP_SLVERR);
    read_error_countdown = beat;
    read_error_resp = resp;
  endtask

  // response = 1 hits the next write burst to complete
  task automatic inject_write_error(input int unsigned response,
                                    input logic [1:0] resp = RESP_SLVERR);
    write_error_countdown = response;
    write_error_resp = resp;
  endtask

  task automatic inject_address_error(input logic [ADDR_WIDTH-1:0] addr,
                                      input logic [1:0] resp = RESP_SLVERR,
                                      input bit on_read = 1'b1, input bit on_write = 1'b1);
    address_error_row   = row_of(addr);
    address_error_resp  = resp;
    address_error_read  = on_read;
    address_error_write = on_write;
  endtask

  task automatic clear_errors();
    read_error_countdown  = 0;
    write_error_countdown = 0;
    address_error_read    = 1'b0;
    address_error_write   = 1'b0;
  endtask

  task automatic clear_statistics();
    write_burst_count      = 0;
    read_burst_count       = 0;
    write_beat_count       = 0;
    read_beat_count        = 0;
    error_response_count   = 0;
    uninitialized_reads    = 0;
    max_outstanding_reads  = 0;
    max_outstanding_writes = 0;
    max_outstanding_total  = 0;
  endtask

  function automatic logic [127:0] peek(input logic [ADDR_WIDTH-1:0] addr);
    row_t row = row_of(addr);
    return memory.exists(row) ? memory[row] : 'x;
  endfunction

  function automatic void poke(input logic [ADDR_WIDTH-1:0] addr, input logic [127:0] data);
    memory[row_of(addr)] = data;
  endfunction

  function automatic bit row_exists(input logic [ADDR_WIDTH-1:0] addr);
    return memory.exists(row_of(addr));
  endfunction

  // Image files hold 128-bit rows, and the @ index of a row is its byte
  // address divided by 16.
  task automatic load(input string path);
    hex_word_t image[longint unsigned];
    int words = read_hex_file(path, 128, image);
    if (words < 0) return;
    foreach (image[index]) begin
      if ((index >> ROW_WIDTH) != 0) begin
        note_error($sformatf("%m: row 0x%0h of %s is outside the address space", index, path));
        return;
      end
      memory[row_t'(index)] = image[index];
    end
    $display("%m: %0d rows loaded from %s", words, path);
  endtask

  task automatic dump(input string path);
    int file = $fopen(path, "w");
    if (file == 0) begin
      note_error($sformatf("%m: cannot write %s", path));
      return;
    end
    foreach (memory[row]) $fdisplay(file, "@%0h %032h", row, memory[row]);
    $fclose(file);
  endtask

  // The expected image holds every row that memory must hold at the end, so
  // a row written where none was expected is a mismatch too.
  task automatic compare(input string path, output int unsigned mismatches);
    hex_word_t expected[longint unsigned];
    int words = read_hex_file(path, 128, expected);
    mismatches = 0;
    if (words < 0) begin
      mismatches = 1;
      return;
    end

    foreach (expected[index]) begin
      if ((index >> ROW_WIDTH) != 0 || !memory.exists(row_t'(index))) begin
        $display("%m: row 0x%0h (address 0x%0h) missing, expected %032h", index,
                 index << ROW_SHIFT, expected[index]);
        mismatches++;
      end else if (memory[row_t'(index)] !== expected[index]) begin
        $display("%m: row 0x%0h (address 0x%0h) is %032h, expected %032h", index,
                 index << ROW_SHIFT, memory[row_t'(index)], expected[index]);
        mismatches++;
      end
    end

    foreach (memory[row]) begin
      if (!expected.exists(longint'(row))) begin
        $display("%m: row 0x%0h (address 0x%0h) is %032h, expected no row", row,
                 longint'(row) << ROW_SHIFT, memory[row]);
        mismatches++;
      end
    end

    if (mismatches > 0) begin
      note_error($sformatf("%m: %0d rows differ from %s", mismatches, path));
    end
  endtask

endmodule
