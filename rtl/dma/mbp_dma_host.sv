// ============================================================================
// mbp_dma_host.sv  AXI4-Lite host slave for TCM windows and registers
// ============================================================================

// One write and one read are held at a time. The engine serves one access
// per turn and alternates between reads and writes when both wait.
module mbp_dma_host
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic core_in_reset_i,

    // AXI4-Lite slave
    input  logic [HOST_AW-1:0] s_axil_awaddr_i,
    input  logic               s_axil_awvalid_i,
    output logic               s_axil_awready_o,
    input  logic [   XLEN-1:0] s_axil_wdata_i,
    input  logic [        3:0] s_axil_wstrb_i,
    input  logic               s_axil_wvalid_i,
    output logic               s_axil_wready_o,
    output logic [        1:0] s_axil_bresp_o,
    output logic               s_axil_bvalid_o,
    input  logic               s_axil_bready_i,
    input  logic [HOST_AW-1:0] s_axil_araddr_i,
    input  logic               s_axil_arvalid_i,
    output logic               s_axil_arready_o,
    output logic [   XLEN-1:0] s_axil_rdata_o,
    output logic [        1:0] s_axil_rresp_o,
    output logic               s_axil_rvalid_o,
    input  logic               s_axil_rready_i,

    // TCM window, served while the core is in reset
    output logic            tcm_req_o,
    output logic            tcm_we_o,
    output logic [    16:0] tcm_addr_o,
    output logic [XLEN-1:0] tcm_wdata_o,
    output logic [     3:0] tcm_wstrb_o,
    input  logic [XLEN-1:0] tcm_rdata_i,

    // Register bus host port
    output logic              reg_req_o,
    output logic              reg_we_o,
    output logic [REG_AW-1:0] reg_addr_o,
    output logic [  XLEN-1:0] reg_wdata_o,
    input  logic              reg_gnt_i,
    input  logic              reg_err_i,
    input  logic [  XLEN-1:0] reg_rdata_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Register pages that exist; the rest of the register region decodes to nothing
  localparam logic [REG_AW-PAGE_AW-1:0] REG_PAGES = 4'(PAGE_MBX) + 4'd1;

  typedef enum logic [2:0] {
    ENG_IDLE,
    ENG_REG,
    ENG_REG_DATA,
    ENG_TCM_DATA,
    ENG_DONE
  } engine_e;

  typedef enum logic [1:0] {
    REGION_TCM,
    REGION_REG,
    REGION_NONE
  } region_e;

  // Held requests
  logic                  aw_held_q;
  logic    [HOST_AW-1:0] aw_addr_q;
  logic                  w_held_q;
  logic    [   XLEN-1:0] w_data_q;
  logic    [        3:0] w_strb_q;
  logic                  ar_held_q;
  logic    [HOST_AW-1:0] ar_addr_q;
  logic                  b_valid_q;
  logic    [        1:0] b_resp_q;
  logic                  r_valid_q;
  logic    [        1:0] r_resp_q;
  logic    [   XLEN-1:0] r_data_q;

  // Engine
  engine_e               state_q;
  logic                  op_write_q;
  logic    [ REG_AW-1:0] op_addr_q;
  logic    [   XLEN-1:0] op_wdata_q;
  logic    [        1:0] op_resp_q;
  logic                  prefer_read_q;
  logic                  write_ready;
  logic                  read_ready;
  logic                  take_write;
  logic                  take_read;
  logic    [HOST_AW-1:0] take_addr;
  region_e               region;
  logic    [        1:0] check_resp;

  // Nothing is accepted while the slave is in reset
  logic                  alive_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // AXI4-Lite channels
  assign s_axil_awready_o = alive_q && !aw_held_q && !b_valid_q;
  assign s_axil_wready_o = alive_q && !w_held_q && !b_valid_q;
  assign s_axil_arready_o = alive_q && !ar_held_q && !r_valid_q;
  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = b_resp_q;
  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rresp_o = r_resp_q;
  assign s_axil_rdata_o = r_data_q;

  // Turn selection
  assign write_ready = aw_held_q && w_held_q && !b_valid_q;
  assign read_ready = ar_held_q && !r_valid_q;
  assign take_write = (state_q == ENG_IDLE) && write_ready && (!read_ready || !prefer_read_q);
  assign take_read = (state_q == ENG_IDLE) && read_ready && !take_write;
  assign take_addr = take_write ? aw_addr_q : ar_addr_q;

  // Region decode
  always_comb begin
    if (take_addr < HOST_AW'(ITCM_BYTES)) begin
      region = REGION_TCM;
    end else if ((take_addr >= DTCM_BASE) && (take_addr < DTCM_BASE + HOST_AW'(DTCM_BYTES))) begin
      region = REGION_TCM;
    end else if ((take_addr[HOST_AW-1:HOST_AW-2] == REG_BASE[HOST_AW-1:HOST_AW-2])
                 && (take_addr[REG_AW-1:PAGE_AW] < REG_PAGES)) begin
      region = REGION_REG;
    end else begin
      region = REGION_NONE;
    end
  end

  always_comb begin
    check_resp = RESP_OKAY;
    unique case (region)
      REGION_NONE: check_resp = RESP_DECERR;
      REGION_TCM:  check_resp = core_in_reset_i ? RESP_OKAY : RESP_SLVERR;
      default: begin
        if (take_write && (w_strb_q != 4'b1111)) begin
          check_resp = RESP_SLVERR;
        end
      end
    endcase
  end

  // Channel holding registers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      ar_held_q <= 1'b0;
      ar_addr_q <= '0;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr_i;
      end else if (take_write) begin
        aw_held_q <= 1'b0;
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end else if (take_write) begin
        w_held_q <= 1'b0;
      end
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= s_axil_araddr_i;
      end else if (take_read) begin
        ar_held_q <= 1'b0;
      end
    end
  end

  // Access engine
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q       <= ENG_IDLE;
      op_write_q    <= 1'b0;
      op_addr_q     <= '0;
      op_wdata_q    <= '0;
      op_resp_q     <= RESP_OKAY;
      prefer_read_q <= 1'b0;
    end else begin
      unique case (state_q)
        ENG_IDLE: begin
          if (take_write || take_read) begin
            op_write_q    <= take_write;
            op_addr_q     <= take_addr[REG_AW-1:0];
            op_wdata_q    <= w_data_q;
            op_resp_q     <= check_resp;
            prefer_read_q <= take_write;
            if (check_resp != RESP_OKAY) begin
              state_q <= ENG_DONE;
            end else if (region == REGION_TCM) begin
              state_q <= take_write ? ENG_DONE : ENG_TCM_DATA;
            end else begin
              state_q <= ENG_REG;
            end
          end
        end
        ENG_REG: begin
          if (reg_gnt_i) begin
            op_resp_q <= reg_err_i ? RESP_SLVERR : RESP_OKAY;
            state_q   <= op_write_q ? ENG_DONE : ENG_REG_DATA;
          end
        end
        ENG_REG_DATA, ENG_TCM_DATA: state_q <= ENG_DONE;
        ENG_DONE: state_q <= ENG_IDLE;
        default: state_q <= ENG_IDLE;
      endcase
    end
  end

  // Responses
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
      r_valid_q <= 1'b0;
      r_resp_q  <= RESP_OKAY;
      r_data_q  <= '0;
    end else begin
      if (s_axil_bvalid_o && s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end else if ((state_q == ENG_DONE) && op_write_q) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= op_resp_q;
      end
      if (s_axil_rvalid_o && s_axil_rready_i) begin
        r_valid_q <= 1'b0;
      end else if ((state_q == ENG_DONE) && !op_write_q) begin
        r_valid_q <= 1'b1;
        r_resp_q  <= op_resp_q;
      end
      if (state_q == ENG_TCM_DATA) begin
        r_data_q <= tcm_rdata_i;
      end else if (state_q == ENG_REG_DATA) begin
        r_data_q <= reg_rdata_i;
      end else if ((state_q == ENG_IDLE) && take_read) begin
        r_data_q <= '0;
      end
    end
  end

  // TCM access in the turn cycle
  assign tcm_req_o = (take_write || take_read) && (region == REGION_TCM) && (check_resp == RESP_OKAY);
  assign tcm_we_o = take_write;
  assign tcm_addr_o = take_addr[16:0];
  assign tcm_wdata_o = w_data_q;
  assign tcm_wstrb_o = w_strb_q;

  // Register access, held until granted
  assign reg_req_o = (state_q == ENG_REG);
  assign reg_we_o = op_write_q;
  assign reg_addr_o = op_addr_q;
  assign reg_wdata_o = op_wdata_q;

endmodule
