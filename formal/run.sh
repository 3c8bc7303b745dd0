#!/usr/bin/env bash
# Run the proofs and fail unless every one passes
set -u

cd "$(dirname "$0")/.."

# Name each proof by its folder and .sby file under formal/
if [ "$#" -eq 0 ]; then
  set -- meta/meta alloc/alloc_issue gc/gc_erase mapc/map_race mapc/mapc mapc/replay mapc/replay_cover \
    sched/sched_issue
fi

# Stop a proof that runs past its limit, which counts as a failure
limit="${FORMAL_TIMEOUT:-900}"

# Note the processor time that the finished proofs have used so far, and read it in seconds.
# The builtin must run in this shell, because in a subshell it would count nothing.
note_cpu() {
  times > build/formal/times.txt
}

read_cpu() {
  tail -n 1 build/formal/times.txt | awk '{
    total = 0
    for (field = 1; field <= 2; field++) {
      split($field, part, "m")
      total += part[1] * 60 + substr(part[2], 1, length(part[2]) - 1)
    }
    printf "%.0f", total
  }'
}

mkdir -p build/formal
failed=0
for proof in "$@"; do
  name="$(basename "$proof")"
  file="formal/$proof.sby"
  work="build/formal/$name"
  if [ ! -f "$file" ]; then
    echo "$name: $file is missing"
    failed=1
    continue
  fi

  # Run one proof, keeping its log beside its work folder
  echo "$name: running $file"
  start=$(date +%s)
  note_cpu
  cpu_start=$(read_cpu)
  timeout "$limit" sby -f -d "$work" "$file" > "build/formal/$name.log" 2>&1
  code=$?
  if [ "$code" -eq 124 ]; then
    echo "$name: stopped after $limit s"
  fi
  seconds=$(( $(date +%s) - start ))
  note_cpu
  cpu=$(( $(read_cpu) - cpu_start ))
  status="$(head -n 1 "$work/status" 2>/dev/null | cut -d ' ' -f 1)"
  if [ "$code" -ne 0 ] || [ "$status" != "PASS" ]; then
    echo "$name: ${status:-NO STATUS} after $seconds s (sby exit $code), see build/formal/$name.log"
    grep -E 'Assert failed|summary:' "build/formal/$name.log" | tail -n 5
    failed=1
  else
    echo "$name: PASS in $seconds s ($cpu s of processor time)"
  fi
done

if [ "$failed" -ne 0 ]; then
  echo "formal: not every proof passed"
  exit 1
fi
note_cpu
echo "formal: every proof passed, $(read_cpu) s of processor time in all"
