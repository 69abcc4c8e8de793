// ============================================================================
// mbp_dma_plan.sv  Burst planner and descriptors in flight
// ============================================================================

module mbp_dma_plan
  import mbp_pkg::*;
  import mbp_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control
    input logic clear_i,
    input logic run_i,

    // Descriptors in list order
    input  logic      desc_valid_i,
    input  dma_desc_t desc_i,
    output logic      desc_pop_o,

    // Bank ownership in effect
    input owner_e [NUM_BANKS-1:0] owner_i,

    // Address channels
    input  logic load_idle_i,
    input  logic save_idle_i,
    input  logic issue_i,
    output logic waiting_o,

    // Burst credits
    input  logic fetch_req_i,
    input  logic fetch_take_i,
    input  logic retire_read_i,
    input  logic retire_write_i,
    output logic credit_free_o,

    // Planned bursts
    output dma_burst_t                     burst_o,
    input  logic                           load_ready_i,
    output logic                           load_push_o,
    input  logic                           save_ready_i,
    input  logic       [DMA_ROW_COUNT_W:0] save_rows_free_i,
    output logic                           save_push_o,

    // Completion, oldest descriptor first
    input  logic complete_i,
    output logic desc_done_o,
    output logic irq_done_o,
    output logic list_done_o,

    // Faults found here
    output logic                    fault_o,
    output dma_cause_e              fault_cause_o,
    output logic       [AXI_AW-1:0] fault_addr_o,

    // Descriptor addresses
    output logic [DMA_SLOTS-1:0][AXI_AW-1:0] slot_addr_o,
    input  logic [   AXI_AW-1:0]             fetch_addr_i,
    output logic [   AXI_AW-1:0]             oldest_addr_o,
    output logic [   AXI_AW-1:0]             cur_desc_o
);

  localparam int unsigned RING_COUNT_W = $clog2(DMA_SLOTS + 1);

  // Current descriptor
  logic                                        cur_valid_q;
  // Address and rows are tracked in next_addr_q and rows_left_q
  /* verilator lint_off UNUSEDSIGNAL */
  dma_desc_t                                   cur_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                        opened_q;
  logic      [         AXI_AW-1:0]             next_addr_q;
  logic      [     DMA_ROWS_W-1:0]             rows_left_q;
  logic      [     DMA_SLOT_W-1:0]             cur_slot_q;
  logic      [         AXI_AW-1:0]             cur_desc_q;

  // First request planned but not yet through its address handshake
  logic                                        pending_q;
  logic                                        issue_q;

  // Ring of descriptors in flight
  logic      [      DMA_SLOTS-1:0]             slot_valid_q;
  logic      [      DMA_SLOTS-1:0][AXI_AW-1:0] slot_addr_q;
  logic      [      DMA_SLOTS-1:0][BANK_W-1:0] slot_bank_q;
  logic      [      DMA_SLOTS-1:0]             slot_irq_q;
  logic      [      DMA_SLOTS-1:0]             slot_last_q;
  logic      [     DMA_SLOT_W-1:0]             head_q;
  logic      [     DMA_SLOT_W-1:0]             tail_q;
  logic      [   RING_COUNT_W-1:0]             ring_count_q;
  dma_dir_e                                    ring_dir_q;

  logic      [   DMA_CREDIT_W-1:0]             credits_q;

  logic      [DMA_PAGE_ROWS_W-1:0]             to_page_end;
  logic      [    DMA_BEATS_W-1:0]             beats;
  logic                                        good;
  logic                                        ring_empty;
  logic                                        ring_full;
  logic                                        same_direction;
  logic                                        owned;
  logic                                        may_start;
  logic                                        channel_idle;
  logic                                        room;
  logic                                        credit_ok;
  logic                                        plan;
  logic                                        opening;
  logic                                        finishing;
  logic                                        load_next;
  logic                                        start_fault;
  logic                                        desc_fault;
  logic      [      DMA_SLOTS-1:0]             slot_lost;
  logic                                        pending_lost;
  logic                                        head_lost;
  logic                                        younger_lost;
  logic      [     DMA_SLOT_W-1:0]             younger_slot;
  logic                                        lost;
  logic      [         AXI_AW-1:0]             waiting_addr;
  logic      [         AXI_AW-1:0]             head_addr;
  logic      [         AXI_AW-1:0]             second_addr;

  // ==========================================================================
  // Burst size
  // ==========================================================================

  // A burst ends at 16 beats, at the end of the descriptor or at a 4 KiB line
  assign to_page_end = DMA_PAGE_ROWS_W'(DMA_PAGE_ROWS)
      - DMA_PAGE_ROWS_W'(next_addr_q[DMA_ROW_ADDR_LSB+:DMA_PAGE_ROWS_W-1]);

  always_comb begin
    beats = DMA_BEATS_W'(DMA_MAX_BEATS);
    if (rows_left_q < DMA_ROWS_W'(DMA_MAX_BEATS)) begin
      beats = DMA_BEATS_W'(rows_left_q);
    end
    if (to_page_end < DMA_PAGE_ROWS_W'(beats)) begin
      beats = DMA_BEATS_W'(to_page_end);
    end
  end

  // ==========================================================================
  // Issue conditions
  // ==========================================================================
  assign good = cur_valid_q && cur_q.cause == DMA_CAUSE_NONE;
  assign ring_empty = (ring_count_q == '0);
  assign ring_full = (ring_count_q == RING_COUNT_W'(DMA_SLOTS));
  assign same_direction = ring_empty || ring_dir_q == cur_q.dir;
  assign owned = (owner_i[cur_q.bank] == OWNER_DMA);
  assign may_start = !ring_full && same_direction;

  // A descriptor opens only on a quiet address channel, so its first request
  // is presented 2 cycles later and never waits behind another one
  assign channel_idle = (cur_q.dir == DMA_DIR_LOAD) ? (load_idle_i && !fetch_req_i) : save_idle_i;

  assign room = (cur_q.dir == DMA_DIR_LOAD) ? load_ready_i
      : (save_ready_i && save_rows_free_i >= (DMA_ROW_COUNT_W + 1)'(beats));

  // A waiting descriptor fetch keeps the last credit back, whether or not
  // the read address channel takes it in this cycle. Testing the grant here
  // would put arready in front of the whole planner.
  assign credit_ok = fetch_req_i ? (credits_q < DMA_CREDIT_W'(DMA_MAX_OUTSTANDING - 1))
      : (credits_q < DMA_CREDIT_W'(DMA_MAX_OUTSTANDING));
  assign credit_free_o = (credits_q < DMA_CREDIT_W'(DMA_MAX_OUTSTANDING));

  assign plan = run_i && good && (opened_q || (may_start && owned && channel_idle)) && room
      && credit_ok;
  assign opening = plan && !opened_q;
  assign finishing = plan && (DMA_ROWS_W'(beats) == rows_left_q);

  // The next descriptor waits until this one's first request is through
  assign load_next = run_i && desc_valid_i && (!cur_valid_q || (finishing && opened_q))
      && (!pending_q || issue_q);
  assign desc_pop_o = load_next;

  // Fetched descriptors without a first handshake, apart from the queue
  assign waiting_o = (cur_valid_q && !opened_q) || pending_q;

  // A descriptor on a bank not held waits for the earlier ones before it
  // faults, because the bank may still be handed over in that time
  assign start_fault = run_i && good && !opened_q && may_start && !owned && ring_empty;
  assign desc_fault = run_i && cur_valid_q && cur_q.cause != DMA_CAUSE_NONE && ring_empty;

  // ==========================================================================
  // Planned burst
  // ==========================================================================
  always_comb begin
    burst_o.addr   = next_addr_q;
    burst_o.len    = (DMA_BEATS_W - 1)'(beats - 1'b1);
    burst_o.bank   = cur_q.bank;
    burst_o.offset = cur_q.offset;
    burst_o.open   = !opened_q;
    burst_o.last   = finishing;
    burst_o.slot   = opened_q ? cur_slot_q : tail_q;
  end

  assign load_push_o = plan && cur_q.dir == DMA_DIR_LOAD;
  assign save_push_o = plan && cur_q.dir == DMA_DIR_SAVE;

  // ==========================================================================
  // Current descriptor
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      cur_valid_q <= 1'b0;
      opened_q    <= 1'b0;
      next_addr_q <= '0;
      rows_left_q <= '0;
      cur_slot_q  <= '0;
    end else if (load_next) begin
      cur_valid_q <= 1'b1;
      opened_q    <= 1'b0;
      next_addr_q <= desc_i.sys_addr;
      rows_left_q <= desc_i.rows;
    end else if (plan) begin
      cur_valid_q <= !finishing;
      opened_q    <= 1'b1;
      next_addr_q <= next_addr_q + AXI_AW'({beats, 4'd0});
      rows_left_q <= rows_left_q - DMA_ROWS_W'(beats);
      if (!opened_q) begin
        cur_slot_q <= tail_q;
      end
    end
  end

  // The handshake is registered before it starts the descriptor, so the
  // ready inputs reach only these flops
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      pending_q <= 1'b0;
      issue_q   <= 1'b0;
    end else begin
      issue_q <= issue_i && pending_q;
      if (opening) begin
        pending_q <= 1'b1;
      end else if (issue_q) begin
        pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_next) begin
      cur_q <= desc_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cur_desc_q <= '0;
    end else if (issue_q) begin
      cur_desc_q <= cur_q.addr;
    end
  end

  assign cur_desc_o = cur_desc_q;

  // ==========================================================================
  // Descriptor ring
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      slot_valid_q <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      ring_count_q <= '0;
      ring_dir_q   <= DMA_DIR_LOAD;
    end else begin
      if (issue_q) begin
        slot_valid_q[tail_q] <= 1'b1;
        tail_q <= tail_q + 1'b1;
        ring_dir_q <= cur_q.dir;
      end
      if (complete_i && run_i) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      if (issue_q && !(complete_i && run_i)) begin
        ring_count_q <= ring_count_q + 1'b1;
      end else if (!issue_q && (complete_i && run_i)) begin
        ring_count_q <= ring_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (opening) begin
      slot_addr_q[tail_q] <= cur_q.addr;
      slot_bank_q[tail_q] <= cur_q.bank;
      slot_irq_q[tail_q]  <= cur_q.irq;
      slot_last_q[tail_q] <= cur_q.last;
    end
  end

  assign desc_done_o = complete_i && run_i;
  assign irq_done_o  = desc_done_o && slot_irq_q[head_q];
  assign list_done_o = desc_done_o && slot_last_q[head_q];
  assign slot_addr_o = slot_addr_q;

  // ==========================================================================
  // Burst credits
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      credits_q <= '0;
    end else begin
      credits_q <= credits_q + DMA_CREDIT_W'(plan) + DMA_CREDIT_W'(fetch_take_i)
          - DMA_CREDIT_W'(retire_read_i) - DMA_CREDIT_W'(retire_write_i);
    end
  end

  // ==========================================================================
  // Ownership watch
  // ==========================================================================
  always_comb begin
    for (int slot = 0; slot < DMA_SLOTS; slot++) begin
      slot_lost[slot] = slot_valid_q[slot] && owner_i[slot_bank_q[slot]] != OWNER_DMA;
    end
  end

  // A presented request cannot be withdrawn, so a pending descriptor is
  // watched like one in the ring
  assign pending_lost = pending_q && owner_i[cur_q.bank] != OWNER_DMA;

  // Oldest descriptor on a lost bank, so the record names the first one hit
  always_comb begin
    younger_lost = pending_lost;
    younger_slot = tail_q;
    for (int age = DMA_SLOTS - 1; age >= 1; age--) begin
      if (slot_lost[head_q+DMA_SLOT_W'(age)]) begin
        younger_lost = 1'b1;
        younger_slot = head_q + DMA_SLOT_W'(age);
      end
    end
  end

  // A head that completes in the cycle of the change keeps its completion,
  // because its last access or response came before the change. The
  // completion enters only the last gate, to keep the bank refusal path short.
  assign head_lost = slot_lost[head_q] && !complete_i;
  assign lost = head_lost || younger_lost;

  // ==========================================================================
  // Faults
  // ==========================================================================
  always_comb begin
    fault_o = 1'b0;
    fault_cause_o = DMA_CAUSE_NONE;
    fault_addr_o = '0;
    if (run_i && lost) begin
      fault_o = 1'b1;
      fault_cause_o = DMA_CAUSE_BANK;
      fault_addr_o = head_lost ? slot_addr_q[head_q] : slot_addr_q[younger_slot];
    end else if (start_fault) begin
      fault_o = 1'b1;
      fault_cause_o = DMA_CAUSE_BANK;
      fault_addr_o = cur_q.addr;
    end else if (desc_fault) begin
      fault_o = 1'b1;
      fault_cause_o = cur_q.cause;
      fault_addr_o = cur_q.addr;
    end
  end

  // ==========================================================================
  // Oldest unfinished descriptor
  // ==========================================================================
  always_comb begin
    if (cur_valid_q || pending_q) begin
      waiting_addr = cur_q.addr;
    end else if (desc_valid_i) begin
      waiting_addr = desc_i.addr;
    end else begin
      waiting_addr = fetch_addr_i;
    end
  end

  assign head_addr = ring_empty ? waiting_addr : slot_addr_q[head_q];
  assign second_addr = (ring_count_q > RING_COUNT_W'(1)) ? slot_addr_q[head_q+1'b1] : waiting_addr;

  // Taken after the completion of this cycle
  assign oldest_addr_o = complete_i ? second_addr : head_addr;

endmodule
