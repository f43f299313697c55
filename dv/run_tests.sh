#!/usr/bin/env bash
# usage: run_tests.sh SIMULATOR TEST_LIST KNOWN_FAILING LOG_DIR [PLUSARG...]
# each extra plusarg is passed to every run, with %r replaced by the run's name.seed; the runs that
# pass are listed in LOG_DIR/passed.txt. RUN_JOBS runs that many at once (default 1).
set -uo pipefail
sim="$1"
list="$2"
known="$3"
logs="$4"
shift 4
jobs_max="${RUN_JOBS:-1}"
mkdir -p "$logs"
rm -f "$logs"/*.result

run_one() {
  local name="$1" seed="$2" cycles="$3" run="$1.$2"
  local log="$logs/$run.log" extra=() arg start status elapsed result
  for arg in "${@:4}"; do extra+=("${arg//%r/$run}"); done
  mkdir -p "$logs/$run"
  start=$(date +%s)
  "$sim" +test="$name" +seed="$seed" +cap_dump="$logs/$run" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    ${cycles:++cycles=$cycles} "${extra[@]}" > "$log" 2>&1 < /dev/null
  status=$?
  elapsed=$(( $(date +%s) - start ))
  if [ "$status" -eq 0 ] && grep -q "^PASS" "$log"; then result=pass; else result=FAIL; fi
  echo "$result" > "$logs/$run.result"
  if [ -n "${listed[$name]:-}" ]; then
    [ "$result" = pass ] && result="pass (listed as known failing)" || result="known failure"
  fi
  printf '%-28s seed %-4s %4ss  %s\n' "$name" "$seed" "$elapsed" "$result"
}

# Known failures start first, because they tend to run until the cycle watchdog stops them and so
# are the longest runs of the list.
runs=()
entries=()
declare -A listed
while read -r name seed cycles; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  runs+=("$name.$seed")
  if grep -qx "$name" "$known" 2> /dev/null; then
    listed[$name]=1
    entries=("$name $seed $cycles" "${entries[@]}")
  else
    entries+=("$name $seed $cycles")
  fi
done < "$list"

for entry in "${entries[@]}"; do
  read -r name seed cycles <<< "$entry"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do wait -n; done
  run_one "$name" "$seed" "${cycles:-}" "$@" &
done
wait

# a run without a result did not finish
failed=0
: > "$logs/passed.txt"
for run in "${runs[@]}"; do
  result=$(cat "$logs/$run.result" 2> /dev/null || echo FAIL)
  if [ "$result" = pass ]; then
    echo "$run" >> "$logs/passed.txt"
  elif [ -z "${listed[${run%.*}]:-}" ]; then
    failed=1
    echo "--- $run"
    tail -15 "$logs/$run.log"
  fi
done
exit "$failed"
