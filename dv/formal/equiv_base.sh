#!/usr/bin/env bash
# ============================================================================
# equiv_base.sh  ALU cluster against a release, sequential equivalence
# ============================================================================
set -u -o pipefail

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
formal_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
repo_root="$(cd "${formal_dir}/../.." && pwd)"
base_rev="${1:-}"
build_dir="${2:-${repo_root}/build/equiv}"
new_side="${3:-}"
yosys="${YOSYS:-yosys}"
abc="${ABC:-yosys-abc}"
time_limit="${EQUIV_TIME_LIMIT:-1800}"
top="mbp_alu_equiv_top"
wrapper="${formal_dir}/${top}.sv"

if [ -z "${base_rev}" ]; then
  echo "usage: equiv_base.sh BASE [BUILD_DIR] [REVISION or FOLDER]" >&2
  exit 2
fi

# ABC hangs on a long TMPDIR
export TMPDIR=/tmp

# ----------------------------------------------------------------------------
# Tools and sources
# ----------------------------------------------------------------------------
for tool in "${yosys}" "${abc}" git tar timeout stdbuf; do
  if ! command -v "${tool}" > /dev/null 2>&1; then
    echo "FAIL: ${tool} not found" >&2
    exit 2
  fi
done

rm -rf "${build_dir}" && mkdir -p "${build_dir}" || exit 2

# Each side is a tree holding rtl/ and dv/macro/. The new side is the work
# tree, a revision, or a folder such as a copy with a planted fault.
extract() {
  local rev="$1" dest="$2"
  mkdir -p "${dest}" &&
    git -C "${repo_root}" archive "${rev}" rtl dv/macro | tar -x -C "${dest}"
}

if ! extract "${base_rev}" "${build_dir}/base"; then
  echo "FAIL: cannot extract ${base_rev}" >&2
  exit 2
fi
new_root="${repo_root}"
new_label="the work tree"
if [ -d "${new_side}" ]; then
  new_root="$(cd "${new_side}" && pwd)"
  new_label="${new_root}"
  echo "${new_label}" > "${build_dir}/new.rev"
elif [ -n "${new_side}" ]; then
  new_root="${build_dir}/new"
  if ! extract "${new_side}" "${new_root}"; then
    echo "FAIL: cannot extract ${new_side}" >&2
    exit 2
  fi
  new_label="${new_side}"
  git -C "${repo_root}" rev-parse "${new_side}" > "${build_dir}/new.rev"
else
  { git -C "${repo_root}" rev-parse HEAD
    git -C "${repo_root}" status --porcelain -- rtl; } > "${build_dir}/new.rev"
fi
git -C "${repo_root}" rev-parse "${base_rev}" > "${build_dir}/base.rev"

# ----------------------------------------------------------------------------
# Netlists
# ----------------------------------------------------------------------------
# Every register starts at zero in both copies and the wrapper resets the
# first cycle. Undefined bits, such as a select past the end of a vector,
# become zero before and after optimization.
netlist() {
  local side="$1" root="$2"
  local script="${build_dir}/${side}.ys"
  local macros
  macros=$(cd "${root}" && ls dv/macro/*.sv | tr '\n' ' ')
  cat > "${script}" << EOF
read_slang --threads 1 -f rtl/mbp.f ${macros} ${wrapper} --top ${top}
hierarchy -check -top ${top}
proc
flatten
setundef -zero
opt_clean
memory -nomap
memory_map
setundef -zero -init
opt -fast
techmap
opt -fast
dffunmap
setundef -zero
aigmap
opt_clean
stat
write_aiger -zinit -symbols -map ${build_dir}/${side}.map ${build_dir}/${side}.aig
EOF
  if ! (cd "${root}" && timeout "${time_limit}" "${yosys}" -q -l "${build_dir}/${side}.log" \
          -s "${script}" > /dev/null 2>&1); then
    echo "FAIL: netlist of ${side} not written, see ${build_dir}/${side}.log"
    return 1
  fi

  # An undriven bit other than an input port, or a register left without a
  # start value, would become a free input of one copy
  if grep 'Treating undriven bit' "${build_dir}/${side}.log" \
       | grep -v -E "${top}\.\\\\[a-z_]+_i( |\$|\.)" | grep -q .; then
    echo "FAIL: ${side} has undriven nets, see ${build_dir}/${side}.log"
    return 1
  fi
  if grep -a -q -E '^i[0-9]+ init:' "${build_dir}/${side}.aig"; then
    echo "FAIL: ${side} has registers without a start value"
    return 1
  fi
}

netlist base "${build_dir}/base" || exit 1
netlist new "${new_root}" || exit 1

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
# Inputs and outputs pair up by name. Retiming is off, because the register
# correspondence alone closes the proof.
start=$(date +%s)
timeout "${time_limit}" stdbuf -oL "${abc}" -c "dsec -v -r -m ${build_dir}/base.aig ${build_dir}/new.aig" \
  > "${build_dir}/dsec.log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))

if [ "${status}" -eq 124 ]; then
  echo "FAIL: undecided, no answer within ${time_limit} s"
  exit 1
elif [ "${status}" -eq 0 ] && grep -q '^Networks are equivalent' "${build_dir}/dsec.log"; then
  echo "PASS: ALU cluster of ${base_rev} and ${new_label} equivalent from reset (${seconds} s)"
  exit 0
elif grep -q 'NOT EQUIVALENT' "${build_dir}/dsec.log"; then
  echo "FAIL: ALU cluster differs from ${base_rev}, see ${build_dir}/dsec.log"
  grep -m 2 -i -E 'NOT EQUIVALENT|output|frame' "${build_dir}/dsec.log"
  exit 1
else
  echo "FAIL: undecided, see ${build_dir}/dsec.log"
  exit 1
fi
