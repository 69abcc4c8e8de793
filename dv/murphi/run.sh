#!/usr/bin/env bash
# ============================================================================
# run.sh  Build and run the bank ownership models
# ============================================================================
set -u

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
model_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
repo_root="$(cd "${model_dir}/../.." && pwd)"
build_dir="${1:-${repo_root}/build/murphi}"
rumur="${RUMUR:-rumur}"
cc="${CC:-cc}"
threads="${MODEL_THREADS:-2}"
time_limit="${MODEL_TIME_LIMIT:-300}"
models="mbp_own_msg mbp_own_pipe"

# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------
for tool in "${rumur}" "${cc}" timeout; do
  if ! command -v "${tool}" > /dev/null 2>&1; then
    echo "FAIL: ${tool} not found" >&2
    exit 2
  fi
done
mkdir -p "${build_dir}" || exit 2

# ----------------------------------------------------------------------------
# Models
# ----------------------------------------------------------------------------
failed=0
for model in ${models}; do
  source_file="${model_dir}/${model}.m"
  log="${build_dir}/${model}.log"

  if ! "${rumur}" --threads "${threads}" --deadlock-detection stuttering \
       --output "${build_dir}/${model}.c" "${source_file}" \
       > "${build_dir}/${model}.gen.log" 2>&1; then
    echo "FAIL: ${model} does not generate, see ${build_dir}/${model}.gen.log"
    failed=1
    continue
  fi

  if ! "${cc}" -O2 -mcx16 -o "${build_dir}/${model}" "${build_dir}/${model}.c" \
       -lpthread > "${build_dir}/${model}.cc.log" 2>&1; then
    echo "FAIL: ${model} does not compile, see ${build_dir}/${model}.cc.log"
    failed=1
    continue
  fi

  start=$(date +%s)
  timeout "${time_limit}" "${build_dir}/${model}" > "${log}" 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))

  # The verifier exits non-zero on an error, a deadlock, a missed cover point
  # or a liveness property it could not prove.
  explored=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "${log}" | tail -n 1 \
             | sed -E 's/^[[:space:]]*//; s/ in [0-9]+s\.$//')
  if [ "${status}" -eq 124 ]; then
    echo "FAIL: ${model} ran past ${time_limit} s"
    failed=1
  elif [ "${status}" -ne 0 ] || ! grep -q 'No error found' "${log}"; then
    echo "FAIL: ${model} (${explored:-no summary}, ${seconds} s), see ${log}"
    grep -m 1 -E 'failed|violated|deadlock|not hit' "${log}"
    failed=1
  else
    echo "PASS: ${model} (${explored}, ${seconds} s wall)"
  fi
done

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
if [ "${failed}" -ne 0 ]; then
  echo "model: FAIL"
  exit 1
fi
echo "model: PASS"
