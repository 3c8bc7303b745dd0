#!/usr/bin/env bash
# Show that the valid-count proof fails with a planted fault in the change buffer
set -u

cd "$(dirname "$0")/../.."

copy="build/formal/meta_planted"
depth="${PLANTED_DEPTH:-20}"
target="rtl/meta/mdn_meta_vc_buf.sv"
old="delta_q[entry] + DeltaW'(1);"
new="delta_q[entry] + DeltaW'(2);"

# Copy the sources and combine an increment as two
echo "planted: copying the sources to $copy"
rm -rf "$copy"
mkdir -p "$copy"
cp -r rtl formal "$copy/"
sed -i "s/delta_q\[entry\] + DeltaW'(1);/$new/" "$copy/$target"
if ! grep -qF "$new" "$copy/$target" || grep -qF "$old" "$copy/$target"; then
  echo "planted: the fault did not apply to $target"
  exit 1
fi
echo "planted: $target now adds 2 to a combined increment"

# Write a bounded run beside the proof
sed -e 's/^mode prove/mode bmc/' -e "s/^depth .*/depth $depth/" \
  "$copy/formal/meta/meta.sby" > "$copy/formal/meta/meta_bmc.sby"

caught=1
for run in meta meta_bmc; do
  echo "planted: running $run"
  start=$(date +%s)
  (cd "$copy" && sby -f -d "work_$run" "formal/meta/$run.sby" > "$run.log" 2>&1)
  seconds=$(( $(date +%s) - start ))
  status="$(head -n 1 "$copy/work_$run/status" 2>/dev/null | cut -d ' ' -f 1)"
  echo "planted: $run ended as ${status:-NO STATUS} after $seconds s"
  grep -E 'failed assertion|Assert failed|Temporal induction failed' "$copy/$run.log" | head -n 3
  # The proof must fail, and the bounded run must end in a trace
  case "$run:$status" in
    meta:FAIL | meta:UNKNOWN | meta_bmc:FAIL) ;;
    *) caught=0 ;;
  esac
done

if [ "$caught" -ne 1 ]; then
  echo "planted: the fault was not caught"
  exit 1
fi
echo "planted: the fault was caught"
