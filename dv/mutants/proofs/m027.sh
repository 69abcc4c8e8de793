#!/usr/bin/env bash
# ============================================================================
# m027.sh  Prove the MAC datapath mutant M027 equivalent
# ============================================================================
set -euo pipefail

proof_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${proof_dir}/../../.." && pwd)"
tree="$(cd "${1:?usage: m027.sh MUTATED_TREE WORK_DIR}" && pwd)"
work="$(mkdir -p "${2:?usage: m027.sh MUTATED_TREE WORK_DIR}" && cd "$2" && pwd)"

command -v yosys > /dev/null || { echo "m027: yosys not found" >&2; exit 2; }

# ----------------------------------------------------------------------------
# Mutated copy under its own name
# ----------------------------------------------------------------------------
grep -q '^module mbp_cmac$' "${tree}/rtl/cmac/mbp_cmac.sv" \
  || { echo "m027: module header of mbp_cmac not found" >&2; exit 2; }
sed 's/^module mbp_cmac$/module mbp_cmac_m027/' "${tree}/rtl/cmac/mbp_cmac.sv" > "${work}/mbp_cmac_m027.sv"

# ----------------------------------------------------------------------------
# Equivalence of the two datapaths
# ----------------------------------------------------------------------------
# The extra loop pass writes an index past the end of the reversal, which is
# no write at all. Both flattened datapaths keep the same registers, so each
# pair is matched by name and the logic between them is compared.
packages="${root}/rtl/pkg/mbp_pkg.sv ${root}/rtl/vseq/mbp_vseq_pkg.sv ${root}/rtl/cmac/mbp_cmac_pkg.sv"
parts=""
for part in lane demap search dump fifo twiddle twiddle_triple; do
  parts="${parts} ${root}/rtl/cmac/mbp_cmac_${part}.sv"
done
cat > "${work}/m027.ys" << YOSYS
read_slang --top mbp_cmac ${packages} ${root}/rtl/cmac/mbp_cmac.sv ${parts}
flatten
proc
memory
memory_map
opt_clean
rename mbp_cmac gold
design -stash gold
read_slang --top mbp_cmac_m027 ${packages} ${work}/mbp_cmac_m027.sv ${parts}
flatten
proc
memory
memory_map
opt_clean
rename mbp_cmac_m027 gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
YOSYS

yosys -q -l "${work}/m027.log" "${work}/m027.ys"
echo "m027: equivalent"
