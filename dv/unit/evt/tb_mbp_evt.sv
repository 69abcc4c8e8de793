// ============================================================================
// tb_mbp_evt.sv  Unit testbench of the trigger unit
// ============================================================================

module tb_mbp_evt;
  timeunit 1ns; timeprecision 1ps;

  import mbp_pkg::*;
  import mbp_tb_pkg::*;

  localparam int unsigned NT = NUM_TRIGGERS;
  localparam int unsigned NC = NUM_CHANNELS;
  localparam int unsigned HISTORY = 8;
  localparam logic [47:0] HALF_RANGE = 48'h8000_0000_0000;
  localparam int unsigned RANDOM_CYCLES = 40_000;

  typedef logic [47:0] index_t;

  // ==========================================================================
  // Clock, reset and buses
  // ==========================================================================
  logic        clk;
  logic        rst_n;
  logic [63:0] cycle;
  logic        core_rst;
  logic        irq_o;

  mbp_tb_clkrst u_clkrst (
      .clk_o  (clk),
      .rst_no (rst_n),
      .cycle_o(cycle)
  );

  mbp_watchdog #(
      .DEFAULT_MAX_CYCLES(400_000)
  ) u_watchdog (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  mbp_regbus_if bus ();
  mbp_evt_if evt ();
  mbp_job_if job ();
  mbp_irq_if irq ();

  mbp_evt u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .core_rst_i(core_rst),
      .regbus    (bus),
      .evt       (evt),
      .job       (job),
      .irq       (irq),
      .irq_o     (irq_o)
  );

  // ==========================================================================
  // Register addresses
  // ==========================================================================
  function automatic logic [REG_AW-1:0] page_reg(input logic [PAGE_AW-1:0] offset);
    return {PAGE_EVT, offset};
  endfunction

  function automatic logic [REG_AW-1:0] trig_reg(input int unsigned t, input logic [3:0] field);
    return {PAGE_EVT, EVT_TRIG_BASE + PAGE_AW'(t * EVT_TRIG_STRIDE) + PAGE_AW'(field)};
  endfunction

  // ==========================================================================
  // Index arithmetic modulo 2^48
  // ==========================================================================
  // a is before b when b - a lies in 1 .. 2^47
  function automatic bit index_before(input index_t a, input index_t b);
    index_t distance = b - a;
    return distance != 0 && distance <= HALF_RANGE;
  endfunction

  function automatic bit index_at_or_after(input index_t a, input index_t b);
    return !index_before(a, b);
  endfunction

  // a is more than guard samples ahead of b
  function automatic bit beyond_guard(input index_t a, input index_t b, input int unsigned guard);
    index_t distance = a - b;
    return distance < HALF_RANGE && distance > index_t'(guard);
  endfunction

  // ==========================================================================
  // Front-end model
  // ==========================================================================
  // One slot every 6 cycles per channel. next_index shows the slot's index
  // during the slot and advances after it. A dropped slot advances the count
  // without a stored pulse.
  index_t      fe_count           [NC];
  bit          fe_running         [NC];
  int unsigned fe_phase           [NC];
  int unsigned fe_drop            [NC];
  bit          fe_random_drop = 0;

  initial begin
    evt.stored      = '0;
    evt.index       = '0;
    evt.next_index  = '0;
    evt.guard_index = '0;
    evt.running     = '0;
    for (int ch = 0; ch < NC; ch++) begin
      fe_count[ch]   = '0;
      fe_running[ch] = 1'b0;
      fe_phase[ch]   = ch * 3;
      fe_drop[ch]    = 0;
    end
  end

  function automatic bit fe_slot(input int unsigned ch, input longint unsigned at);
    return fe_running[ch] && (at % CYCLES_PER_SAMPLE == fe_phase[ch]);
  endfunction

  always @(posedge clk) begin : fe_model
    bit slot;
    bit drop;
    for (int ch = 0; ch < NC; ch++) begin
      slot = fe_slot(ch, cycle + 1);
      drop = 1'b0;
      if (slot && fe_drop[ch] > 0) begin
        drop = 1'b1;
        fe_drop[ch]--;
      end else if (slot && fe_random_drop && ($urandom_range(0, 15) == 0)) begin
        drop = 1'b1;
      end
      evt.stored[ch]      <= slot && !drop;
      evt.index[ch]       <= fe_count[ch];
      evt.next_index[ch]  <= fe_count[ch];
      evt.guard_index[ch] <= fe_count[ch];
      evt.running[ch]     <= fe_running[ch];
      if (slot) fe_count[ch] = fe_count[ch] + 1;
    end
  end

  // Cycle in which the sample of index target is stored, if no slot drops
  function automatic longint unsigned fe_cycle_of(input int unsigned ch, input index_t target);
    longint unsigned at = cycle + 1;
    index_t count = fe_count[ch];
    while (1) begin
      if (fe_slot(ch, at)) begin
        if (count == target) return at;
        count++;
      end
      at++;
    end
  endfunction

  // ==========================================================================
  // Controller model
  // ==========================================================================
  // A start ends the wait in the next cycle. The job then runs for
  // ctl_job_length cycles, and the wait resumes in the cycle after.
  int unsigned ctl_job_length = 12;
  int unsigned ctl_left = 0;
  bit          ctl_random_jobs = 0;
  int unsigned ctl_busy_request = 0;

  initial begin
    job.wfi_wait = 1'b0;
    job.in_job   = 1'b0;
  end

  always @(posedge clk) begin
    if (core_rst || !rst_n) begin
      job.wfi_wait <= 1'b0;
      job.in_job   <= 1'b0;
      ctl_left = 3;
    end else if (job.start && job.wfi_wait) begin
      job.wfi_wait <= 1'b0;
      job.in_job   <= 1'b1;
      ctl_left = ctl_random_jobs ? $urandom_range(3, 40) : ctl_job_length;
    end else if (job.wfi_wait && ctl_busy_request > 0) begin
      job.wfi_wait <= 1'b0;
      ctl_left = ctl_busy_request;
      ctl_busy_request = 0;
    end else if (!job.wfi_wait) begin
      if (ctl_left <= 1) begin
        job.wfi_wait <= 1'b1;
        job.in_job   <= 1'b0;
        ctl_left = 0;
      end else begin
        ctl_left--;
      end
    end
  end

  // ==========================================================================
  // Register bus and interrupt sources
  // ==========================================================================
  logic [NUM_IRQ-1:0] irq_pulse = '0;

  initial begin
    bus.req   = 1'b0;
    bus.we    = 1'b0;
    bus.host  = 1'b0;
    bus.addr  = '0;
    bus.wdata = '0;
    irq.set   = '0;
    core_rst  = 1'b1;
  end

  always @(posedge clk) begin
    irq.set <= irq_pulse;
    irq_pulse = '0;
  end

  // Scenario code runs just after a rising edge, never on it, so the models
  // that run on the edge see its changes at the next edge without a race.
  task automatic tick();
    @(posedge clk);
    #0.1;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) tick();
  endtask

  // Returns early in cycle target
  task automatic wait_for_cycle(input longint unsigned target);
    if (cycle > target) begin
      note_error($sformatf("%m: cycle %0d had already begun", target));
    end
    while (cycle < target) tick();
  endtask

  // Returns in the cycle after a slot of channel ch, so the next five cycles
  // store nothing on it
  task automatic wait_after_slot(input int unsigned ch);
    tick();
    while (!fe_slot(ch, cycle - 1)) tick();
  endtask

  // A request fills the current cycle, so calls back to back use
  // consecutive cycles
  task automatic bus_write(input logic [REG_AW-1:0] addr, input logic [XLEN-1:0] data);
    bus.req   = 1'b1;
    bus.we    = 1'b1;
    bus.host  = 1'($urandom_range(0, 1));
    bus.addr  = addr;
    bus.wdata = data;
    tick();
    bus.req = 1'b0;
    bus.we  = 1'b0;
  endtask

  task automatic bus_read(input logic [REG_AW-1:0] addr, output logic [XLEN-1:0] data);
    bus.req   = 1'b1;
    bus.we    = 1'b0;
    bus.host  = 1'($urandom_range(0, 1));
    bus.addr  = addr;
    bus.wdata = $urandom;
    tick();
    bus.req = 1'b0;
    data    = bus.rdata;
  endtask

  task automatic set_trigger(input int unsigned t, input int unsigned ch, input index_t index,
                             input logic [ITCM_AW-1:0] entry);
    bus_write(trig_reg(t, EVT_TRIG_INDEX_LO), index[31:0]);
    bus_write(trig_reg(t, EVT_TRIG_INDEX_HI), {16'd0, index[47:32]});
    bus_write(trig_reg(t, EVT_TRIG_ENTRY), {16'd0, entry});
    bus_write(trig_reg(t, EVT_TRIG_CFG), (ch << 4));
  endtask

  task automatic arm(input int unsigned t, input int unsigned ch);
    bus_write(trig_reg(t, EVT_TRIG_CFG), (ch << 4) | 1);
  endtask

  task automatic check_read(input logic [REG_AW-1:0] addr, input logic [XLEN-1:0] mask,
                            input logic [XLEN-1:0] expected, input string what);
    logic [XLEN-1:0] value;
    bus_read(addr, value);
    if ((value & mask) != (expected & mask)) begin
      note_error($sformatf(
                 "%s: read 0x%08h, expected 0x%08h (mask 0x%08h)", what, value, expected, mask));
    end
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================
  typedef struct {
    int unsigned     trig;
    logic [13:0]     entry;
    longint unsigned due;
  } start_t;

  typedef struct {
    bit          valid;
    int unsigned trig;
    bit          arm;
  } cfg_write_t;

  typedef struct {
    index_t             index[NT];
    logic [1:0]         channel[NT];
    logic [13:0]        entry[NT];
    bit                 armed[NT];
    int unsigned        guard;
    bit                 stored[NC];
    index_t sample[NC];
    index_t             next[NC];
    bit                 running[NC];
    bit                 start_pending;
  } snapshot_t;

  // Architectural state
  index_t                        ref_index        [     NT];
  logic            [        1:0] ref_channel      [     NT];
  logic            [       13:0] ref_entry        [     NT];
  bit                            ref_armed        [     NT];
  bit                            ref_missed       [     NT];
  bit                            ref_late         [     NT];
  bit                            ref_stale        [     NT];
  logic            [NUM_IRQ-1:0] ref_status;
  logic            [NUM_IRQ-1:0] ref_en_host;
  logic            [NUM_IRQ-1:0] ref_en_ctl;
  int unsigned                   ref_guard;
  int unsigned                   ref_job_trig;
  logic            [       31:0] ref_job_late;
  bit                            ref_irq;
  start_t                        ref_queue        [      $];
  cfg_write_t                    ref_writes       [HISTORY];
  snapshot_t                     ref_history      [HISTORY];
  logic            [   XLEN-1:0] ref_rdata;
  logic            [PAGE_AW-1:0] ref_read_offset;
  bit                            ref_active = 0;

  // Scoreboard counts and the start log
  int unsigned                   seen_on_time = 0;
  int unsigned                   seen_late = 0;
  int unsigned                   seen_missed = 0;
  int unsigned                   seen_stale = 0;
  int unsigned                   seen_hold = 0;
  int unsigned                   seen_pair = 0;
  longint unsigned               start_cycles     [      $];
  logic            [ITCM_AW-1:0] start_entries    [      $];
  int unsigned                   start_lateness   [      $];

  function automatic void ref_clear_triggers();
    for (int t = 0; t < NT; t++) begin
      ref_index[t]   = '0;
      ref_channel[t] = '0;
      ref_entry[t]   = '0;
      ref_armed[t]   = 1'b0;
      ref_missed[t]  = 1'b0;
      ref_late[t]    = 1'b0;
      ref_stale[t]   = 1'b0;
    end
    for (int h = 0; h < HISTORY; h++) ref_writes[h].valid = 1'b0;
    ref_queue.delete();
    ref_job_trig = 0;
    ref_job_late = '0;
  endfunction

  function automatic void ref_hard_reset();
    ref_clear_triggers();
    ref_status  = '0;
    ref_en_host = '0;
    ref_en_ctl  = '0;
    ref_guard   = 0;
    ref_irq     = 1'b0;
    ref_rdata   = '0;
    for (int h = 0; h < HISTORY; h++) begin
      for (int t = 0; t < NT; t++) ref_history[h].armed[t] = 1'b0;
      for (int ch = 0; ch < NC; ch++) ref_history[h].running[ch] = 1'b0;
    end
  endfunction

  // ARM reads the written value for two cycles after a CFG write
  function automatic bit ref_arm_view(input int unsigned t, input longint unsigned now);
    for (int back = 1; back <= 2; back++) begin
      cfg_write_t write = ref_writes[(now-back)%HISTORY];
      if (write.valid && write.trig == t) return write.arm;
    end
    return ref_armed[t];
  endfunction

  function automatic bit ref_known(input logic [PAGE_AW-1:0] offset);
    if (offset >= EVT_TRIG_BASE && offset < EVT_TRIG_BASE + NT * EVT_TRIG_STRIDE) begin
      return offset[1:0] == 2'b00;
    end
    return offset inside {EVT_IRQ_STATUS, EVT_IRQ_EN_HOST, EVT_IRQ_EN_CTL, EVT_GUARD, EVT_ARMED,
                          EVT_MISSED, EVT_LATE, EVT_STALE, EVT_JOB, EVT_JOB_LATE};
  endfunction

  function automatic logic [XLEN-1:0] ref_read(input logic [PAGE_AW-1:0] offset,
                                               input longint unsigned now);
    logic [XLEN-1:0] value = '0;
    if (offset >= EVT_TRIG_BASE && offset < EVT_TRIG_BASE + NT * EVT_TRIG_STRIDE) begin
      int unsigned t = (offset - EVT_TRIG_BASE) / EVT_TRIG_STRIDE;
      unique case (offset[3:0])
        EVT_TRIG_CFG: value = {26'd0, ref_channel[t], 3'd0, ref_arm_view(t, now)};
        EVT_TRIG_INDEX_LO: value = ref_index[t][31:0];
        EVT_TRIG_INDEX_HI: value = {16'd0, ref_index[t][47:32]};
        EVT_TRIG_ENTRY: value = {16'd0, ref_entry[t], 2'd0};
        default: value = '0;
      endcase
      return value;
    end
    unique case (offset)
      EVT_IRQ_STATUS: value = 32'(ref_status);
      EVT_IRQ_EN_HOST: value = 32'(ref_en_host);
      EVT_IRQ_EN_CTL: value = 32'(ref_en_ctl);
      EVT_GUARD: value = ref_guard;
      EVT_ARMED: for (int t = 0; t < NT; t++) value[t] = ref_arm_view(t, now);
      EVT_MISSED: for (int t = 0; t < NT; t++) value[t] = ref_missed[t];
      EVT_LATE: for (int t = 0; t < NT; t++) value[t] = ref_late[t];
      EVT_STALE: for (int t = 0; t < NT; t++) value[t] = ref_stale[t];
      EVT_JOB: value = {23'd0, job.in_job, 4'd0, 4'(ref_job_trig)};
      EVT_JOB_LATE: value = ref_job_late;
      default: value = '0;
    endcase
    return value;
  endfunction

  // Interrupt guard from the registers and the fired or pending starts two
  // cycles back and the front end three cycles back
  function automatic bit ref_allow(input longint unsigned now);
    snapshot_t regs = ref_history[(now-2)%HISTORY];
    snapshot_t front = ref_history[(now-3)%HISTORY];
    if (regs.start_pending) return 1'b0;
    for (int t = 0; t < NT; t++) begin
      int unsigned ch = regs.channel[t];
      if (regs.armed[t] && front.running[ch] && !beyond_guard(
              regs.index[t], front.next[ch], regs.guard
          )) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // One cycle of the model, run at the edge that ends cycle now
  task automatic ref_cycle(input longint unsigned now);
    snapshot_t               snap;
    logic      [NUM_IRQ-1:0] sets;
    bit                      expect_start;
    start_t                  head;
    logic      [PAGE_AW-1:0] offset;
    bit                      write;

    // Snapshot of this cycle
    for (int t = 0; t < NT; t++) begin
      snap.index[t]   = ref_index[t];
      snap.channel[t] = ref_channel[t];
      snap.entry[t]   = ref_entry[t];
      snap.armed[t]   = ref_arm_view(t, now);
    end
    snap.guard = ref_guard;
    snap.start_pending = ref_queue.size() > 0;
    for (int ch = 0; ch < NC; ch++) begin
      snap.stored[ch]  = evt.stored[ch];
      snap.sample[ch]  = evt.index[ch];
      snap.next[ch]    = evt.next_index[ch];
      snap.running[ch] = evt.running[ch];
    end
    ref_history[now%HISTORY] = snap;

    // Outputs of this cycle
    expect_start = ref_queue.size() > 0 && ref_queue[0].due <= now && job.wfi_wait;
    if (job.start !== expect_start) begin
      note_error($sformatf("cycle %0d: start %b, expected %b", now, job.start, expect_start));
    end
    if (expect_start) begin
      head = ref_queue[0];
      if (job.entry !== {head.entry, 2'b00}) begin
        note_error($sformatf(
                   "cycle %0d: entry 0x%04h, expected 0x%04h (trigger %0d)",
                   now,
                   job.entry,
                   {
                     head.entry, 2'b00
                   },
                   head.trig
                   ));
      end
      if (now == head.due) seen_on_time++;
      else seen_late++;
    end
    if (job.start === 1'b1) begin
      start_cycles.push_back(now);
      start_entries.push_back(job.entry);
      start_lateness.push_back(expect_start ? int'(now - head.due) : -1);
    end
    if (irq_o !== ref_irq) begin
      note_error($sformatf("cycle %0d: irq_o %b, expected %b", now, irq_o, ref_irq));
    end
    if (job.irq_ext !== |(ref_status & ref_en_ctl)) begin
      note_error($sformatf(
                 "cycle %0d: irq_ext %b, expected %b", now, job.irq_ext, |(ref_status & ref_en_ctl)
                 ));
    end
    if (job.irq_allow !== ref_allow(now)) begin
      note_error($sformatf(
                 "cycle %0d: irq_allow %b, expected %b", now, job.irq_allow, ref_allow(now)));
    end
    if (!job.irq_allow) seen_hold++;

    // Register bus
    if (bus.rdata !== ref_rdata) begin
      note_error($sformatf(
                 "cycle %0d: rdata 0x%08h at 0x%03h, expected 0x%08h",
                 now,
                 bus.rdata,
                 ref_read_offset,
                 ref_rdata
                 ));
    end
    offset          = bus.addr[PAGE_AW-1:0];
    write           = bus.req && bus.we;
    ref_rdata       = '0;
    ref_read_offset = offset;
    if (bus.req) begin
      if (bus.err !== !ref_known(offset)) begin
        note_error($sformatf("cycle %0d: err %b for offset 0x%03h", now, bus.err, offset));
      end
      if (!bus.we && ref_known(offset)) ref_rdata = ref_read(offset, now);
    end else if (bus.err !== 1'b0) begin
      note_error($sformatf("cycle %0d: err without a request", now));
    end

    // End of the cycle
    sets    = irq.set;
    ref_irq = |(ref_status & ref_en_host);

    // Clears go first, so a flag set in the same cycle stays set
    for (int t = 0; t < NT; t++) begin
      if (write && offset == EVT_MISSED && bus.wdata[t]) ref_missed[t] = 1'b0;
      if (write && offset == EVT_LATE && bus.wdata[t]) ref_late[t] = 1'b0;
      if (write && offset == EVT_STALE && bus.wdata[t]) ref_stale[t] = 1'b0;
    end

    // Arming writes and samples of two cycles back, against the table as it
    // stood one cycle back
    begin
      cfg_write_t  write_back = ref_writes[(now-2)%HISTORY];
      snapshot_t   sample_at = ref_history[(now-2)%HISTORY];
      snapshot_t   table_at = ref_history[(now-1)%HISTORY];
      int unsigned fired = 0;
      for (int t = 0; t < NT; t++) begin
        int unsigned ch = table_at.channel[t];
        bit pending = 1'b0;
        bit arming = 1'b0;
        bit stale = 1'b0;
        bit fire;
        foreach (ref_queue[q]) if (ref_queue[q].trig == t) pending = 1'b1;
        if (write_back.valid && write_back.trig == t) begin
          ref_armed[t] = 1'b0;
          arming = write_back.arm;
        end
        if (arming) stale = index_before(table_at.index[t], sample_at.next[ch]);
        fire = sample_at.stored[ch] && index_at_or_after(sample_at.sample[ch], table_at.index[t]) &&
            !pending && (ref_armed[t] || (arming && !stale));
        if (stale) begin
          ref_stale[t] = 1'b1;
          sets[IRQ_TRIG_STALE] = 1'b1;
          seen_stale++;
        end else if (arming) begin
          ref_armed[t] = !fire;
        end
        if (fire) begin
          start_t start;
          ref_armed[t] = 1'b0;
          start.trig = t;
          start.entry = snap.entry[t];
          start.due = now + 4;
          ref_queue.push_back(start);
          fired++;
          if (sample_at.sample[ch] != table_at.index[t]) begin
            ref_missed[t] = 1'b1;
            sets[IRQ_TRIG_MISS] = 1'b1;
            seen_missed++;
          end
        end
      end
      if (fired > 1) seen_pair++;
      if (fired > 0) ref_history[now%HISTORY].start_pending = 1'b1;
    end

    // A start leaves the queue after the decisions, which see it pending
    if (expect_start) begin
      void'(ref_queue.pop_front());
      ref_job_trig = head.trig;
      ref_job_late = 32'(now - head.due);
      if (now != head.due) begin
        ref_late[head.trig] = 1'b1;
        sets[IRQ_TRIG_LATE] = 1'b1;
      end
    end

    // Register writes
    ref_writes[now%HISTORY].valid = 1'b0;
    if (write) begin
      if (offset >= EVT_TRIG_BASE && offset < EVT_TRIG_BASE + NT * EVT_TRIG_STRIDE) begin
        int unsigned t = (offset - EVT_TRIG_BASE) / EVT_TRIG_STRIDE;
        unique case (offset[3:0])
          EVT_TRIG_CFG: begin
            ref_channel[t] = bus.wdata[5:4];
            ref_writes[now%HISTORY] = '{valid: 1'b1, trig: t, arm: bus.wdata[0]};
          end
          EVT_TRIG_INDEX_LO: ref_index[t][31:0] = bus.wdata;
          EVT_TRIG_INDEX_HI: ref_index[t][47:32] = bus.wdata[15:0];
          EVT_TRIG_ENTRY: ref_entry[t] = bus.wdata[15:2];
          default: ;
        endcase
      end
      unique case (offset)
        EVT_IRQ_EN_HOST: ref_en_host = bus.wdata[NUM_IRQ-1:0];
        EVT_IRQ_EN_CTL: ref_en_ctl = bus.wdata[NUM_IRQ-1:0];
        EVT_GUARD: ref_guard = bus.wdata[15:0];
        default: ;
      endcase
    end

    // Status sets of this cycle win over its clears
    if (write && offset == EVT_IRQ_STATUS) ref_status &= ~bus.wdata[NUM_IRQ-1:0];
    if (core_rst) begin
      sets[IRQ_TRIG_MISS]  = irq.set[IRQ_TRIG_MISS];
      sets[IRQ_TRIG_LATE]  = irq.set[IRQ_TRIG_LATE];
      sets[IRQ_TRIG_STALE] = irq.set[IRQ_TRIG_STALE];
      ref_clear_triggers();
    end
    ref_status |= sets;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_hard_reset();
      ref_active = 1'b1;
    end else if (ref_active) begin
      ref_cycle(cycle);
    end
  end

  // ==========================================================================
  // Directed checks
  // ==========================================================================
  function automatic void expect_logged_start(input longint unsigned at,
                                              input logic [ITCM_AW-1:0] entry, input string what);
    foreach (start_cycles[i]) begin
      if (start_cycles[i] == at) begin
        if (start_entries[i] != entry) begin
          note_error($sformatf(
                     "%s: start in cycle %0d went to 0x%04h, expected 0x%04h",
                     what,
                     at,
                     start_entries[i],
                     entry
                     ));
        end
        return;
      end
    end
    note_error($sformatf("%s: no start in cycle %0d", what, at));
  endfunction

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  task automatic scenario_on_time();
    index_t          target;
    longint unsigned stored_at;
    $display("scenario: on-time start");
    target = fe_count[0] + 6;
    set_trigger(0, 0, target, 16'h0100);
    arm(0, 0);
    stored_at = fe_cycle_of(0, target);
    wait_for_cycle(stored_at + 12);
    expect_logged_start(stored_at + 6, 16'h0100, "on-time start");
    check_read(page_reg(EVT_JOB_LATE), '1, 0, "on-time JOB_LATE");
    check_read(page_reg(EVT_MISSED), '1, 0, "on-time MISSED");
    check_read(trig_reg(0, EVT_TRIG_CFG), 32'h1, 0, "ARM reads 0 once fired");
    idle(30);
  endtask

  task automatic scenario_late();
    index_t          target;
    longint unsigned stored_at;
    bit              found;
    $display("scenario: late start");
    target = fe_count[1] + 5;
    set_trigger(1, 1, target, 16'h0200);
    arm(1, 1);
    stored_at = fe_cycle_of(1, target);
    wait_for_cycle(stored_at - 2);
    ctl_busy_request = 21;
    wait_for_cycle(stored_at + 40);
    found = 1'b0;
    foreach (start_cycles[i]) begin
      if (start_entries[i] == 16'h0200 && start_cycles[i] > stored_at) begin
        found = 1'b1;
        if (start_lateness[i] == 0 || start_cycles[i] <= stored_at + 6) begin
          note_error(
              $sformatf(
              "late start: started in cycle %0d for sample of cycle %0d", start_cycles[i], stored_at
              ));
        end
        check_read(page_reg(EVT_JOB_LATE), '1, 32'(start_cycles[i] - stored_at - 6),
                   "late JOB_LATE");
      end
    end
    if (!found) note_error("late start: the job never started");
    check_read(page_reg(EVT_LATE), '1, 32'h2, "late bit");
    check_read(page_reg(EVT_JOB), 32'hF, 1, "JOB trigger number");
    check_read(page_reg(EVT_IRQ_STATUS), 1 << IRQ_TRIG_LATE, 1 << IRQ_TRIG_LATE, "TRIG_LATE");
    bus_write(page_reg(EVT_LATE), 32'h2);
    bus_write(page_reg(EVT_IRQ_STATUS), 1 << IRQ_TRIG_LATE);
    idle(30);
  endtask

  task automatic scenario_pair();
    index_t          target;
    longint unsigned stored_at;
    $display("scenario: two triggers on one sample");
    target = fe_count[0] + 6;
    set_trigger(9, 0, target, 16'h0900);
    set_trigger(3, 0, target, 16'h0300);
    arm(9, 0);
    arm(3, 0);
    stored_at = fe_cycle_of(0, target);
    ctl_job_length = 10;
    wait_for_cycle(stored_at + 40);
    expect_logged_start(stored_at + 6, 16'h0300, "lower trigger first");
    expect_logged_start(stored_at + 6 + 11, 16'h0900, "higher trigger at the next wait");
    check_read(page_reg(EVT_LATE), '1, 1 << 9, "second of a pair is late");
    bus_write(page_reg(EVT_LATE), '1);
    ctl_job_length = 12;
    idle(20);
  endtask

  // The wait resumes exactly in the cycle the start falls due
  task automatic scenario_job_end();
    index_t          target;
    longint unsigned stored_at;
    $display("scenario: trigger on the cycle a job ends");
    target = fe_count[0] + 6;
    set_trigger(4, 0, target, 16'h0400);
    arm(4, 0);
    stored_at = fe_cycle_of(0, target);
    wait_for_cycle(stored_at - 3);
    ctl_busy_request = 8;
    wait_for_cycle(stored_at + 5);
    if (job.wfi_wait) note_error("job end: controller waiting before the due cycle");
    wait_for_cycle(stored_at + 6);
    if (!job.wfi_wait) note_error("job end: wait does not resume in the due cycle");
    wait_for_cycle(stored_at + 12);
    expect_logged_start(stored_at + 6, 16'h0400, "start as the wait resumes");
    idle(30);
  endtask

  task automatic scenario_overrun();
    index_t          target;
    longint unsigned stored_at;
    $display("scenario: overrun across a trigger index");
    target = fe_count[1] + 4;
    set_trigger(5, 1, target, 16'h0500);
    arm(5, 1);
    stored_at = fe_cycle_of(1, target);
    wait_for_cycle(stored_at - 8);
    fe_drop[1] = 3;
    wait_for_cycle(stored_at + 30);
    check_read(page_reg(EVT_MISSED), '1, 1 << 5, "missed bit");
    check_read(page_reg(EVT_IRQ_STATUS), 1 << IRQ_TRIG_MISS, 1 << IRQ_TRIG_MISS, "TRIG_MISS");
    bus_write(page_reg(EVT_MISSED), 1 << 5);
    bus_write(page_reg(EVT_IRQ_STATUS), 1 << IRQ_TRIG_MISS);
    idle(20);
  endtask

  task automatic scenario_stale();
    $display("scenario: stale arm");
    wait_after_slot(0);
    set_trigger(6, 0, fe_count[0] - 1, 16'h0600);
    arm(6, 0);
    idle(4);
    check_read(page_reg(EVT_STALE), '1, 1 << 6, "stale bit");
    check_read(page_reg(EVT_ARMED), 1 << 6, 0, "stale trigger not armed");
    // Exactly half the range back counts as before
    wait_after_slot(1);
    set_trigger(7, 1, fe_count[1] + HALF_RANGE, 16'h0700);
    arm(7, 1);
    idle(4);
    check_read(page_reg(EVT_STALE), '1, (1 << 6) | (1 << 7), "half range is stale");
    bus_write(page_reg(EVT_STALE), '1);
    bus_write(page_reg(EVT_IRQ_STATUS), 1 << IRQ_TRIG_STALE);
    idle(20);
  endtask

  // Arming writes in the cycle the target sample is stored, and in the
  // cycle of the sample after it
  task automatic scenario_arm_race();
    index_t          target;
    longint unsigned stored_at;
    $display("scenario: arm in the cycle of a stored sample");
    target = fe_count[0] + 4;
    set_trigger(8, 0, target, 16'h0800);
    set_trigger(10, 0, target, 16'h0A00);
    stored_at = fe_cycle_of(0, target);
    wait_for_cycle(stored_at);
    bus_write(trig_reg(8, EVT_TRIG_CFG), 32'h1);
    wait_for_cycle(stored_at + 6);
    bus_write(trig_reg(10, EVT_TRIG_CFG), 32'h1);
    wait_for_cycle(stored_at + 20);
    expect_logged_start(stored_at + 6, 16'h0800, "arm in the sample cycle");
    check_read(page_reg(EVT_STALE), 1 << 10, 1 << 10, "arm one sample late is stale");
    bus_write(page_reg(EVT_STALE), '1);
    idle(20);
  endtask

  task automatic scenario_wrap();
    index_t          target;
    longint unsigned stored_at;
    $display("scenario: counter wrap");
    wait_after_slot(1);
    fe_count[1] = 48'hFFFF_FFFF_FFFD;
    target = 48'h0000_0000_0001;
    set_trigger(11, 1, target, 16'h0B00);
    arm(11, 1);
    stored_at = fe_cycle_of(1, target);
    wait_for_cycle(stored_at + 20);
    expect_logged_start(stored_at + 6, 16'h0B00, "trigger across the wrap");
    check_read(page_reg(EVT_STALE), 1 << 11, 0, "wrap is not stale");
    check_read(page_reg(EVT_MISSED), 1 << 11, 0, "wrap is not missed");
    idle(20);
  endtask

  // Armed in cycle x + 4 with next_index 11 samples short of the trigger, and
  // one sample closer from x + 6
  task automatic scenario_guard();
    longint unsigned armed_at;
    $display("scenario: interrupt guard");
    bus_write(page_reg(EVT_GUARD), 32'd10);
    set_trigger(12, 0, fe_count[0] + 200, 16'h0C00);
    arm(12, 0);
    idle(6);
    if (!job.irq_allow) note_error("guard: a far trigger holds the interrupt");
    wait_after_slot(1);
    set_trigger(13, 1, fe_count[1] + 11, 16'h0D00);
    armed_at = cycle;
    arm(13, 1);
    wait_for_cycle(armed_at + 4);
    if (!job.irq_allow) note_error("guard: 11 samples ahead holds the interrupt");
    wait_for_cycle(armed_at + 5);
    if (job.irq_allow) note_error("guard: 10 samples ahead allows the interrupt");
    fe_running[1] = 1'b0;
    idle(8);
    if (!job.irq_allow) note_error("guard: a stopped channel holds the interrupt");
    fe_running[1] = 1'b1;
    bus_write(trig_reg(13, EVT_TRIG_CFG), 32'h10);
    bus_write(trig_reg(12, EVT_TRIG_CFG), 32'h0);
    bus_write(page_reg(EVT_GUARD), 32'd0);
    idle(20);
  endtask

  task automatic scenario_w1c_race();
    index_t          target;
    longint unsigned stored_at;
    $display("scenario: write-one-to-clear races");
    bus_write(page_reg(EVT_IRQ_EN_HOST), 32'hFFF);
    bus_write(page_reg(EVT_IRQ_EN_CTL), 32'h0F0);
    irq_pulse[IRQ_DMA_DONE] = 1'b1;
    tick();
    bus_write(page_reg(EVT_IRQ_STATUS), 1 << IRQ_DMA_DONE);
    check_read(page_reg(EVT_IRQ_STATUS), 1 << IRQ_DMA_DONE, 1 << IRQ_DMA_DONE,
               "status set in its clear cycle");
    bus_write(page_reg(EVT_IRQ_STATUS), 1 << IRQ_DMA_DONE);
    check_read(page_reg(EVT_IRQ_STATUS), 1 << IRQ_DMA_DONE, 0, "status cleared");
    // Missed bit set in the cycle of its clear
    target = fe_count[0] + 3;
    set_trigger(14, 0, target, 16'h0E00);
    arm(14, 0);
    stored_at = fe_cycle_of(0, target);
    wait_for_cycle(stored_at - 5);
    fe_drop[0] = 1;
    wait_for_cycle(stored_at + 6 + 2);
    bus_write(page_reg(EVT_MISSED), 1 << 14);
    check_read(page_reg(EVT_MISSED), 1 << 14, 1 << 14, "missed set in its clear cycle");
    bus_write(page_reg(EVT_MISSED), '1);
    bus_write(page_reg(EVT_IRQ_STATUS), '1);
    idle(20);
  endtask

  task automatic scenario_core_reset();
    index_t target;
    $display("scenario: core reset in mid-operation");
    target = fe_count[0] + 3;
    set_trigger(2, 0, target, 16'h0220);
    set_trigger(15, 1, fe_count[1] + 50, 16'h0F00);
    arm(2, 0);
    arm(15, 1);
    bus_write(page_reg(EVT_GUARD), 32'd7);
    wait_for_cycle(fe_cycle_of(0, target) + 3);
    core_rst <= 1'b1;
    idle(20);
    core_rst <= 1'b0;
    bus_write(page_reg(EVT_ARMED), 32'd0);
    check_read(page_reg(EVT_ARMED), '1, 0, "nothing armed after core reset");
    check_read(page_reg(EVT_GUARD), '1, 7, "guard kept over core reset");
    check_read(trig_reg(15, EVT_TRIG_INDEX_LO), '1, 0, "table cleared");
    idle(10);
    core_rst <= 1'b1;
    tick();
    core_rst <= 1'b0;
    bus_write(trig_reg(0, EVT_TRIG_ENTRY), 32'h0000_1234);
    check_read(trig_reg(0, EVT_TRIG_ENTRY), '1, 32'h0000_1234, "access right after core reset");
    bus_write(page_reg(EVT_GUARD), 32'd0);
    idle(20);
  endtask

  // Random arming, controller jobs, drops, interrupt pulses and clears
  task automatic scenario_random(input int unsigned cycles);
    longint unsigned stop_at = cycle + cycles;
    $display("scenario: random traffic for %0d cycles", cycles);
    ctl_random_jobs = 1'b1;
    fe_random_drop  = 1'b1;
    bus_write(page_reg(EVT_IRQ_EN_HOST), $urandom);
    bus_write(page_reg(EVT_IRQ_EN_CTL), $urandom);
    while (cycle < stop_at) begin
      int unsigned choice = $urandom_range(0, 99);
      int unsigned t = $urandom_range(0, NT - 1);
      int unsigned ch = $urandom_range(0, NC - 1);
      if ($urandom_range(0, 19) == 0) irq_pulse = NUM_IRQ'($urandom);
      if (choice < 20) begin
        index_t target = fe_count[ch] + index_t'($urandom_range(0, 12)) - 2;
        bus_write(trig_reg(t, EVT_TRIG_INDEX_LO), target[31:0]);
        bus_write(trig_reg(t, EVT_TRIG_INDEX_HI), {16'd0, target[47:32]});
        bus_write(trig_reg(t, EVT_TRIG_ENTRY), $urandom);
        bus_write(trig_reg(t, EVT_TRIG_CFG), (ch << 4) | 1);
      end else if (choice < 25) begin
        bus_write(trig_reg(t, EVT_TRIG_CFG), (ch << 4) | $urandom_range(0, 1));
      end else if (choice < 35) begin
        logic [XLEN-1:0] value;
        bus_read(trig_reg(t, $urandom_range(0, 3) << 2), value);
      end else if (choice < 45) begin
        logic [XLEN-1:0] value;
        bus_read(page_reg(PAGE_AW'($urandom_range(0, 10) << 2)), value);
      end else if (choice < 52) begin
        bus_write(page_reg(PAGE_AW'($urandom_range(0, 7) << 2)), $urandom);
      end else if (choice < 54) begin
        bus_write(page_reg(EVT_GUARD), $urandom_range(0, 20));
      end else if (choice < 55) begin
        logic [XLEN-1:0] value;
        bus_read(page_reg(PAGE_AW'($urandom_range(0, 4095)) & ~PAGE_AW'(3)), value);
      end else if (choice < 56) begin
        core_rst <= 1'b1;
        idle($urandom_range(1, 8));
        core_rst <= 1'b0;
        bus_write(page_reg(EVT_IRQ_EN_HOST), $urandom);
      end else begin
        idle($urandom_range(1, 6));
      end
    end
    ctl_random_jobs = 1'b0;
    fe_random_drop  = 1'b0;
    idle(100);
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    int unsigned seed;
    int unsigned random_cycles;
    string       test;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("random_cycles=%d", random_cycles)) random_cycles = RANDOM_CYCLES;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!(test inside {"all", "directed", "random"})) note_error({"unknown +test=", test});

    u_clkrst.assert_reset();
    tick();
    core_rst <= 1'b0;
    fe_running[0] = 1'b1;
    fe_running[1] = 1'b1;
    fe_count[0]   = index_t'({$urandom, $urandom});
    fe_count[1]   = index_t'($urandom);
    idle(20);

    if (test != "random") begin
      scenario_on_time();
      scenario_late();
      scenario_pair();
      scenario_job_end();
      scenario_overrun();
      scenario_stale();
      scenario_arm_race();
      scenario_wrap();
      scenario_guard();
      scenario_w1c_race();
      scenario_core_reset();
    end
    if (test != "directed") scenario_random(random_cycles);

    if (seen_on_time == 0 || seen_late == 0 || seen_missed == 0 || seen_stale == 0
        || seen_hold == 0 || seen_pair == 0) begin
      note_error($sformatf(
                 "coverage: on time %0d, late %0d, missed %0d, stale %0d, held %0d, pairs %0d",
                 seen_on_time,
                 seen_late,
                 seen_missed,
                 seen_stale,
                 seen_hold,
                 seen_pair
                 ));
    end
    $display("starts on time %0d, late %0d, missed %0d, stale %0d, held cycles %0d, pairs %0d",
             seen_on_time, seen_late, seen_missed, seen_stale, seen_hold, seen_pair);
    if (error_count == 0 && pending_expected_errors() == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors, first: %s", error_count, first_error);
    end
    $finish;
  end

endmodule
