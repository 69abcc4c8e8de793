#!/usr/bin/env bash
# ============================================================================
# m025.sh  Prove the MAC lane mutant M025 equivalent
# ============================================================================
set -euo pipefail

proof_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${proof_dir}/../../.." && pwd)"
tree="$(cd "${1:?usage: m025.sh MUTATED_TREE WORK_DIR}" && pwd)"
work="$(mkdir -p "${2:?usage: m025.sh MUTATED_TREE WORK_DIR}" && cd "$2" && pwd)"

command -v yosys > /dev/null || { echo "m025: yosys not found" >&2; exit 2; }

# ----------------------------------------------------------------------------
# Mutated copy under its own name
# ----------------------------------------------------------------------------
grep -q '^module mbp_cmac_lane$' "${tree}/rtl/cmac/mbp_cmac_lane.sv" \
  || { echo "m025: module header of mbp_cmac_lane not found" >&2; exit 2; }
sed 's/^module mbp_cmac_lane$/module mbp_cmac_lane_m025/' "${tree}/rtl/cmac/mbp_cmac_lane.sv" \
  > "${work}/mbp_cmac_lane_m025.sv"

# ----------------------------------------------------------------------------
# Equivalence of the two lanes
# ----------------------------------------------------------------------------
# Both lanes have the same registers, so every register pair is matched by
# name and only the rounding logic between them is compared. An unproven
# pair fails the assertion.
packages="${root}/rtl/pkg/mbp_pkg.sv ${root}/rtl/vseq/mbp_vseq_pkg.sv ${root}/rtl/cmac/mbp_cmac_pkg.sv"
cat > "${work}/m025.ys" << YOSYS
read_slang --top mbp_cmac_lane ${packages} ${root}/rtl/cmac/mbp_cmac_lane.sv
design -stash gold
read_slang --top mbp_cmac_lane_m025 ${packages} ${work}/mbp_cmac_lane_m025.sv
design -stash gate
design -copy-from gold -as gold mbp_cmac_lane
design -copy-from gate -as gate mbp_cmac_lane_m025
proc
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
YOSYS

yosys -q -l "${work}/m025.log" "${work}/m025.ys"
echo "m025: equivalent"
