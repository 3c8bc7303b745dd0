#!/usr/bin/env bash
# Prove a mutant of the table equivalent to the design with eqy or SymbiYosys
#
# Usage: dv/mutants/equiv/run.sh ID [BUILD_DIR]
# EQY_JOBS sets how many solvers eqy runs at once (2 unless set).
# The run folder holds gold/rtl (the design) and gate/rtl (the design with the
# row's one-line change). eqy runs there on dv/mutants/equiv/ID.eqy, or
# SymbiYosys on the miter of dv/mutants/equiv/ID.sby. Only an eqy run that
# reports PASS for every partition, or a SymbiYosys run that reports PASS, passes.
set -euo pipefail

id=${1:?mutant id}
build=${2:-build/equiv}
root=$(cd "$(dirname "$0")/../../.." && pwd)
config="$root/dv/mutants/equiv/$id.eqy"
run="$build/m$id"

if [ ! -f "$config" ]; then
  config="$root/dv/mutants/equiv/$id.sby"
fi
test -f "$config" || { echo "no eqy or sby config for mutant $id"; exit 1; }

# Build the gold and gate copies of the RTL
echo "mutant $id: preparing $run"
rm -rf "$run"
mkdir -p "$run/gold" "$run/gate"
cp -r "$root/rtl" "$run/gold/rtl"
cp -r "$root/rtl" "$run/gate/rtl"

# Apply the row's change to the gate copy
python3 - "$root/dv/mutants/table.tsv" "$id" "$run/gate" <<'PY'
import csv, sys
from pathlib import Path
table, wanted, gate = sys.argv[1], sys.argv[2], Path(sys.argv[3])
lines = [line for line in Path(table).read_text().splitlines() if not line.startswith("#")]
rows = [row for row in csv.DictReader(lines, delimiter="\t") if row["id"] == wanted]
if len(rows) != 1:
    sys.exit(f"mutant {wanted} is not in the table")
row = rows[0]
target = gate / row["file"]
text = target.read_text().splitlines(keepends=True)
number = int(row["line"])
if number > len(text) or text[number - 1].strip() != row["old"]:
    # Follow a line that edits above it have moved, if it is still there exactly once
    matches = [index + 1 for index, line in enumerate(text) if line.strip() == row["old"]]
    if len(matches) != 1:
        sys.exit(f"line {number} of {row['file']} no longer matches the table")
    number = matches[0]
indent = text[number - 1][:len(text[number - 1]) - len(text[number - 1].lstrip())]
text[number - 1] = indent + row["new"] + "\n"
target.write_text("".join(text))
print(f"mutant {wanted}: {row['file']}:{number} changed in the gate copy")
PY

# Run the proof and read its verdict
status=0
if [ "${config##*.}" = "sby" ]; then
  cp "$config" "$run/$id.sby"
  echo "mutant $id: running SymbiYosys"
  (cd "$run" && sby -f "$id.sby" > sby.log 2>&1) || status=$?
  tail -n 5 "$run/sby.log"
  if [ "$status" -ne 0 ] || [ ! -f "$run/$id/PASS" ]; then
    echo "mutant $id: equivalence NOT proved (sby exit $status)"
    exit 1
  fi
else
  cp "$config" "$run/$id.eqy"
  echo "mutant $id: running eqy"
  (cd "$run" && eqy -f -j "${EQY_JOBS:-2}" "$id.eqy" > eqy.log 2>&1) || status=$?
  tail -n 20 "$run/eqy.log"
  if [ "$status" -ne 0 ] || [ ! -f "$run/$id/PASS" ]; then
    echo "mutant $id: equivalence NOT proved (eqy exit $status)"
    exit 1
  fi
fi
echo "mutant $id: equivalence proved"
