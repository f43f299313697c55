#!/usr/bin/env bash
# usage: run_tests.sh SIMULATOR TEST_LIST KNOWN_FAILING LOG_DIR
set -uo pipefail
sim="$1"
list="$2"
known="$3"
logs="$4"
mkdir -p "$logs"

failed=0
while read -r name seed cycles; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  log="$logs/$name.$seed.log"
  start=$(date +%s)
  "$sim" +test="$name" +seed="$seed" +cap_dump="$logs" +verilator+rand+reset+2 +verilator+seed+"$seed" ${cycles:++cycles=$cycles} > "$log" 2>&1
  status=$?
  elapsed=$(( $(date +%s) - start ))
  if [ "$status" -eq 0 ] && grep -q "^PASS" "$log"; then
    result=pass
  else
    result=FAIL
  fi
  if grep -qx "$name" "$known" 2> /dev/null; then
    [ "$result" = pass ] && result="pass (listed as known failing)" || result="known failure"
  elif [ "$result" = FAIL ]; then
    failed=1
    tail -15 "$log"
  fi
  printf '%-28s seed %-4s %4ss  %s\n' "$name" "$seed" "$elapsed" "$result"
done < "$list"
exit "$failed"
