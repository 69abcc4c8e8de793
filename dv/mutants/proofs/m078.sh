#!/usr/bin/env bash
# ============================================================================
# m078.sh  Prove the load path mutant M078 equivalent
# ============================================================================
set -euo pipefail

proof_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${proof_dir}/../../.." && pwd)"
tree="$(cd "${1:?usage: m078.sh MUTATED_TREE WORK_DIR}" && pwd)"
work="$(mkdir -p "${2:?usage: m078.sh MUTATED_TREE WORK_DIR}" && cd "$2" && pwd)"

command -v yosys > /dev/null || { echo "m078: yosys not found" >&2; exit 2; }

# ----------------------------------------------------------------------------
# Mutated copy and both wrappers under their own names
# ----------------------------------------------------------------------------
grep -q '^module mbp_vlsu$' "${tree}/rtl/vlsu/mbp_vlsu.sv" \
  || { echo "m078: module header of mbp_vlsu not found" >&2; exit 2; }
grep -q '^module m078_vlsu$' "${proof_dir}/m078_vlsu.sv" \
  || { echo "m078: module header of m078_vlsu not found" >&2; exit 2; }
sed 's/^module mbp_vlsu$/module mbp_vlsu_m078/' "${tree}/rtl/vlsu/mbp_vlsu.sv" > "${work}/mbp_vlsu_m078.sv"
sed 's/^module m078_vlsu$/module gold/' "${proof_dir}/m078_vlsu.sv" > "${work}/gold.sv"
sed 's/^module m078_vlsu$/module gate/' "${proof_dir}/m078_vlsu.sv" > "${work}/gate.sv"

# ----------------------------------------------------------------------------
# Equivalence of the two load paths
# ----------------------------------------------------------------------------
# The extra pass of the cross operand loop writes operand HALF, which does
# not exist, so it writes nothing. The MAC load paths of the default and the
# minimal build are compared with every register matched by name.
common="rtl/pkg/mbp_pkg.sv rtl/vseq/mbp_vseq_pkg.sv rtl/if/mbp_bank_if.sv rtl/if/mbp_code_if.sv"
files() { for file in ${common}; do printf '%s ' "$1/${file}"; done; }

cat > "${work}/m078.ys" << YOSYS
read_slang -DMBP_VLSU_UNDER_TEST=mbp_vlsu --top gold $(files "${root}") ${root}/rtl/vlsu/mbp_vlsu.sv ${work}/gold.sv
flatten
design -stash gold
read_slang -DMBP_VLSU_UNDER_TEST=mbp_vlsu_m078 --top gate $(files "${tree}") ${work}/mbp_vlsu_m078.sv ${work}/gate.sv
flatten
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
proc
opt_clean
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
YOSYS

yosys -q -l "${work}/m078.log" "${work}/m078.ys" > /dev/null 2>&1 \
  || { grep 'ERROR' "${work}/m078.log" | tail -n 1 >&2 || true; echo "m078: not proved (log ${work}/m078.log)" >&2; exit 1; }
echo "m078: equivalent"
