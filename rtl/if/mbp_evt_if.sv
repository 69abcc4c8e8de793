// ============================================================================
// mbp_evt_if.sv  Stored-sample events from the front end
// ============================================================================

// stored pulses in the cycle a channel's sample enters its bank, with that
// sample's index. next_index is the index the channel stores next, and
// guard_index the same with the outputs waiting in its output FIFO passed.
interface mbp_evt_if;
  import mbp_pkg::*;

  logic [NUM_CHANNELS-1:0]                      stored;
  logic [NUM_CHANNELS-1:0][SAMPLE_INDEX_W-1:0]  index;
  logic [NUM_CHANNELS-1:0][SAMPLE_INDEX_W-1:0]  next_index;
  logic [NUM_CHANNELS-1:0][SAMPLE_INDEX_W-1:0]  guard_index;
  logic [NUM_CHANNELS-1:0]                      running;

  modport source(output stored, output index, output next_index, output guard_index, output running);

  modport sink(input stored, input index, input next_index, input guard_index, input running);
endinterface
