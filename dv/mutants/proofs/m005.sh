#!/usr/bin/env bash
# ============================================================================
# m005.sh  Prove mutant M005 equivalent to the trigger unit
# ============================================================================
set -euo pipefail

proof_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${proof_dir}/../../.." && pwd)"
work="$(mkdir -p "${1:-${root}/build/proofs/m005}" && cd "${1:-${root}/build/proofs/m005}" && pwd)"
row_id=M005

for tool in python3 yosys yosys-abc; do
  command -v "${tool}" > /dev/null || { echo "m005: ${tool} not found" >&2; exit 2; }
done

# ----------------------------------------------------------------------------
# Mutated copy, from the row of the mutant table
# ----------------------------------------------------------------------------
python3 - "${root}" "${work}" "${row_id}" << 'PYTHON'
import csv
import sys
from pathlib import Path

root, work, row_id = Path(sys.argv[1]), Path(sys.argv[2]), sys.argv[3]
with open(root / "dv/mutants/mutants.tsv", encoding="utf-8", newline="") as table:
    rows = [row for row in csv.DictReader(table, delimiter="\t", quoting=csv.QUOTE_NONE) if row["id"] == row_id]
if len(rows) != 1:
    sys.exit(f"m005: {row_id} is not in the mutant table once")
row = rows[0]
lines = (root / row["file"]).read_text(encoding="utf-8").split("\n")
matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
number = int(row["line"]) - 1
if not (0 <= number < len(lines) and lines[number].strip() == row["old"]):
    if len(matches) != 1:
        sys.exit(f"m005: line {row['line']} of {row['file']} no longer reads '{row['old']}'")
    number = matches[0]
indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
lines[number] = indent + row["new"]
text = "\n".join(lines)
if text.count("module mbp_evt_trig\n") != 1:
    sys.exit("m005: module header of mbp_evt_trig not found")
text = text.replace("module mbp_evt_trig\n", "module mbp_evt_trig_m005\n")
(work / "mbp_evt_trig_m005.sv").write_text(text, encoding="utf-8")
PYTHON

# ----------------------------------------------------------------------------
# Miter as an AIG
# ----------------------------------------------------------------------------
# Both copies start from one all-zero state. The miter holds them in hard
# reset for its first cycles, so only pend_entry_q keeps its start value, and
# that flop is read only after a fire has loaded it.
cat > "${work}/m005.ys" << YOSYS
read_slang --top m005_miter ${root}/rtl/pkg/mbp_pkg.sv ${root}/rtl/evt/mbp_evt_pkg.sv ${root}/rtl/evt/mbp_evt_trig.sv ${work}/mbp_evt_trig_m005.sv ${proof_dir}/m005_miter.sv
prep -top m005_miter
flatten
memory_map
opt -fast
async2sync
techmap
opt -fast
dffunmap
abc -g AND
setundef -undriven -anyseq
setundef -zero -init
opt_clean
write_aiger -zinit ${work}/m005.aig
YOSYS

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
# Register correspondence merges every flop of the two copies except the
# late counters. PDR then finds the invariant that closes the proof, that
# the counters agree while their start is pending. Plain k-induction cannot
# close it, because the counters may differ for ever in an unreachable state.
cd "${work}"
yosys -q -l yosys.log -s m005.ys > /dev/null 2>&1 || { echo "m005: FAIL, the miter did not build (log ${work}/yosys.log)"; exit 1; }
yosys-abc -c "read_aiger m005.aig; fold; strash; scorr; print_stats; pdr -T ${PROOF_TIME_LIMIT:-1200}" > abc.log 2>&1 || true
if grep -q '^Property proved' abc.log; then
  echo "m005: PASS, ${row_id} is equivalent to the design"
  exit 0
fi
tail -n 20 abc.log
echo "m005: FAIL, no proof of ${row_id} (log ${work}/abc.log)"
exit 1
