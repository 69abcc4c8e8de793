#!/usr/bin/env bash
# ============================================================================
# vseq_decode.sh  Prove a mutated sequencer decode equivalent
# ============================================================================
set -euo pipefail

proof_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${proof_dir}/../../.." && pwd)"
tree="$(cd "${1:?usage: vseq_decode.sh MUTATED_TREE WORK_DIR}" && pwd)"
work="$(mkdir -p "${2:?usage: vseq_decode.sh MUTATED_TREE WORK_DIR}" && cd "$2" && pwd)"

command -v yosys > /dev/null || { echo "vseq_decode: yosys not found" >&2; exit 2; }

# ----------------------------------------------------------------------------
# Mutated copy and both wrappers under their own names
# ----------------------------------------------------------------------------
grep -q '^module mbp_vseq_decode$' "${tree}/rtl/vseq/mbp_vseq_decode.sv" \
  || { echo "vseq_decode: module header of mbp_vseq_decode not found" >&2; exit 2; }
grep -q '^module vseq_decode_pair$' "${proof_dir}/mbp_vseq_decode_pair.sv" \
  || { echo "vseq_decode: module header of vseq_decode_pair not found" >&2; exit 2; }
sed 's/^module mbp_vseq_decode$/module mbp_vseq_decode_mutated/' "${tree}/rtl/vseq/mbp_vseq_decode.sv" \
  > "${work}/mbp_vseq_decode_mutated.sv"
sed 's/^module vseq_decode_pair$/module gold/' "${proof_dir}/mbp_vseq_decode_pair.sv" > "${work}/gold.sv"
sed 's/^module vseq_decode_pair$/module gate/' "${proof_dir}/mbp_vseq_decode_pair.sv" > "${work}/gate.sv"

# ----------------------------------------------------------------------------
# Equivalence of the two decodes
# ----------------------------------------------------------------------------
# Both clusters' decodes are combinational, so every output bit is compared
# over all inputs. M074 writes rate_min with its own value when the S rate
# equals the slowest rate found so far. M075 changes the branch for log_k = 1,
# which the MAC decode never gives, because every MAC stream rate is 1 or
# more and dump pacing is met at rate 1, and which the ALU decode never calls.
packages="rtl/pkg/mbp_pkg.sv rtl/vseq/mbp_vseq_pkg.sv"
files() { for file in ${packages}; do printf '%s ' "$1/${file}"; done; }

cat > "${work}/decode.ys" << YOSYS
read_slang -DMBP_VSEQ_DECODE_UNDER_TEST=mbp_vseq_decode --top gold $(files "${root}") ${root}/rtl/vseq/mbp_vseq_decode.sv ${work}/gold.sv
flatten
design -stash gold
read_slang -DMBP_VSEQ_DECODE_UNDER_TEST=mbp_vseq_decode_mutated --top gate $(files "${tree}") ${work}/mbp_vseq_decode_mutated.sv ${work}/gate.sv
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

yosys -q -l "${work}/decode.log" "${work}/decode.ys" > /dev/null 2>&1 \
  || { grep 'ERROR' "${work}/decode.log" | tail -n 1 >&2 || true; echo "vseq_decode: not proved (log ${work}/decode.log)" >&2; exit 1; }
echo "vseq_decode: equivalent"
