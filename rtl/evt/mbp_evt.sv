// ============================================================================
// mbp_evt.sv  Trigger unit and interrupt controller with EVT page
// ============================================================================

module mbp_evt
  import mbp_pkg::*;
  import mbp_evt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic core_rst_i,

    mbp_regbus_if.slave regbus,
    mbp_evt_if.sink     evt,
    mbp_job_if.evt      job,
    mbp_irq_if.sink     irq,

    output logic irq_o
);

  // ==========================================================================
  // Register decode
  // ==========================================================================
  logic [PAGE_AW-1:0] offset;
  logic               write;
  logic               read;
  logic               trig_area;
  logic [ TRIG_W-1:0] trig_sel;
  logic [        3:0] trig_reg;
  logic               known;

  assign offset = regbus.addr[PAGE_AW-1:0];
  assign write = regbus.req && regbus.we;
  assign read = regbus.req && !regbus.we;
  assign trig_area = offset[PAGE_AW-1:TRIG_SEL_LSB+TRIG_W]
                  == EVT_TRIG_BASE[PAGE_AW-1:TRIG_SEL_LSB+TRIG_W];
  assign trig_sel = offset[TRIG_SEL_LSB+:TRIG_W];
  assign trig_reg = offset[3:0];

  always_comb begin
    unique case (offset)
      EVT_IRQ_STATUS, EVT_IRQ_EN_HOST, EVT_IRQ_EN_CTL, EVT_GUARD, EVT_ARMED, EVT_MISSED,
          EVT_LATE, EVT_STALE, EVT_JOB, EVT_JOB_LATE:
      known = 1'b1;
      default: known = trig_area && (offset[TRIG_REG_LSB-1:0] == '0);
    endcase
  end

  assign regbus.err = regbus.req && !known;

  // ==========================================================================
  // Trigger table
  // ==========================================================================
  sample_index_t [NUM_TRIGGERS-1:0]                trig_index_q;
  logic          [NUM_TRIGGERS-1:0][CHANNEL_W-1:0] trig_channel_q;
  logic          [NUM_TRIGGERS-1:0][  ENTRY_W-1:0] trig_entry_q;
  logic                                            cfg_write;

  assign cfg_write = write && trig_area && (trig_reg == EVT_TRIG_CFG);

  for (genvar t = 0; t < NUM_TRIGGERS; t++) begin : g_table
    logic selected;

    assign selected = write && trig_area && (trig_sel == TRIG_W'(t));

    always_ff @(posedge clk_i) begin
      if (!rst_ni || core_rst_i) begin
        trig_index_q[t]   <= '0;
        trig_channel_q[t] <= '0;
        trig_entry_q[t]   <= '0;
      end else if (selected) begin
        unique case (trig_reg)
          EVT_TRIG_CFG: trig_channel_q[t] <= regbus.wdata[CFG_CHANNEL+:CHANNEL_W];
          EVT_TRIG_INDEX_LO: trig_index_q[t][XLEN-1:0] <= regbus.wdata;
          EVT_TRIG_INDEX_HI: trig_index_q[t][SAMPLE_INDEX_W-1:XLEN] <= regbus.wdata[INDEX_HI_W-1:0];
          EVT_TRIG_ENTRY: trig_entry_q[t] <= regbus.wdata[ENTRY_LSB+:ENTRY_W];
          default: ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Guard and write-one-to-clear masks
  // ==========================================================================
  logic [     GUARD_W-1:0] guard_q;
  logic [     NUM_IRQ-1:0] status_clear;
  logic [NUM_TRIGGERS-1:0] missed_clear;
  logic [NUM_TRIGGERS-1:0] late_clear;
  logic [NUM_TRIGGERS-1:0] stale_clear;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      guard_q <= '0;
    end else if (write && offset == EVT_GUARD) begin
      guard_q <= regbus.wdata[GUARD_W-1:0];
    end
  end

  assign status_clear = (write && offset == EVT_IRQ_STATUS) ? regbus.wdata[NUM_IRQ-1:0] : '0;
  assign missed_clear = (write && offset == EVT_MISSED) ? regbus.wdata[NUM_TRIGGERS-1:0] : '0;
  assign late_clear   = (write && offset == EVT_LATE) ? regbus.wdata[NUM_TRIGGERS-1:0] : '0;
  assign stale_clear  = (write && offset == EVT_STALE) ? regbus.wdata[NUM_TRIGGERS-1:0] : '0;

  // ==========================================================================
  // Triggers and job start
  // ==========================================================================
  logic [NUM_TRIGGERS-1:0] armed;
  logic [NUM_TRIGGERS-1:0] missed;
  logic [NUM_TRIGGERS-1:0] late;
  logic [NUM_TRIGGERS-1:0] stale;
  logic [      TRIG_W-1:0] job_trig;
  logic [      LATE_W-1:0] job_late;
  logic                    irq_miss;
  logic                    irq_late;
  logic                    irq_stale;

  mbp_evt_trig u_trig (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .core_rst_i    (core_rst_i),
      .stored_i      (evt.stored),
      .sample_index_i(evt.index),
      .next_index_i  (evt.next_index),
      .guard_index_i (evt.guard_index),
      .running_i     (evt.running),
      .trig_index_i  (trig_index_q),
      .trig_channel_i(trig_channel_q),
      .trig_entry_i  (trig_entry_q),
      .guard_i       (guard_q),
      .cfg_write_i   (cfg_write),
      .cfg_trig_i    (trig_sel),
      .cfg_arm_i     (regbus.wdata[CFG_ARM]),
      .missed_clear_i(missed_clear),
      .late_clear_i  (late_clear),
      .stale_clear_i (stale_clear),
      .armed_o       (armed),
      .missed_o      (missed),
      .late_o        (late),
      .stale_o       (stale),
      .job_trig_o    (job_trig),
      .job_late_o    (job_late),
      .irq_miss_o    (irq_miss),
      .irq_late_o    (irq_late),
      .irq_stale_o   (irq_stale),
      .wfi_wait_i    (job.wfi_wait),
      .start_o       (job.start),
      .entry_o       (job.entry),
      .irq_allow_o   (job.irq_allow)
  );

  // ==========================================================================
  // Interrupt controller
  // ==========================================================================
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] status;
  logic [NUM_IRQ-1:0] en_host;
  logic [NUM_IRQ-1:0] en_ctl;

  always_comb begin
    irq_set                 = irq.set;
    irq_set[IRQ_TRIG_MISS]  = irq.set[IRQ_TRIG_MISS] || irq_miss;
    irq_set[IRQ_TRIG_LATE]  = irq.set[IRQ_TRIG_LATE] || irq_late;
    irq_set[IRQ_TRIG_STALE] = irq.set[IRQ_TRIG_STALE] || irq_stale;
  end

  mbp_evt_irq u_irq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .set_i          (irq_set),
      .status_clear_i (status_clear),
      .en_host_write_i(write && offset == EVT_IRQ_EN_HOST),
      .en_ctl_write_i (write && offset == EVT_IRQ_EN_CTL),
      .wdata_i        (regbus.wdata[NUM_IRQ-1:0]),
      .status_o       (status),
      .en_host_o      (en_host),
      .en_ctl_o       (en_ctl),
      .irq_o          (irq_o),
      .irq_ext_o      (job.irq_ext)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================
  logic [XLEN-1:0] read_value;
  logic [XLEN-1:0] trig_value;
  logic [XLEN-1:0] rdata_q;

  always_comb begin
    trig_value = '0;
    unique case (trig_reg)
      EVT_TRIG_CFG: begin
        trig_value[CFG_ARM]                = armed[trig_sel];
        trig_value[CFG_CHANNEL+:CHANNEL_W] = trig_channel_q[trig_sel];
      end
      EVT_TRIG_INDEX_LO: trig_value = trig_index_q[trig_sel][XLEN-1:0];
      EVT_TRIG_INDEX_HI: trig_value[INDEX_HI_W-1:0] = trig_index_q[trig_sel][SAMPLE_INDEX_W-1:XLEN];
      EVT_TRIG_ENTRY: trig_value[ENTRY_LSB+:ENTRY_W] = trig_entry_q[trig_sel];
      default: trig_value = '0;
    endcase
  end

  always_comb begin
    read_value = '0;
    unique case (offset)
      EVT_IRQ_STATUS: read_value[NUM_IRQ-1:0] = status;
      EVT_IRQ_EN_HOST: read_value[NUM_IRQ-1:0] = en_host;
      EVT_IRQ_EN_CTL: read_value[NUM_IRQ-1:0] = en_ctl;
      EVT_GUARD: read_value[GUARD_W-1:0] = guard_q;
      EVT_ARMED: read_value[NUM_TRIGGERS-1:0] = armed;
      EVT_MISSED: read_value[NUM_TRIGGERS-1:0] = missed;
      EVT_LATE: read_value[NUM_TRIGGERS-1:0] = late;
      EVT_STALE: read_value[NUM_TRIGGERS-1:0] = stale;
      EVT_JOB: begin
        read_value[TRIG_W-1:0]  = job_trig;
        read_value[JOB_RUNNING] = job.in_job;
      end
      EVT_JOB_LATE: read_value = job_late;
      default: read_value = trig_area ? trig_value : '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (read && known) begin
      rdata_q <= read_value;
    end else begin
      rdata_q <= '0;
    end
  end

  assign regbus.rdata = rdata_q;

endmodule
