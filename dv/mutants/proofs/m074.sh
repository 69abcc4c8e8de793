#!/usr/bin/env bash
# ============================================================================
# m074.sh  Prove the sequencer decode mutant M074 equivalent
# ============================================================================
set -euo pipefail

proof_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${proof_dir}/../../.." && pwd)"
tree="$(cd "${1:?usage: m074.sh MUTATED_TREE WORK_DIR}" && pwd)"
work="$(mkdir -p "${2:?usage: m074.sh MUTATED_TREE WORK_DIR}" && cd "$2" && pwd)"

command -v yosys > /dev/null || { echo "m074: yosys not found" >&2; exit 2; }

# ----------------------------------------------------------------------------
# Mutated copy and both wrappers under their own names
# ----------------------------------------------------------------------------
grep -q '^module mbp_vseq_decode$' "${tree}/rtl/vseq/mbp_vseq_decode.sv" \
  || { echo "m074: module header of mbp_vseq_decode not found" >&2; exit 2; }
grep -q '^module m074_decode$' "${proof_dir}/m074_decode.sv" \
  || { echo "m074: module header of m074_decode not found" >&2; exit 2; }
sed 's/^module mbp_vseq_decode$/module mbp_vseq_decode_m074/' "${tree}/rtl/vseq/mbp_vseq_decode.sv" \
  > "${work}/mbp_vseq_decode_m074.sv"
sed 's/^module m074_decode$/module gold/' "${proof_dir}/m074_decode.sv" > "${work}/gold.sv"
sed 's/^module m074_decode$/module gate/' "${proof_dir}/m074_decode.sv" > "${work}/gate.sv"

# ----------------------------------------------------------------------------
# Equivalence of the two decodes
# ----------------------------------------------------------------------------
# When the S rate equals the slowest rate found so far, the mutant writes
# rate_min with its own value. Both clusters' decodes are combinational, so
# every output bit is compared over all inputs.
packages="rtl/pkg/mbp_pkg.sv rtl/vseq/mbp_vseq_pkg.sv"
files() { for file in ${packages}; do printf '%s ' "$1/${file}"; done; }

cat > "${work}/m074.ys" << YOSYS
read_slang -DMBP_VSEQ_DECODE_UNDER_TEST=mbp_vseq_decode --top gold $(files "${root}") ${root}/rtl/vseq/mbp_vseq_decode.sv ${work}/gold.sv
flatten
design -stash gold
read_slang -DMBP_VSEQ_DECODE_UNDER_TEST=mbp_vseq_decode_m074 --top gate $(files "${tree}") ${work}/mbp_vseq_decode_m074.sv ${work}/gate.sv
flatten
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
proc
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
YOSYS

yosys -q -l "${work}/m074.log" "${work}/m074.ys" > /dev/null 2>&1 \
  || { grep 'ERROR' "${work}/m074.log" | tail -n 1 >&2 || true; echo "m074: not proved (log ${work}/m074.log)" >&2; exit 1; }
echo "m074: equivalent"
