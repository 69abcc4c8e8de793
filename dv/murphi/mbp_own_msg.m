-- ============================================================================
-- mbp_own_msg.m  Bank ownership protocol, message model
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  BANK_COUNT  : 2;
  ROW_COUNT   : 2;    -- rows of one DMA descriptor
  READ_LIMIT  : 1;    -- reads outstanding per cluster read port
  DRAIN_DEPTH : 2;    -- reads in flight per bank

type
  bank_t  : 0..BANK_COUNT-1;
  row_t   : 0..ROW_COUNT;
  read_t  : 0..BANK_COUNT*DRAIN_DEPTH;
  slot_t  : 0..DRAIN_DEPTH-1;
  depth_t : 0..DRAIN_DEPTH;

  owner_t  : enum { NONE, ALU, MAC, DMA };
  port_t   : enum { ALU_A, MAC_A, MAC_S, DMA_PORT };
  kind_t   : enum { CLAIM, RELEASE, TRANSFER };
  mode_t   : enum { RUNNING, FAULTED };
  dma_t    : enum { IDLE, INBOUND, OUTBOUND, FAILED };

  flight_t : record
    valid : boolean;
    owner : owner_t;
  end;

  drain_t : record
    count : depth_t;
    port  : array [slot_t] of port_t;
  end;

  cluster_t : record
    mode    : mode_t;
    refusal : boolean;
  end;

  -- rows counts rows written (inbound) or rows read (outbound)
  engine_t : record
    state     : dma_t;
    bank      : bank_t;
    rows      : row_t;
    reads     : row_t;
    beats_due : row_t;
    owed      : row_t;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------
var
  -- ownership table
  table  : array [bank_t] of owner_t;
  flight : array [bank_t] of flight_t;

  -- clusters and their read ports
  cluster : array [owner_t] of cluster_t;
  reads   : array [port_t] of read_t;

  -- read data on its way back, in bank order
  drain : array [bank_t] of drain_t;

  -- DMA and the AXI channels
  dma          : engine_t;
  axi_r_beats  : row_t;
  axi_w_expect : row_t;

  -- checker
  list_failed : boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
function port_owner(port : port_t) : owner_t;
begin
  switch port
    case ALU_A:        return ALU;
    case MAC_A, MAC_S: return MAC;
  else
    return DMA;
  endswitch;
end;

function is_cluster(owner : owner_t) : boolean;
begin
  return owner = ALU | owner = MAC;
end;

function write_ok(kind : kind_t; bank : bank_t; named : owner_t;
                  owner : owner_t) : boolean;
begin
  if flight[bank].valid then
    return false;
  endif;
  switch kind
    case CLAIM:
      return table[bank] = NONE & owner != NONE;
    case RELEASE:
      return named = table[bank] & named != NONE;
  else
    return named = table[bank] & named != NONE
         & owner != NONE & owner != named;
  endswitch;
end;

function dma_unfinished_on(bank : bank_t) : boolean;
begin
  return (dma.state = INBOUND | dma.state = OUTBOUND)
       & dma.bank = bank & dma.rows < ROW_COUNT;
end;

function port_reads_in_flight(port : port_t) : 0..BANK_COUNT*DRAIN_DEPTH;
var
  count : 0..BANK_COUNT*DRAIN_DEPTH;
begin
  count := 0;
  for b : bank_t do
    for s : slot_t do
      if s < drain[b].count & drain[b].port[s] = port then
        count := count + 1;
      endif;
    endfor;
  endfor;
  return count;
end;

procedure push_drain(bank : bank_t; port : port_t);
begin
  drain[bank].port[drain[bank].count] := port;
  drain[bank].count := drain[bank].count + 1;
end;

procedure pop_drain(bank : bank_t);
begin
  for s : slot_t do
    if s + 1 < drain[bank].count then
      drain[bank].port[s] := drain[bank].port[s + 1];
    endif;
  endfor;
  drain[bank].count := drain[bank].count - 1;
  undefine drain[bank].port[drain[bank].count];
end;

procedure refuse(owner : owner_t);
begin
  cluster[owner].refusal := true;
end;

procedure dma_fail();
begin
  dma.state := FAILED;
  undefine dma.bank;
  undefine dma.rows;
end;

procedure dma_idle();
begin
  undefine dma;
  dma.state := IDLE;
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  for b : bank_t do
    table[b] := NONE;
    undefine flight[b];
    flight[b].valid := false;
    undefine drain[b];
    drain[b].count := 0;
  endfor;
  for o : owner_t do
    undefine cluster[o];
    if is_cluster(o) then
      cluster[o].mode    := RUNNING;
      cluster[o].refusal := false;
    endif;
  endfor;
  for p : port_t do
    reads[p] := 0;
  endfor;
  dma_idle();
  axi_r_beats  := 0;
  axi_w_expect := 0;
  list_failed  := false;
end;

-- ----------------------------------------------------------------------------
-- Ownership writes
-- ----------------------------------------------------------------------------
-- A write is checked against the table and the change in flight when it is
-- made, and a refused write changes nothing.  Controller and host writes reach
-- the same check, so one rule stands for both and their writes interleave in
-- any order.
ruleset kind : kind_t; bank : bank_t; named : owner_t; owner : owner_t do
rule "ownership write"
  (kind = CLAIM -> named = NONE) & (kind = RELEASE -> owner = NONE)
==>
begin
  if write_ok(kind, bank, named, owner) then
    flight[bank].valid := true;
    flight[bank].owner := owner;
  else
    cover "write refused while a change is in flight" flight[bank].valid;
  endif;
end;
end;

ruleset bank : bank_t do
rule "change takes effect"
  flight[bank].valid
==>
var
  old : owner_t;
begin
  old         := table[bank];
  table[bank] := flight[bank].owner;
  undefine flight[bank];
  flight[bank].valid := false;
  assert old != table[bank] "accepted write left the owner as it was";

  -- checker
  if old = DMA & dma_unfinished_on(bank) then
    list_failed := true;
  endif;

  -- taken from the DMA with a descriptor unfinished
  if old = DMA & dma_unfinished_on(bank) then
    cover "bank taken from an unfinished DMA descriptor" true;
    dma_fail();
  endif;
end;
end;

-- ----------------------------------------------------------------------------
-- Clusters
-- ----------------------------------------------------------------------------
-- A cluster goes on presenting steps until it takes its refusal.
ruleset port : port_t; bank : bank_t do
rule "cluster read"
  (port = ALU_A | port = MAC_A)
  & cluster[port_owner(port)].mode = RUNNING
  & reads[port] < READ_LIMIT & drain[bank].count < DRAIN_DEPTH
==>
begin
  if table[bank] = port_owner(port) then
    push_drain(bank, port);
    reads[port] := reads[port] + 1;
  else
    refuse(port_owner(port));
  endif;
end;
end;

ruleset bank : bank_t do
rule "cluster write"
  cluster[MAC].mode = RUNNING
==>
begin
  if table[bank] != MAC then
    refuse(MAC);
  endif;
end;
end;

ruleset owner : owner_t do
rule "cluster takes refusal"
  is_cluster(owner) & cluster[owner].refusal
==>
begin
  cluster[owner].refusal := false;
  cluster[owner].mode    := FAULTED;
end;
end;

-- The cluster keeps counting its accepted reads through the fault and drops
-- their data, so the fault clears only once they are back.
ruleset owner : owner_t do
rule "cluster fault cleared"
  is_cluster(owner) & cluster[owner].mode = FAULTED & !cluster[owner].refusal
  & forall p : port_t do port_owner(p) = owner -> reads[p] = 0 endforall
==>
begin
  cluster[owner].mode := RUNNING;
end;
end;

-- ----------------------------------------------------------------------------
-- Read data
-- ----------------------------------------------------------------------------
-- Data goes to the port named in the tag taken at acceptance, whoever owns
-- the bank now.
ruleset bank : bank_t do
rule "read data returns"
  drain[bank].count > 0
==>
var
  source      : port_t;
  destination : port_t;
begin
  source      := drain[bank].port[0];
  destination := source;
  pop_drain(bank);
  cover "read data drains to the previous owner"
    table[bank] != port_owner(destination);

  assert destination = source "read data routed to another port";
  if reads[destination] = 0 then
    error "read data at a port with no read outstanding";
  endif;
  reads[destination] := reads[destination] - 1;

  if destination = DMA_PORT then
    switch dma.state
      case OUTBOUND:
        if axi_w_expect = 0 then
          error "W beat beyond the burst";
        endif;
        assert !list_failed "W beat written from a failed descriptor";
        dma.reads    := dma.reads - 1;
        dma.owed     := dma.owed - 1;
        axi_w_expect := axi_w_expect - 1;
        if dma.owed = 0 then
          dma_idle();
        endif;
      case FAILED:
        cover "drained row dropped by a failed DMA" true;
        dma.reads := dma.reads - 1;
    else
      error "row data at a DMA with no read outstanding";
    endswitch;
  elsif cluster[port_owner(destination)].mode = FAULTED then
    cover "read data dropped by a faulted cluster" true;
  endif;
end;
end;

-- ----------------------------------------------------------------------------
-- DMA
-- ----------------------------------------------------------------------------
ruleset outbound : boolean; bank : bank_t do
rule "DMA starts a descriptor"
  dma.state = IDLE
==>
begin
  dma.bank      := bank;
  dma.rows      := 0;
  dma.reads     := 0;
  dma.owed      := 0;
  dma.beats_due := 0;
  list_failed   := false;
  if outbound then
    dma.state    := OUTBOUND;
    dma.owed     := ROW_COUNT;
    axi_w_expect := ROW_COUNT;
  else
    dma.state     := INBOUND;
    dma.beats_due := ROW_COUNT;
    axi_r_beats   := ROW_COUNT;
  endif;
end;
end;

-- A read beat may arrive at any time after its burst was requested.  A
-- refused step stops the DMA in the same step.  In the design a DMA step is
-- refused only after a change took its bank, and the bank cannot come back
-- before the DMA has stopped presenting steps.
rule "AXI read beat arrives"
  axi_r_beats > 0
==>
begin
  axi_r_beats := axi_r_beats - 1;
  switch dma.state
    case INBOUND:
      dma.beats_due := dma.beats_due - 1;
      if table[dma.bank] = DMA then
        assert !list_failed "stale DMA beat written";
        dma.rows := dma.rows + 1;
        if dma.rows = ROW_COUNT then
          dma_idle();
        endif;
      else
        list_failed := true;
        dma_fail();
      endif;
    case FAILED:
      if dma.beats_due = 0 then
        error "read beat at a DMA expecting none";
      endif;
      cover "late read beat discarded" true;
      dma.beats_due := dma.beats_due - 1;
  else
    error "read beat at a DMA expecting none";
  endswitch;
end;

rule "DMA reads a row"
  dma.state = OUTBOUND & dma.rows < ROW_COUNT
  & drain[dma.bank].count < DRAIN_DEPTH
==>
begin
  if table[dma.bank] = DMA then
    push_drain(dma.bank, DMA_PORT);
    reads[DMA_PORT] := reads[DMA_PORT] + 1;
    dma.rows        := dma.rows + 1;
    dma.reads       := dma.reads + 1;
  else
    list_failed := true;
    dma_fail();
  endif;
end;

-- A failed write-out still completes its burst, every owed beat with all
-- strobes low.
rule "DMA sends a beat with strobes low"
  dma.state = FAILED & dma.owed > 0
==>
begin
  if axi_w_expect = 0 then
    error "W beat beyond the burst";
  endif;
  cover "owed beat sent with strobes low" true;
  dma.owed     := dma.owed - 1;
  axi_w_expect := axi_w_expect - 1;
end;

rule "DMA fault cleared"
  dma.state = FAILED & dma.beats_due = 0 & dma.reads = 0 & dma.owed = 0
==>
begin
  dma_idle();
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "a change in flight names a new owner"
  forall b : bank_t do
    flight[b].valid -> flight[b].owner != table[b]
  endforall;

invariant "every outstanding read is in a bank drain exactly once"
  forall p : port_t do reads[p] = port_reads_in_flight(p) endforall;

invariant "DMA counts match the AXI channels"
  (dma.state = INBOUND | dma.state = FAILED -> dma.beats_due = axi_r_beats)
  & (dma.state = OUTBOUND | dma.state = FAILED -> dma.owed = axi_w_expect)
  & (dma.state = IDLE -> axi_r_beats = 0 & axi_w_expect = 0);

liveness "outstanding reads complete"
  forall p : port_t do reads[p] = 0 endforall;

liveness "DMA bursts complete"
  axi_r_beats = 0 & axi_w_expect = 0;
