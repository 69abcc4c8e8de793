-- ============================================================================
-- mbp_own_pipe.m  Crossbar ownership pipeline, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  BANK_COUNT   : 2;
  EFFECT_DELAY : 2;
  READ_LATENCY : 3;
  CHANGE_COUNT : 4*BANK_COUNT+1;
  ENTRY_COUNT  : 6;
  INPUT_COUNT  : 36;    -- ENTRY_COUNT ^ BANK_COUNT

type
  bank_t      : 0..BANK_COUNT-1;
  change_t    : 0..CHANGE_COUNT-1;
  entry_t     : 0..ENTRY_COUNT-1;
  input_t     : 0..INPUT_COUNT-1;
  countdown_t : 0..EFFECT_DELAY-1;
  depth_t     : 0..READ_LATENCY-1;
  age_t       : 0..READ_LATENCY;

  owner_t : enum { NONE, ALU, MAC, DMA };
  port_t  : enum { ALU_A, MAC_A, MAC_S, DMA_PORT };
  kind_t  : enum { NOP, CLAIM, RELEASE, TRANSFER };

  write_t : record
    kind  : kind_t;
    bank  : bank_t;
    named : owner_t;
    owner : owner_t;
  end;

  pending_t : record
    valid     : boolean;
    owner     : owner_t;
    countdown : countdown_t;
  end;

  flight_t : record
    valid : boolean;
    owner : owner_t;
  end;

  -- a read on its way back, age counted from the cycle the port presented it
  token_t : record
    valid : boolean;
    port  : port_t;
    index : depth_t;
    age   : age_t;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------
var
  -- ownership table
  table   : array [bank_t] of owner_t;
  pending : array [bank_t] of pending_t;

  -- read return path, SRAM output register and return register
  data_stage   : array [bank_t] of token_t;
  return_stage : array [bank_t] of token_t;

  -- scoreboard
  outstanding : array [port_t] of depth_t;

  -- reference owner from the two-cycle rule
  spec_owner  : array [bank_t] of owner_t;
  spec_flight : array [bank_t] of flight_t;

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

function owner_number(number : 0..3) : owner_t;
begin
  switch number
    case 0: return NONE;
    case 1: return ALU;
    case 2: return MAC;
  else
    return DMA;
  endswitch;
end;

-- Entry 0 is no request, 1 to 4 a request of that port, 5 a DMA write.
function entry_port(entry : entry_t) : port_t;
begin
  switch entry
    case 1: return ALU_A;
    case 2: return MAC_A;
    case 3: return MAC_S;
  else
    return DMA_PORT;
  endswitch;
end;

function entry_writes(entry : entry_t) : boolean;
begin
  return entry = 3 | entry = 5;
end;

function entry_of(input : input_t; bank : bank_t) : entry_t;
var
  rest : input_t;
begin
  rest := input;
  for b : bank_t do
    if b = bank then
      return rest % ENTRY_COUNT;
    endif;
    rest := rest / ENTRY_COUNT;
  endfor;
  return 0;
end;

-- Change 0 is no write. Change c names bank (c-1)/4 and a new owner, and
-- becomes the claim, release or transfer that the bank's entry calls for.
function write_for(change : change_t) : write_t;
var
  write : write_t;
begin
  undefine write;
  if change = 0 then
    write.kind := NOP;
    return write;
  endif;
  write.bank  := (change - 1) / 4;
  write.owner := owner_number((change - 1) % 4);
  write.named := table[write.bank];
  if write.named = NONE then
    write.kind := CLAIM;
    undefine write.named;
  elsif write.owner = NONE then
    write.kind := RELEASE;
  else
    write.kind := TRANSFER;
  endif;
  return write;
end;

function write_ok(write : write_t; owner : owner_t; in_flight : boolean) : boolean;
begin
  if in_flight then
    return false;
  endif;
  switch write.kind
    case CLAIM:
      return owner = NONE & write.owner != NONE;
    case RELEASE:
      return write.named = owner & write.named != NONE;
    case TRANSFER:
      return write.named = owner & write.named != NONE
           & write.owner != NONE & write.owner != write.named;
  else
    return false;
  endswitch;
end;

function new_owner(write : write_t) : owner_t;
begin
  if write.kind = RELEASE then
    return NONE;
  endif;
  return write.owner;
end;

-- The controller write is taken only when it passes, so a refused write and
-- no write are one transition.  The host write is checked after it.
function writes_pass(ctl_change : change_t; host_change : change_t) : boolean;
var
  ctl  : write_t;
  host : write_t;
begin
  ctl  := write_for(ctl_change);
  host := write_for(host_change);
  if ctl.kind != NOP then
    if !write_ok(ctl, table[ctl.bank], pending[ctl.bank].valid) then
      return false;
    endif;
  endif;
  if host.kind != NOP then
    if !write_ok(host, table[host.bank],
                 pending[host.bank].valid
                 | (ctl.kind != NOP & ctl.bank = host.bank)) then
      return false;
    endif;
  endif;
  return true;
end;

-- Only requests that pass the bank check are inputs, because a refused request
-- leaves the pipeline as it is.  One port enters at most one bank.
function requests_pass(input : input_t) : boolean;
var
  entry : entry_t;
  other : entry_t;
begin
  for b : bank_t do
    entry := entry_of(input, b);
    if entry != 0 then
      if port_owner(entry_port(entry)) != table[b] then
        return false;
      endif;
      for c : bank_t do
        other := entry_of(input, c);
        if c != b & other != 0 & entry_port(other) = entry_port(entry) then
          return false;
        endif;
      endfor;
    endif;
  endfor;
  return true;
end;

function idle_token() : token_t;
var
  result : token_t;
begin
  undefine result;
  result.valid := false;
  return result;
end;

function idle_flight() : flight_t;
var
  result : flight_t;
begin
  undefine result;
  result.valid := false;
  return result;
end;

function drains_other(bank : bank_t; owner : owner_t) : boolean;
begin
  return (data_stage[bank].valid & port_owner(data_stage[bank].port) != owner)
       | (return_stage[bank].valid
          & port_owner(return_stage[bank].port) != owner);
end;

function reads_in_flight(port : port_t) : 0..2*BANK_COUNT;
var
  count : 0..2*BANK_COUNT;
begin
  count := 0;
  for b : bank_t do
    if data_stage[b].valid & data_stage[b].port = port then
      count := count + 1;
    endif;
    if return_stage[b].valid & return_stage[b].port = port then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  for b : bank_t do
    table[b] := NONE;
    undefine pending[b];
    pending[b].valid := false;
    data_stage[b]    := idle_token();
    return_stage[b]  := idle_token();
    spec_owner[b]    := NONE;
    spec_flight[b]   := idle_flight();
  endfor;
  for p : port_t do
    outstanding[p] := 0;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- Clock
-- ----------------------------------------------------------------------------
-- The inputs of one cycle are the ruleset parameters: the controller write in
-- its memory stage, the host write, and the content of the port request
-- registers, that is the step entering each bank.
ruleset ctl_change : change_t; host_change : change_t; input : input_t do
rule "clock"
  writes_pass(ctl_change, host_change) & requests_pass(input)
==>
var
  entry         : entry_t;
  port          : port_t;
  destination   : port_t;
  token         : token_t;
  next_data     : array [bank_t] of token_t;
  next_return   : array [bank_t] of token_t;
  accepted      : array [bank_t] of flight_t;
  spec_accepted : array [bank_t] of flight_t;
  write         : write_t;
  bank          : bank_t;
  spec_ok       : boolean;
begin
  -- return routing
  for b : bank_t do
    if return_stage[b].valid then
      token       := return_stage[b];
      destination := token.port;
      assert token.age = READ_LATENCY "read returned off its latency";
      assert token.port = destination "read data routed to another port";
      assert outstanding[destination] > 0 "read data with no read outstanding";
      assert token.index = 0 "read data out of acceptance order";
      outstanding[destination] := outstanding[destination] - 1;
      for c : bank_t do
        if data_stage[c].valid & data_stage[c].port = destination then
          data_stage[c].index := data_stage[c].index - 1;
        endif;
      endfor;
    endif;
  endfor;

  -- SRAM output register to return register
  for b : bank_t do
    next_return[b] := idle_token();
    if data_stage[b].valid then
      next_return[b]     := data_stage[b];
      next_return[b].age := data_stage[b].age + 1;
    endif;
  endfor;

  -- bank check against the owner in effect, SRAM access
  for b : bank_t do
    next_data[b] := idle_token();
    entry        := entry_of(input, b);
    if entry != 0 then
      port := entry_port(entry);
      assert port_owner(port) = spec_owner[b] "access by a port not owning the bank";
      cover "new owner accepted while the old owner drains"
        drains_other(b, port_owner(port));
      cover "new owner writes while the old owner drains"
        entry_writes(entry) & drains_other(b, port_owner(port));
      if !entry_writes(entry) then
        next_data[b].valid := true;
        next_data[b].port  := port;
        next_data[b].index := outstanding[port];
        next_data[b].age   := READ_LATENCY - 1;
        outstanding[port]  := outstanding[port] + 1;
      endif;
    endif;
  endfor;

  -- ownership writes, controller first
  for b : bank_t do
    accepted[b]      := idle_flight();
    spec_accepted[b] := idle_flight();
  endfor;
  for master : 0..1 do
    if master = 0 then
      write := write_for(ctl_change);
    else
      write := write_for(host_change);
    endif;
    if write.kind != NOP then
      bank    := write.bank;
      spec_ok := write_ok(write, spec_owner[bank],
                          spec_flight[bank].valid | spec_accepted[bank].valid);
      assert spec_ok "ownership write accepted against the two-cycle rule";
      cover "controller and host changes accepted in one cycle"
        master = 1 & ctl_change != 0;
      accepted[bank].valid      := true;
      accepted[bank].owner      := new_owner(write);
      spec_accepted[bank].valid := true;
      spec_accepted[bank].owner := new_owner(write);
    endif;
  endfor;

  -- clock edge: table and pending-change register
  for b : bank_t do
    if pending[b].valid then
      pending[b].countdown := pending[b].countdown - 1;
    endif;
    if accepted[b].valid then
      pending[b].valid     := true;
      pending[b].owner     := accepted[b].owner;
      pending[b].countdown := EFFECT_DELAY - 1;
    endif;
    if pending[b].valid & pending[b].countdown = 0 then
      table[b] := pending[b].owner;
      undefine pending[b];
      pending[b].valid := false;
    endif;
  endfor;

  -- clock edge: reference owner
  for b : bank_t do
    if spec_flight[b].valid then
      spec_owner[b] := spec_flight[b].owner;
    endif;
    spec_flight[b] := spec_accepted[b];
  endfor;

  -- clock edge: read return path
  data_stage   := next_data;
  return_stage := next_return;
end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "one owner per bank, in effect two cycles after the write"
  forall b : bank_t do
    table[b] = spec_owner[b]
    & pending[b].valid = spec_flight[b].valid
    & (pending[b].valid -> pending[b].owner = spec_flight[b].owner)
  endforall;

invariant "every outstanding read is in the bank pipeline exactly once"
  forall p : port_t do outstanding[p] = reads_in_flight(p) endforall;

-- Nothing stalls, so progress is a bound: every read is at its port exactly
-- READ_LATENCY cycles after the port presented it (the age check above).
invariant "no read older than the bank latency"
  forall b : bank_t do
    (data_stage[b].valid -> data_stage[b].age = READ_LATENCY - 1)
    & (return_stage[b].valid -> return_stage[b].age = READ_LATENCY)
  endforall;
