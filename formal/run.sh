#!/usr/bin/env bash
# Run the proofs and fail unless every one passes
set -u

cd "$(dirname "$0")/.."

# Name each proof by its folder and .sby file under formal/
if [ "$#" -eq 0 ]; then
  set -- meta/meta alloc/alloc_issue gc/gc_erase mapc/map_race mapc/mapc sched/sched_issue
fi

# Stop a proof that runs past its limit, which counts as a failure
limit="${FORMAL_TIMEOUT:-900}"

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
  timeout "$limit" sby -f -d "$work" "$file" > "build/formal/$name.log" 2>&1
  code=$?
  if [ "$code" -eq 124 ]; then
    echo "$name: stopped after $limit s"
  fi
  seconds=$(( $(date +%s) - start ))
  status="$(head -n 1 "$work/status" 2>/dev/null | cut -d ' ' -f 1)"
  if [ "$code" -ne 0 ] || [ "$status" != "PASS" ]; then
    echo "$name: ${status:-NO STATUS} after $seconds s (sby exit $code), see build/formal/$name.log"
    grep -E 'Assert failed|summary:' "build/formal/$name.log" | tail -n 5
    failed=1
  else
    echo "$name: PASS in $seconds s"
  fi
done

if [ "$failed" -ne 0 ]; then
  echo "formal: not every proof passed"
  exit 1
fi
echo "formal: every proof passed"
