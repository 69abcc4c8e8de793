#!/usr/bin/env bash
# ============================================================================
# m071.sh  Prove the demapper mutant M071 equivalent
# ============================================================================
set -euo pipefail

proof_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${proof_dir}/../../.." && pwd)"
tree="$(cd "${1:?usage: m071.sh MUTATED_TREE WORK_DIR}" && pwd)"
work="$(mkdir -p "${2:?usage: m071.sh MUTATED_TREE WORK_DIR}" && cd "$2" && pwd)"

command -v yosys > /dev/null || { echo "m071: yosys not found" >&2; exit 2; }

# ----------------------------------------------------------------------------
# Mutated copy under its own name
# ----------------------------------------------------------------------------
grep -q '^module mbp_cmac_demap$' "${tree}/rtl/cmac/mbp_cmac_demap.sv" \
  || { echo "m071: module header of mbp_cmac_demap not found" >&2; exit 2; }
sed 's/^module mbp_cmac_demap$/module mbp_cmac_demap_m071/' "${tree}/rtl/cmac/mbp_cmac_demap.sv" \
  > "${work}/mbp_cmac_demap_m071.sv"

# ----------------------------------------------------------------------------
# Equivalence of the two demappers
# ----------------------------------------------------------------------------
# The extra pass of the scaling loop writes lane MAC_LANES, which does not
# exist, so it writes nothing. Both copies keep the same registers, so each
# pair is matched by name and the logic between them is compared.
packages="rtl/pkg/mbp_pkg.sv rtl/vseq/mbp_vseq_pkg.sv rtl/cmac/mbp_cmac_pkg.sv"
files() { for file in ${packages}; do printf '%s ' "$1/${file}"; done; }

cat > "${work}/m071.ys" << YOSYS
read_slang --top mbp_cmac_demap $(files "${root}") ${root}/rtl/cmac/mbp_cmac_demap.sv
rename mbp_cmac_demap gold
design -stash gold
read_slang --top mbp_cmac_demap_m071 $(files "${tree}") ${work}/mbp_cmac_demap_m071.sv
rename mbp_cmac_demap_m071 gate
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

yosys -q -l "${work}/m071.log" "${work}/m071.ys" > /dev/null 2>&1 \
  || { grep 'ERROR' "${work}/m071.log" | tail -n 1 >&2 || true; echo "m071: not proved (log ${work}/m071.log)" >&2; exit 1; }
echo "m071: equivalent"
