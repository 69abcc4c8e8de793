#!/usr/bin/env bash
# ============================================================================
# m043.sh  Prove the load path mutant M043 equivalent
# ============================================================================
# Usage: m043.sh MUTATED_TREE WORK_DIR. The extra pass of the radix-4 loop
# only writes lane LANES and subblock SUBBLOCKS of the MAC operand map, and
# neither exists. The load paths of both clusters, the MAC one with the
# radix-4 map of the default build, are compared with every register
# matched by name.
set -euo pipefail

tree=$(cd "${1:?usage: m043.sh MUTATED_TREE WORK_DIR}" && pwd)
work=${2:?usage: m043.sh MUTATED_TREE WORK_DIR}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$work"
work=$(cd "$work" && pwd)

command -v yosys >/dev/null || { echo "m043: yosys not found" >&2; exit 2; }

common="rtl/pkg/mbp_pkg.sv rtl/vseq/mbp_vseq_pkg.sv rtl/if/mbp_bank_if.sv rtl/if/mbp_code_if.sv"
wrapper=dv/mutants/proofs/mbp_vlsu_pair.sv

# Mutated unit under its own name
grep -q '^module mbp_vlsu$' "$tree/rtl/vlsu/mbp_vlsu.sv" || { echo "m043: module header of mbp_vlsu not found" >&2; exit 2; }
sed 's/^module mbp_vlsu$/module mbp_vlsu_mutant/' "$tree/rtl/vlsu/mbp_vlsu.sv" > "$work/mbp_vlsu_mutant.sv"
sed 's/^module mbp_vlsu_pair$/module gold/' "$root/$wrapper" > "$work/gold.sv"
sed 's/^module mbp_vlsu_pair$/module gate/' "$root/$wrapper" > "$work/gate.sv"

files() { for f in $common; do printf '%s ' "$1/$f"; done; }

cat > "$work/m043.ys" <<SCRIPT
read_slang -DMBP_VLSU_UNDER_TEST=mbp_vlsu $(files "$root") $root/rtl/vlsu/mbp_vlsu.sv $work/gold.sv --top gold
flatten
design -stash gold
read_slang -DMBP_VLSU_UNDER_TEST=mbp_vlsu_mutant $(files "$tree") $work/mbp_vlsu_mutant.sv $work/gate.sv --top gate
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
SCRIPT

cd "$work"
yosys -q -l m043.log m043.ys
echo "m043: equivalent"
