#!/usr/bin/env bash
set -u

out_dir=$1
shift
mkdir -p "$out_dir"
table=$out_dir/summary.txt
: > "$table"
failed=0
missed=0

for unit in "$@"; do
  unit_dir=$out_dir/$unit
  mkdir -p "$unit_dir"
  log=$unit_dir/$unit.log
  record=$unit_dir/$unit.run.json
  rm -f "$record"
  DESIGN_NAME=$unit $SYNTH_CMD --run-record "$record" tools/synth.tcl "$unit" "$unit_dir" > "$log" 2>&1
  rc=$?

  # constraints that did not run leave paths untimed, so they fail the unit
  if [ "$rc" -eq 0 ] && grep -q 'SDC-00[0-9]' "$log"; then
    rc=98
  fi
  summary=$(sed -n 's/^SYNTH-SUMMARY //p' "$log")
  estimate=$(sed -n 's/.*FLOW-040.*met with \([0-9.]*\) ps to spare.*/\1/p; s/.*FLOW-040.*missed by \([0-9.]*\) ps.*/-\1/p' "$log" | head -n 1)
  if [ "$rc" -ne 0 ] || [ -z "$summary" ] || [ -z "$estimate" ]; then
    line=$(printf '%-20s FAILED (exit %s, see %s)' "$unit" "$rc" "$log")
    failed=$((failed + 1))
  else
    line=$(printf '%-20s slack %6s ps  %s' "$unit" "$estimate" "$summary")
    if awk -v slack="$estimate" 'BEGIN { exit !(slack < 0) }'; then
      line="$line  MISSED"
      missed=$((missed + 1))
    fi
  fi
  echo "$line" | tee -a "$table"
done

echo "units $#, failed $failed, missing the clock $missed" | tee -a "$table"
[ "$failed" -eq 0 ] && [ "$missed" -eq 0 ]
