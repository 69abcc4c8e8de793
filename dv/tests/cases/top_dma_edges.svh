// ============================================================================
// top_dma_edges.svh  Held AXI channels and timed host commands
// ============================================================================

localparam logic [17:0] EDGE_OWN_CMD = 18'h2_2000;
localparam logic [17:0] EDGE_RD_COUNT = 18'h2_2040;
localparam logic [17:0] EDGE_DMA_CTRL = 18'h2_3000;
localparam logic [17:0] EDGE_DMA_STATUS = 18'h2_3008;
localparam logic [17:0] EDGE_DMA_CUR_DESC = 18'h2_300C;

// RELEASE of bank 2 from the DMA, TRANSFER of bank 5 from the DMA to the FE
localparam logic [31:0] EDGE_RELEASE = 32'h0000_0321;
localparam logic [31:0] EDGE_TRANSFER = 32'h0000_4352;
localparam logic [31:0] EDGE_ABORT = 32'h0000_0002;
localparam logic [31:0] EDGE_BUSY = 32'h0000_0001;

localparam logic [31:0] WAIT_LIST = 32'h1100;
localparam logic [31:0] DEPTH_LIST = 32'h1200;
localparam logic [31:0] SHOW_LIST = 32'h1300;
localparam logic [31:0] TAKE_LIST = 32'h1400;
localparam logic [31:0] ABORT_LIST = 32'h1500;
localparam int unsigned DESC_BYTES = 16;
localparam int unsigned EDGE_ROW_BYTES = 16;

// Cycles of the stimulus, counted from the named event
localparam int unsigned READ_HOLD = 24;
localparam int unsigned AW_HOLD = 150;
localparam int unsigned AW_LEAD = 3;
localparam int unsigned RELEASE_AFTER = 43;
localparam int unsigned STATUS_AFTER = 60;
localparam int unsigned B_HOLD = 24;
localparam int unsigned AR_HOLD = 150;
localparam int unsigned AR_LEAD = 2;
localparam int unsigned AR_GAP = 30;
localparam int unsigned SHOW_READ_AFTER = 4;
localparam int unsigned TAKE_AFTER = 20;
localparam int unsigned ABORT_AFTER = 24;
localparam int unsigned ABORT_BEAT_LEAD = 4;
localparam int unsigned PHASE_LIMIT = 20000;
localparam int unsigned STALL_ALL = 100;
localparam int unsigned DEPTH_COUNT = 8;
localparam int unsigned SHOW_COUNT = 4;

typedef struct {
  longint      cycle;
  longint      presented;
  logic [31:0] address;
} edge_request_t;

typedef struct {
  longint      cycle;
  logic [31:0] value;
} edge_read_t;

edge_request_t ar_log[$];
edge_request_t aw_log[$];
longint r_cycles[$];
longint r_last_cycles[$];
longint b_cycles[$];
logic [1:0] b_responses[$];
longint w_cycles[$];
logic [15:0] w_strobes[$];
edge_read_t cur_desc_reads[$];

longint ar_first = -1;
longint aw_first = -1;
longint xbar_write_cycle = -1;
longint dma_write_cycle = -1;
longint dma_read_cycle = -1;
longint write_latency = 0;
longint read_latency = 0;
bit edges_done = 1'b0;

function automatic logic [127:0] edge_row(input logic [31:0] address);
  return {address ^ 32'hA5A5_0003, address ^ 32'h5A5A_0002, ~address, address};
endfunction

// ============================================================================
// Port and register bus log
// ============================================================================

logic xbar_write;
logic dma_read;
assign xbar_write = dut.page_bus[mbp_pkg::PAGE_XBAR].req && dut.page_bus[mbp_pkg::PAGE_XBAR].we;
assign dma_read = dut.page_bus[mbp_pkg::PAGE_DMA].req && !dut.page_bus[mbp_pkg::PAGE_DMA].we;

always @(posedge clk) begin
  if (rst_n) begin
    if (m_axi_arvalid === 1'b1 && ar_first < 0) ar_first = cycle;
    if (m_axi_awvalid === 1'b1 && aw_first < 0) aw_first = cycle;
    if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
      ar_log.push_back('{cycle, ar_first, m_axi_araddr});
      ar_first = -1;
    end
    if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
      aw_log.push_back('{cycle, aw_first, m_axi_awaddr});
      aw_first = -1;
    end
    if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1) begin
      r_cycles.push_back(cycle);
      if (m_axi_rlast === 1'b1) r_last_cycles.push_back(cycle);
    end
    if (m_axi_wvalid === 1'b1 && m_axi_wready === 1'b1) begin
      w_cycles.push_back(cycle);
      w_strobes.push_back(m_axi_wstrb);
    end
    if (m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1) begin
      b_cycles.push_back(cycle);
      b_responses.push_back(m_axi_bresp);
    end
    if (xbar_write === 1'b1) xbar_write_cycle = cycle;
    if (dma_page_write === 1'b1) dma_write_cycle = cycle;
    if (dma_read === 1'b1) dma_read_cycle = cycle;
  end
end

function automatic int find_request(ref edge_request_t log[$], input logic [31:0] address,
                                    input int from);
  for (int index = from; index < log.size(); index++) if (log[index].address == address) return index;
  return -1;
endfunction

// Read bursts all carry ID 0, so the last beats come in address order
function automatic longint last_beat(input int request);
  return request < r_last_cycles.size() ? r_last_cycles[request] : -1;
endfunction

function automatic bit beat_taken(input int from, input longint beat);
  for (int index = from; index < r_cycles.size(); index++) if (r_cycles[index] == beat) return 1'b1;
  return 1'b0;
endfunction

// ============================================================================
// Channel holds
// ============================================================================

// The burst whose R beats the memory presents next, after the handshakes of
// the current cycle
function automatic logic [31:0] next_read_head();
  int unsigned retired = (m_axi_rvalid && m_axi_rready && m_axi_rlast) ? 1 : 0;
  if (sysmem.read_bursts.size() > retired) return sysmem.read_bursts[retired].addr;
  if (m_axi_arvalid && m_axi_arready) return m_axi_araddr;
  return '1;
endfunction

// The holds start before their request appears, because the memory may
// answer in the cycle after a handshake. A release cycle set later gives the
// cycle in which the first held beat or response is taken.
longint read_release = 0;
longint response_release = 0;

task automatic hold_read(input logic [31:0] address);
  int unsigned background = sysmem.r_delay;
  read_release = -1;
  forever begin
    @(negedge clk);
    if (read_release >= 0 && cycle + 1 >= read_release) break;
    sysmem.r_delay = next_read_head() == address ? STALL_ALL : background;
  end
  sysmem.r_delay = 0;
  @(negedge clk);
  sysmem.r_delay = background;
endtask

task automatic hold_response();
  int unsigned background = sysmem.b_delay;
  response_release = -1;
  sysmem.b_delay = STALL_ALL;
  do @(negedge clk); while (response_release < 0 || cycle + 1 < response_release);
  sysmem.b_delay = 0;
  @(negedge clk);
  sysmem.b_delay = background;
endtask

// awready is low from cycle first for cycles cycles
task automatic hold_write_addresses(input longint first, input int unsigned cycles);
  int unsigned background = sysmem.aw_stall;
  do @(negedge clk); while (cycle + 1 < first);
  sysmem.aw_stall = STALL_ALL;
  do @(negedge clk); while (cycle + 1 < first + cycles);
  sysmem.aw_stall = background;
endtask

// ============================================================================
// Timed host accesses
// ============================================================================

// The controller keeps off the register bus while these run, so a request
// reaches the bus a fixed number of cycles after its valid rises.
task automatic measure_latency();
  logic [31:0] value;
  longint start = cycle + 4;
  host.write_at(start, EDGE_RD_COUNT, 32'd0);
  write_latency = xbar_write_cycle - start;
  start = cycle + 4;
  host.read_at(start, EDGE_DMA_STATUS, value);
  read_latency = dma_read_cycle - start;
  $display("host register bus latency: write %0d, read %0d cycles", write_latency, read_latency);
endtask

task automatic timed_write(input string what, input longint bus_cycle,
                           input logic [17:0] address, input logic [31:0] data);
  longint start = bus_cycle - write_latency;
  bit dma_page = address[17:12] == EDGE_DMA_CTRL[17:12];
  if (start <= longint'(cycle)) begin
    note_error($sformatf("%s for bus cycle %0d planned too late", what, bus_cycle));
    return;
  end
  host.write_at(start, address, data);
  if ((dma_page ? dma_write_cycle : xbar_write_cycle) != bus_cycle) begin
    note_error($sformatf("%s reached the register bus in cycle %0d, not %0d", what,
                         dma_page ? dma_write_cycle : xbar_write_cycle, bus_cycle));
  end else begin
    $display("%s in bus cycle %0d", what, bus_cycle);
  end
endtask

task automatic timed_read(input longint bus_cycle, input logic [17:0] address,
                          output logic [31:0] value, output longint read_cycle);
  longint start = bus_cycle - read_latency;
  if (start <= longint'(cycle)) start = cycle + 1;
  host.read_at(start, address, value);
  read_cycle = dma_read_cycle;
endtask

// ============================================================================
// Phase steps
// ============================================================================

task automatic wait_request(ref edge_request_t log[$], input logic [31:0] address,
                            input int from, input string what, output int index);
  longint limit = cycle + PHASE_LIMIT;
  index = -1;
  while (cycle < limit) begin
    @(negedge clk);
    index = find_request(log, address, from);
    if (index >= 0) return;
  end
  note_error($sformatf("no request at 0x%08x (%s) by cycle %0d", address, what, limit));
endtask

task automatic wait_idle(output longint idle);
  longint limit = cycle + PHASE_LIMIT;
  do @(negedge clk); while (dma_busy && cycle < limit);
  idle = cycle;
  if (dma_busy) note_error($sformatf("the DMA is still busy in cycle %0d", cycle));
endtask

// Descriptor index of a data request of a phase list, from its address
function automatic int request_owner(input logic [31:0] address, input logic [31:0] data[]);
  foreach (data[index]) if (data[index] == address) return index;
  return -1;
endfunction

// ----------------------------------------------------------------------------
// Bank of D2 released while D1's write request waits
// ----------------------------------------------------------------------------
task automatic phase_wait();
  logic [31:0] data[] = '{32'h20000, 32'h40000, 32'h40010, 32'h40020};
  int ar_from = ar_log.size();
  int aw_from = aw_log.size();
  int r_from = r_cycles.size();
  int w_from = w_cycles.size();
  int index;
  longint beat, release_cycle, status_cycle, idle;
  logic [31:0] status;

  fork
    hold_read(data[0]);
  join_none
  wait_request(ar_log, data[0], ar_from, "D0 of the wait list", index);
  if (index < 0) return;
  beat = ar_log[index].cycle + READ_HOLD;
  read_release = beat;
  release_cycle = beat + RELEASE_AFTER;
  fork
    hold_write_addresses(beat - AW_LEAD, AW_HOLD + AW_LEAD);
  join_none
  timed_write("RELEASE of bank 2", release_cycle, EDGE_OWN_CMD, EDGE_RELEASE);
  timed_read(beat + STATUS_AFTER, EDGE_DMA_STATUS, status, status_cycle);
  if (status !== EDGE_BUSY) begin
    note_error($sformatf("DMA_STATUS 0x%08x in cycle %0d after the RELEASE, expected 0x%08x",
                         status, status_cycle, EDGE_BUSY));
  end
  wait_idle(idle);

  if (!beat_taken(r_from, beat)) note_error($sformatf("no R beat taken in cycle %0d", beat));
  index = find_request(aw_log, data[1], aw_from);
  if (index < 0 || aw_log[index].presented >= release_cycle || aw_log[index].cycle <= release_cycle) begin
    note_error("the write request of D1 did not wait across the RELEASE");
  end else begin
    $display("D1 write request presented in cycle %0d, taken in %0d, RELEASE in %0d",
             aw_log[index].presented, aw_log[index].cycle, release_cycle);
  end
  for (int k = aw_from; k < aw_log.size(); k++) begin
    if (aw_log[k].presented <= idle && request_owner(aw_log[k].address, data) >= 2) begin
      note_error($sformatf("write request at 0x%08x for a descriptor behind the stop",
                           aw_log[k].address));
    end
  end
  for (int k = w_from; k < w_cycles.size(); k++) begin
    if (w_cycles[k] <= idle && w_strobes[k] != 16'hFFFF) begin
      note_error($sformatf("W beat in cycle %0d with strobes %04x", w_cycles[k], w_strobes[k]));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Prefetch depth behind a waiting write request
// ----------------------------------------------------------------------------
task automatic phase_depth();
  logic [31:0] data[] = '{32'h20040, 32'h41010, 32'h41020, 32'h41030,
                          32'h41040, 32'h41050, 32'h41060, 32'h41070};
  longint fetched[DEPTH_COUNT];
  longint fetch_taken[DEPTH_COUNT];
  longint fetch_beat[DEPTH_COUNT];
  longint started[DEPTH_COUNT];
  int ar_from = ar_log.size();
  int aw_from = aw_log.size();
  int index;
  int unsigned early = 0;
  int unsigned waiting;
  longint beat, idle;

  fork
    hold_read(data[0]);
  join_none
  wait_request(ar_log, data[0], ar_from, "D0 of the depth list", index);
  if (index < 0) return;
  beat = ar_log[index].cycle + READ_HOLD;
  read_release = beat;
  fork
    hold_write_addresses(beat - AW_LEAD, AW_HOLD + AW_LEAD);
  join_none
  wait_idle(idle);

  for (int d = 0; d < DEPTH_COUNT; d++) begin
    index = find_request(ar_log, DEPTH_LIST + DESC_BYTES * d, ar_from);
    fetched[d] = index < 0 ? -1 : ar_log[index].presented;
    fetch_taken[d] = index < 0 ? -1 : ar_log[index].cycle;
    fetch_beat[d] = index < 0 ? -1 : last_beat(index);
    index = d == 0 ? find_request(ar_log, data[d], ar_from) : find_request(aw_log, data[d], aw_from);
    started[d] = index < 0 ? -1 : (d == 0 ? ar_log[index].cycle : aw_log[index].cycle);
    if (fetched[d] < 0 || fetch_beat[d] < 0 || started[d] < 0) begin
      note_error($sformatf("descriptor %0d of the depth list was not fetched and started", d));
      return;
    end
  end
  for (int d = 2; d < DEPTH_COUNT; d++) if (fetched[d] < started[1]) early++;
  $display("%0d descriptors fetched ahead of D1 while its write request waited", early);

  // One fetch outstanding
  for (int d = 1; d < DEPTH_COUNT; d++) begin
    if (fetch_taken[d] <= fetch_beat[d-1]) begin
      note_error($sformatf("fetch of D%0d taken in cycle %0d, the fetch of D%0d returned in %0d",
                           d, fetch_taken[d], d - 1, fetch_beat[d-1]));
    end
  end

  // A fetched descriptor waits from its fetch beat until the DMA acts on its
  // start, two cycles after its first handshake. A fetch may be requested
  // only while at most one waits.
  for (int d = 1; d < DEPTH_COUNT; d++) begin
    waiting = 0;
    for (int k = 0; k < d; k++) begin
      if (fetch_beat[k] <= fetched[d] && started[k] + 2 > fetched[d]) waiting++;
    end
    if (waiting > 1) begin
      note_error($sformatf("fetch of D%0d requested in cycle %0d while %0d descriptors waited",
                           d, fetched[d], waiting));
    end
  end
endtask

// ----------------------------------------------------------------------------
// DMA_CUR_DESC while read requests wait
// ----------------------------------------------------------------------------

// arready opens for one cycle at a time
task automatic open_reads(input longint open);
  do @(negedge clk); while (cycle + 1 < open);
  sysmem.ar_stall = 0;
  @(negedge clk);
  sysmem.ar_stall = STALL_ALL;
endtask

// While a read request waits, its handshake comes in the cycle arready
// opens. The host then reads DMA_CUR_DESC one or two cycles after that
// handshake, in turn, and again halfway to the next opening.
task automatic gate_reads(input longint first_open);
  logic [31:0] value;
  longint read_cycle, handshake;
  int unsigned background = sysmem.ar_stall;
  int unsigned turn = 0;
  sysmem.ar_stall = STALL_ALL;
  do @(negedge clk); while (cycle + 1 < first_open);
  while (dma_busy) begin
    if (m_axi_arvalid === 1'b1) begin
      handshake = cycle + read_latency + 3;
      fork
        open_reads(handshake);
      join_none
      timed_read(handshake + 1 + turn % 2, EDGE_DMA_CUR_DESC, value, read_cycle);
      cur_desc_reads.push_back('{read_cycle, value});
      turn++;
    end else begin
      sysmem.ar_stall = 0;
      do @(negedge clk); while (!(m_axi_arvalid && m_axi_arready) && dma_busy);
      sysmem.ar_stall = STALL_ALL;
      handshake = cycle;
    end
    if (!dma_busy) break;
    timed_read(handshake + AR_GAP / 2, EDGE_DMA_CUR_DESC, value, read_cycle);
    cur_desc_reads.push_back('{read_cycle, value});
    do @(negedge clk); while (cycle < handshake + AR_GAP);
  end
  sysmem.ar_stall = background;
endtask

task automatic phase_show();
  logic [31:0] data[] = '{32'h42000, 32'h20060, 32'h20070, 32'h20080};
  longint started[SHOW_COUNT];
  int ar_from = ar_log.size();
  int aw_from = aw_log.size();
  int index;
  int unsigned next_reads = 0;
  int unsigned second_reads = 0;
  longint beat, idle, read_cycle, latest;
  logic [31:0] value, expected;
  bit shown[SHOW_COUNT];

  cur_desc_reads.delete();
  fork
    hold_response();
  join_none
  wait_request(aw_log, data[0], aw_from, "D0 of the show list", index);
  if (index < 0) return;
  beat = aw_log[index].cycle + B_HOLD;
  response_release = beat;
  do @(negedge clk); while (cycle + 1 < beat - AR_LEAD - 1);
  fork
    gate_reads(beat - AR_LEAD + AR_HOLD);
    begin
      do @(negedge clk); while (!(m_axi_arvalid && m_axi_araddr == data[1]) && dma_busy);
      timed_read(cycle + SHOW_READ_AFTER, EDGE_DMA_CUR_DESC, value, read_cycle);
      cur_desc_reads.push_front('{read_cycle, value});
    end
  join
  wait_idle(idle);

  for (int d = 0; d < SHOW_COUNT; d++) begin
    index = d == 0 ? find_request(aw_log, data[d], aw_from) : find_request(ar_log, data[d], ar_from);
    started[d] = index < 0 ? -1 : (d == 0 ? aw_log[index].cycle : ar_log[index].cycle);
    if (started[d] < 0) note_error($sformatf("D%0d of the show list never started", d));
  end

  // The register names the descriptor whose first handshake came last, from
  // the second cycle after that handshake. START leaves the last descriptor
  // of the depth list in it.
  foreach (cur_desc_reads[k]) begin
    latest = -1;
    expected = DEPTH_LIST + DESC_BYTES * (DEPTH_COUNT - 1);
    for (int d = 0; d < SHOW_COUNT; d++) begin
      if (started[d] >= 0 && started[d] + 2 <= cur_desc_reads[k].cycle && started[d] > latest) begin
        latest = started[d];
        expected = SHOW_LIST + DESC_BYTES * d;
      end
      if (d > 0 && started[d] >= 0 && cur_desc_reads[k].cycle == started[d] + 1) next_reads++;
      if (d > 0 && started[d] >= 0 && cur_desc_reads[k].cycle == started[d] + 2) second_reads++;
    end
    if (cur_desc_reads[k].value !== expected) begin
      note_error($sformatf("DMA_CUR_DESC 0x%08x in cycle %0d, expected 0x%08x",
                           cur_desc_reads[k].value, cur_desc_reads[k].cycle, expected));
    end
    for (int d = 0; d < SHOW_COUNT; d++) if (expected == SHOW_LIST + DESC_BYTES * d) shown[d] = 1'b1;
  end
  $display("DMA_CUR_DESC read %0d times, %0d in the cycle after a start handshake, %0d in the second",
           cur_desc_reads.size(), next_reads, second_reads);
  if (next_reads == 0 || second_reads == 0) note_error("no DMA_CUR_DESC read fell next to a start handshake");
  for (int d = 1; d < SHOW_COUNT; d++) begin
    if (!shown[d]) note_error($sformatf("no DMA_CUR_DESC read fell in the start of D%0d", d));
  end
endtask

// ----------------------------------------------------------------------------
// Bank taken the cycle after the last OKAY response
// ----------------------------------------------------------------------------
task automatic phase_take();
  int aw_from = aw_log.size();
  int b_from = b_cycles.size();
  int index;
  longint take_cycle, idle;

  fork
    hold_response();
  join_none
  wait_request(aw_log, 32'h43000, aw_from, "the take list", index);
  if (index < 0) return;
  take_cycle = aw_log[index].cycle + TAKE_AFTER;
  response_release = take_cycle + 1;
  timed_write("TRANSFER of bank 5 to the FE", take_cycle, EDGE_OWN_CMD, EDGE_TRANSFER);
  wait_idle(idle);
  if (b_cycles.size() != b_from + 1 || b_cycles[b_from] != take_cycle + 1 ||
      b_responses[b_from] != RESP_OKAY) begin
    note_error($sformatf("the OKAY response of the take list was not taken in cycle %0d",
                         take_cycle + 1));
  end
endtask

// ----------------------------------------------------------------------------
// ABORT cutting three cycles after the last read beat of a LOAD
// ----------------------------------------------------------------------------
task automatic phase_abort();
  int ar_from = ar_log.size();
  int aw_from = aw_log.size();
  int r_from = r_cycles.size();
  int index;
  longint abort_cycle, beat, idle;

  fork
    hold_read(32'h20090);
  join_none
  wait_request(ar_log, 32'h20090, ar_from, "D0 of the abort list", index);
  if (index < 0) return;
  abort_cycle = ar_log[index].cycle + ABORT_AFTER;
  beat = abort_cycle - ABORT_BEAT_LEAD;
  read_release = beat;
  timed_write("ABORT", abort_cycle, EDGE_DMA_CTRL, EDGE_ABORT);
  wait_idle(idle);

  if (!beat_taken(r_from, beat)) note_error($sformatf("no R beat taken in cycle %0d", beat));
  for (int k = ar_from; k < ar_log.size(); k++) begin
    if (ar_log[k].presented >= abort_cycle + 2) begin
      note_error($sformatf("read request at 0x%08x presented in cycle %0d after the ABORT",
                           ar_log[k].address, ar_log[k].presented));
    end
  end
  for (int k = aw_from; k < aw_log.size(); k++) begin
    if (aw_log[k].presented >= abort_cycle + 2) begin
      note_error($sformatf("write request at 0x%08x presented in cycle %0d after the ABORT",
                           aw_log[k].address, aw_log[k].presented));
    end
  end
endtask

// ============================================================================
// Hooks
// ============================================================================

task automatic hook_configure();
  poll_hold = 1'b1;
endtask

task automatic hook_before_release();
  measure_latency();
endtask

// The mailbox poll waits until the timed accesses are over
task automatic hook_running();
  phase_wait();
  phase_depth();
  phase_show();
  phase_take();
  phase_abort();
  edges_done = 1'b1;
  poll_hold  = 1'b0;
  wait (program_done);
endtask

// ============================================================================
// Checks
// ============================================================================

task automatic check_row(input string name, input logic [31:0] target, input logic [31:0] source);
  if (!sysmem.row_exists(target) || sysmem.peek(target) !== edge_row(source)) begin
    note_error($sformatf("%s: row at 0x%08x is %032x, expected %032x", name, target,
                         sysmem.peek(target), edge_row(source)));
  end
endtask

task automatic hook_after_end();
  int unsigned requests = 0;
  if (!edges_done) note_error("the phases did not all run");
  check_row("D1 of the wait list", 32'h40000, 32'h20010);
  check_row("D2 after the restart", 32'h40010, 32'h20020);
  check_row("D3 after the restart", 32'h40020, 32'h20030);
  for (int k = 1; k < 8; k++) check_row("depth list", 32'h41000 + 32'(16 * k), 32'h20010);
  check_row("D0 of the show list", 32'h42000, 32'h20010);
  check_row("take list", 32'h43000, 32'h20050);
  check_row("D0 of the abort list", 32'h45000, 32'h20090);
  for (int k = 0; k < 3; k++) check_row("loads of the show list", 32'h46000 + 32'(16 * k), 32'h20060 + 32'(16 * k));
  foreach (aw_log[k]) if (aw_log[k].address == 32'h40000) requests++;
  if (requests != 1) note_error($sformatf("D1 of the wait list written %0d times", requests));
endtask
