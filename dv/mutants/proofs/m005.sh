#!/usr/bin/env bash
# ============================================================================
# m005.sh  Prove the trigger unit mutant M005 equivalent
# ============================================================================
set -euo pipefail

proof_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${proof_dir}/../../.." && pwd)"
tree="$(cd "${1:?usage: m005.sh MUTATED_TREE WORK_DIR}" && pwd)"
work="$(mkdir -p "${2:?usage: m005.sh MUTATED_TREE WORK_DIR}" && cd "$2" && pwd)"

for tool in yosys yosys-abc; do
  command -v "${tool}" > /dev/null || { echo "m005: ${tool} not found" >&2; exit 2; }
done

# ----------------------------------------------------------------------------
# Mutated copy under its own name
# ----------------------------------------------------------------------------
grep -q '^module mbp_evt_trig$' "${tree}/rtl/evt/mbp_evt_trig.sv" \
  || { echo "m005: module header of mbp_evt_trig not found" >&2; exit 2; }
sed 's/^module mbp_evt_trig$/module mbp_evt_trig_m005/' "${tree}/rtl/evt/mbp_evt_trig.sv" \
  > "${work}/mbp_evt_trig_m005.sv"

# ----------------------------------------------------------------------------
# Miter as an AIG
# ----------------------------------------------------------------------------
# Both copies start from one all-zero state. The miter holds them in hard
# reset for its first cycles, so only pend_entry_q keeps its start value, and
# that flop is read only after a fire has loaded it.
cat > "${work}/m005.ys" << YOSYS
read_slang --top m005_miter ${root}/rtl/pkg/mbp_pkg.sv ${root}/rtl/evt/mbp_evt_pkg.sv ${root}/rtl/evt/mbp_evt_trig.sv ${work}/mbp_evt_trig_m005.sv ${proof_dir}/m005_miter.sv
prep -top m005_miter
flatten
memory_map
opt -fast
async2sync
techmap
opt -fast
dffunmap
abc -g AND
setundef -undriven -anyseq
setundef -zero -init
opt_clean
write_aiger -zinit ${work}/m005.aig
YOSYS

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
# Register correspondence merges every flop of the two copies except the
# late counters. PDR then finds the invariant that closes the proof, that
# the counters agree while their start is pending. Plain k-induction cannot
# close it, because the counters may differ for ever in an unreachable state.
cd "${work}"
yosys -q -l yosys.log -s m005.ys > /dev/null 2>&1 || { echo "m005: FAIL, the miter did not build (log ${work}/yosys.log)"; exit 1; }
yosys-abc -c "read_aiger m005.aig; fold; strash; scorr; print_stats; pdr -T ${PROOF_TIME_LIMIT:-1200}" > abc.log 2>&1 || true
if grep -q '^Property proved' abc.log; then
  echo "m005: PASS, the mutated trigger unit is equivalent to the design"
  exit 0
fi
tail -n 20 abc.log
echo "m005: FAIL, no proof (log ${work}/abc.log)"
exit 1
