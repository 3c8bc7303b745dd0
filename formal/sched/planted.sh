#!/usr/bin/env bash
# Show that the scheduler part proofs fail with planted faults
set -u

cd "$(dirname "$0")/../.."

depth="${PLANTED_DEPTH:-10}"
base="build/formal/sched_planted"

# Each fault: proof, file, old text and new text, apart by #
faults=(
  "sched_priority#rtl/sched/mdn_sched_state.sv#assign burst_due = b_burst_i >= read_burst_i;#assign burst_due = b_burst_i > read_burst_i;"
  "sched_priority#rtl/sched/mdn_sched_state.sv#par_any && (!b_rd_ne_i || b_par_i.read_passed);#par_any;"
  "sched_dispatch#rtl/sched/mdn_sched_state.sv#if (b_i.drain || b_empty) begin#if (b_empty) begin"
  "sched_pool_erase#rtl/sched/mdn_sched_pools.sv#- PgCountW'(pg_free_q && pg_erase_span[pg_free_idx_q]);#- PgCountW'(pg_free_q && pg_parity_span[pg_free_idx_q]);"
)

missed=0
number=0
for fault in "${faults[@]}"; do
  IFS='#' read -r proof target old new <<< "$fault"
  number=$((number + 1))
  copy="$base/$number"

  # Run only the faults named by number, if any are named
  if [ "$#" -gt 0 ] && [[ " $* " != *" $number "* ]]; then
    continue
  fi

  # Copy the sources and apply the fault
  echo "planted: fault $number in $target for $proof"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl formal "$copy/"
  python3 - "$copy/$target" "$old" "$new" <<'PY'
import sys
path, old, new = sys.argv[1:4]
text = open(path).read()
if text.count(old) != 1:
    sys.exit(f"planted: {old!r} found {text.count(old)} times in {path}")
open(path, "w").write(text.replace(old, new))
PY
  if [ "$?" -ne 0 ]; then
    missed=1
    continue
  fi

  # Run the proof as a bounded check, which must end in a trace
  sed -e 's/^mode prove/mode bmc/' -e "s/^depth .*/depth $depth/" \
    "$copy/formal/sched/$proof.sby" > "$copy/formal/sched/${proof}_bmc.sby"
  start=$(date +%s)
  (cd "$copy" && sby -f -d work "formal/sched/${proof}_bmc.sby" > run.log 2>&1)
  seconds=$(( $(date +%s) - start ))
  status="$(head -n 1 "$copy/work/status" 2>/dev/null | cut -d ' ' -f 1)"
  echo "planted: fault $number ended as ${status:-NO STATUS} after $seconds s"
  grep -E 'failed assertion|Assert failed' "$copy/run.log" | head -n 2
  if [ "$status" != "FAIL" ]; then
    missed=1
  fi
done

if [ "$missed" -ne 0 ]; then
  echo "planted: not every fault was caught"
  exit 1
fi
echo "planted: every fault was caught"
