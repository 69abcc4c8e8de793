// ============================================================================
// mbp_own_if.sv  Bank ownership in effect, from the crossbar
// ============================================================================

// owner is the table in effect this cycle. pending marks a bank with an
// accepted change that takes effect in the next cycle, and pending_owner is
// the owner that this change installs.
interface mbp_own_if;
  import mbp_pkg::*;

  owner_e [ NUM_BANKS-1:0] owner;
  logic   [ NUM_BANKS-1:0] pending;
  owner_e                  pending_owner;
  logic   [NUM_OWNERS-1:0] refused;

  modport xbar(output owner, output pending, output pending_owner, output refused);

  modport user(input owner, input pending, input pending_owner, input refused);
endinterface
