#!/usr/bin/env bash
# ============================================================================
# vlsu_s_idle.sh  Prove a mutated S port field invisible to the crossbar
# ============================================================================
# Usage: vlsu_s_idle.sh FIELD MUTATED_TREE WORK_DIR, where FIELD is the
# mutated register (ps.open or ps.bank). The crossbar samples the S port's
# open and bank only with req, so the wrapper compares them under req and
# every other output always.
set -euo pipefail

field=${1:?field}
tree=$(cd "${2:?mutated tree}" && pwd)
work=${3:?work folder}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$work"
work=$(cd "$work" && pwd)

common="rtl/pkg/mbp_pkg.sv rtl/vseq/mbp_vseq_pkg.sv rtl/if/mbp_bank_if.sv rtl/if/mbp_code_if.sv"
wrapper=dv/mutants/proofs/mbp_vlsu_s_idle.sv

# Mutated unit under its own name
sed 's/^module mbp_vlsu\b/module mbp_vlsu_mutant/' "$tree/rtl/vlsu/mbp_vlsu.sv" > "$work/mbp_vlsu_mutant.sv"
sed 's/^module mbp_vlsu_s_idle/module gold/' "$root/$wrapper" > "$work/gold.sv"
sed 's/^module mbp_vlsu_s_idle/module gate/' "$root/$wrapper" > "$work/gate.sv"
echo "$field" > "$work/blacklist.txt"

files() { for f in $common; do printf '%s ' "$1/$f"; done; }

cat > "$work/proof.ys" <<SCRIPT
read_slang -DMBP_VLSU_UNDER_TEST=mbp_vlsu $(files "$root") $root/rtl/vlsu/mbp_vlsu.sv $work/gold.sv --top gold
read_slang -DMBP_VLSU_UNDER_TEST=mbp_vlsu_mutant $(files "$tree") $work/mbp_vlsu_mutant.sv $work/gate.sv --top gate
proc; opt_clean
async2sync
design -save both

# Base case from reset
miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter
hierarchy -top miter
sat -verify -prove-asserts -set-init-zero -set-at 1 in_rst_ni 0 -seq 6 miter

# Induction with every register but the mutated one matched by name
design -load both
equiv_make -blacklist $work/blacklist.txt gold gate equiv
hierarchy -top equiv
equiv_simple -seq 3
equiv_induct -seq 3
equiv_status -assert
SCRIPT

cd "$work"
yosys -q -l proof.log proof.ys
