#!/usr/bin/env bash
# Run the proofs and fail unless every one passes
set -u

cd "$(dirname "$0")/.."

# Name each proof by its folder and .sby file under formal/
if [ "$#" -eq 0 ]; then
  set -- meta/meta alloc/alloc_issue gc/gc_erase mapc/map_race mapc/mapc mapc/replay mapc/replay_cover \
    sched/sched_issue sched/sched_issue_ext sched/sched_dispatch sched/sched_priority \
    sched/sched_pool_prog sched/sched_pool_erase sched/sched_pool_addr parity/parity_desc
fi

# Stop a proof that runs past its limit, which counts as a failure
limit="${FORMAL_TIMEOUT:-900}"

# Keep the processor time (user plus system) of every child reaped so far, in seconds, in
# the named variable. times runs in this shell, because a subshell has its own children.
processor_file="$(mktemp)"
trap 'rm -f "$processor_file"' EXIT
children_seconds() {
  times > "$processor_file"
  printf -v "$1" '%s' "$(awk 'NR == 2 {
    total = 0
    for (field = 1; field <= 2; field++) {
      split($field, part, "m")
      sub("s", "", part[2])
      total += part[1] * 60 + part[2]
    }
    printf "%.1f", total
  }' "$processor_file")"
}

mkdir -p build/formal
failed=0
count=$#
done_count=0
children_seconds first_processor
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
  done_count=$((done_count + 1))
  echo "[$done_count/$count] $name: running $file"
  start=$(date +%s)
  children_seconds processor_before
  timeout "$limit" sby -f -d "$work" "$file" > "build/formal/$name.log" 2>&1
  code=$?
  if [ "$code" -eq 124 ]; then
    echo "$name: stopped after $limit s"
  fi
  seconds=$(( $(date +%s) - start ))
  children_seconds processor_after
  processor=$(awk -v now="$processor_after" -v before="$processor_before" \
    'BEGIN { printf "%.1f", now - before }')
  status="$(head -n 1 "$work/status" 2>/dev/null | cut -d ' ' -f 1)"
  if [ "$code" -ne 0 ] || [ "$status" != "PASS" ]; then
    echo "$name: ${status:-NO STATUS} after $seconds s, $processor s processor (sby exit $code)," \
      "see build/formal/$name.log"
    grep -E 'Assert failed|summary:' "build/formal/$name.log" | tail -n 5
    failed=1
  else
    echo "$name: PASS in $seconds s, $processor s processor"
  fi
done

# Report the processor time of every proof together
children_seconds last_processor
awk -v now="$last_processor" -v before="$first_processor" -v count="$count" \
  'BEGIN { printf "formal: processor time %.1f min in %d proofs\n", (now - before) / 60, count }'

if [ "$failed" -ne 0 ]; then
  echo "formal: not every proof passed"
  exit 1
fi
echo "formal: every proof passed"
