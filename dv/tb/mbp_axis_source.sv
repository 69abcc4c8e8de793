// ============================================================================
// mbp_axis_source.sv  Antenna sample stream source
// ============================================================================

module mbp_axis_source #(
    parameter int unsigned PERIOD_CYCLES = 6,
    parameter int unsigned CHANNEL       = 0
) (
    input  logic        clk_i,
    input  logic [63:0] cycle_i,
    output logic [31:0] tdata_o,
    output logic        tvalid_o,
    input  logic        tready_i
);

  import mbp_tb_pkg::*;

  // ==========================================================================
  // Settings, state and records
  // ==========================================================================
  int unsigned period = PERIOD_CYCLES;

  // An ADC does not wait, so by default a beat not taken within its sample
  // period is withdrawn and lost. Hold mode keeps it until it is taken, as
  // AXI4-Stream requires, and later beats slip.
  bit hold_mode = 1'b0;

  logic [31:0] samples[$];
  bit running = 1'b0;
  bit active = 1'b0;
  longint unsigned start_cycle = 0;
  longint unsigned next_index = 0;

  // The beat on the bus
  longint unsigned beat_index = 0;
  longint unsigned beat_period_end = 0;
  longint unsigned beat_first_cycle = 0;
  bit beat_missed = 1'b0;

  int unsigned offered_count = 0;
  int unsigned accepted_count = 0;
  int unsigned not_ready_count = 0;
  int unsigned missed_count = 0;
  int unsigned dropped_count = 0;

  // Sample index and acceptance cycle of every beat taken, and the index and
  // first cycle of every beat not taken within its sample period
  longint unsigned accepted_index[$];
  longint unsigned accepted_cycle[$];
  longint unsigned missed_index[$];
  longint unsigned missed_cycle[$];

  // Schedule mode offers each beat for one cycle, in the controller cycle
  // that the schedule file names, whether or not it is taken. The model
  // reads the same file, so it knows every beat offered.
  bit schedule_mode = 1'b0;
  longint schedule_cycle[$];
  logic [31:0] schedule_word[$];
  int log_file = 0;
  longint reset_first[$];
  longint reset_last[$];

  initial begin
    tdata_o  = '0;
    tvalid_o = 1'b0;
  end

  function automatic void record_miss();
    if (beat_missed) return;
    missed_index.push_back(beat_index);
    missed_cycle.push_back(beat_first_cycle);
    missed_count++;
    beat_missed = 1'b1;
  endfunction

  // ==========================================================================
  // Stream engine
  // ==========================================================================
  always @(posedge clk_i) begin
    if (schedule_mode) begin
      if (mbp_tb_pkg::core_running) scheduled_edge(mbp_tb_pkg::core_count);
    end else begin
      stream_edge();
    end
  end

  // ==========================================================================
  // Schedule engine
  // ==========================================================================
  function automatic bit in_reset(input longint cycle);
    foreach (reset_first[window]) begin
      if (cycle >= reset_first[window] && (reset_last[window] < 0 || cycle <= reset_last[window])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic scheduled_edge(input longint cycle);
    if (tvalid_o === 1'b1 && tready_i === 1'b1) begin
      accepted_count++;
      accepted_cycle.push_back(cycle);
      if (log_file != 0) $fwrite(log_file, "%0d %0d %08x\n", CHANNEL, cycle, tdata_o);
      if (in_reset(cycle)) begin
        note_error($sformatf("%m: beat accepted in cycle %0d while the channel is in reset", cycle
                   ));
      end
    end else if (tvalid_o === 1'b1) begin
      missed_count++;
    end
    while (schedule_cycle.size() > 0 && schedule_cycle[0] <= cycle) begin
      note_error($sformatf("%m: scheduled beat of cycle %0d passed", schedule_cycle[0]));
      void'(schedule_cycle.pop_front());
      void'(schedule_word.pop_front());
    end
    if (schedule_cycle.size() > 0 && schedule_cycle[0] == cycle + 1) begin
      void'(schedule_cycle.pop_front());
      tdata_o  <= schedule_word.pop_front();
      tvalid_o <= 1'b1;
      offered_count++;
    end else begin
      tvalid_o <= 1'b0;
    end
  endtask

  // ==========================================================================
  // Stream engine
  // ==========================================================================
  task automatic stream_edge();
    longint unsigned nominal;

    if (active) begin
      if (cycle_i == beat_first_cycle && !tready_i) not_ready_count++;
      if (tready_i) begin
        accepted_index.push_back(beat_index);
        accepted_cycle.push_back(cycle_i);
        accepted_count++;
        if (cycle_i > beat_period_end) record_miss();
        active = 1'b0;
      end else if (cycle_i >= beat_period_end) begin
        record_miss();
        if (!hold_mode) begin
          dropped_count++;
          active = 1'b0;
        end
      end
      if (!running) active = 1'b0;
    end

    nominal = start_cycle + next_index * period;
    if (!active && running && samples.size() > 0 && cycle_i + 1 >= nominal) begin
      active           = 1'b1;
      beat_index       = next_index;
      beat_first_cycle = cycle_i + 1;
      beat_period_end  = nominal + longint'(period) - 1;
      beat_missed      = 1'b0;
      next_index++;
      offered_count++;
      tdata_o <= samples.pop_front();
    end
    tvalid_o <= active;
  endtask

  // ==========================================================================
  // Test interface
  // ==========================================================================
  task automatic push(input logic [31:0] sample);
    samples.push_back(sample);
  endtask

  // The file holds 32-bit samples in the text format of $readmemh
  task automatic load(input string path);
    hex_word_t image[longint unsigned];
    int words = read_hex_file(path, 32, image);
    if (words < 0) return;
    foreach (image[index]) samples.push_back(image[index][31:0]);
    $display("%m: %0d samples loaded from %s", words, path);
  endtask

  // Sample k is due in cycle first_cycle + k * period. A first_cycle of 0
  // starts two cycles on.
  task automatic start(input longint unsigned first_cycle = 0);
    if (first_cycle != 0 && first_cycle <= cycle_i + 1) begin
      note_error($sformatf("%m: start cycle %0d has already begun", first_cycle));
    end
    start_cycle = first_cycle == 0 ? cycle_i + 2 : first_cycle;
    next_index  = 0;
    running     = 1'b1;
  endtask

  // Lines of "CYCLE WORD", controller cycles in decimal and words in hex
  task automatic load_schedule(input string path, input int log_handle);
    int file;
    longint cycle;
    logic [31:0] word;
    file = $fopen(path, "r");
    if (file == 0) begin
      note_error($sformatf("%m: cannot open %s", path));
      return;
    end
    while ($fscanf(
        file, "%d %h", cycle, word
    ) == 2) begin
      schedule_cycle.push_back(cycle);
      schedule_word.push_back(word);
    end
    $fclose(file);
    log_file = log_handle;
    schedule_mode = 1'b1;
    $display("%m: %0d scheduled beats from %s", schedule_cycle.size(), path);
  endtask

  // Lines of "CHANNEL FIRST LAST"; a LAST of -1 leaves the window open
  task automatic load_reset_windows(input string path);
    int file;
    int channel;
    longint first;
    longint last;
    file = $fopen(path, "r");
    if (file == 0) begin
      note_error($sformatf("%m: cannot open %s", path));
      return;
    end
    while ($fscanf(
        file, "%d %d %d", channel, first, last
    ) == 3) begin
      if (channel == CHANNEL) begin
        reset_first.push_back(first);
        reset_last.push_back(last);
      end
    end
    $fclose(file);
  endtask

  task automatic stop();
    running = 1'b0;
  endtask

  task automatic set_period(input int unsigned cycles);
    period = cycles;
  endtask

  task automatic set_hold_mode(input bit hold);
    hold_mode = hold;
  endtask

  function automatic bit idle();
    return !active && samples.size() == 0;
  endfunction

  function automatic void clear_records();
    accepted_index.delete();
    accepted_cycle.delete();
    missed_index.delete();
    missed_cycle.delete();
    offered_count   = 0;
    accepted_count  = 0;
    not_ready_count = 0;
    missed_count    = 0;
    dropped_count   = 0;
  endfunction

endmodule
