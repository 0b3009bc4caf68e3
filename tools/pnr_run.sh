#!/usr/bin/env bash
set -u

out_dir=$1
shift
mkdir -p "$out_dir"
table=$out_dir/summary.txt
: > "$table"

# units, PNR_JOBS at a time, from a copy of the unit script that edits of
# the checkout cannot change under a running shell
cp tools/pnr_unit.sh "$out_dir/pnr_unit.sh"
printf '%s\n' "$@" | xargs -P "${PNR_JOBS:-2}" -I UNIT \
  sh -c 'bash "$1/pnr_unit.sh" "$1" "$2" > "$1/$2.out" 2>&1' sh "$out_dir" UNIT

failed=0
for unit in "$@"; do
  line=$(grep '^PNR-RESULT ' "$out_dir/$unit.out" | tail -n 1)
  if [ -z "$line" ]; then
    line="PNR-RESULT $unit FAILED (no result, see $out_dir/$unit.out)"
  fi
  case "$line" in
    "PNR-RESULT $unit PASS "*) ;;
    *) failed=$((failed + 1)) ;;
  esac
  echo "${line#PNR-RESULT }" | tee -a "$table"
done
echo "units $#, failed $failed" | tee -a "$table"

# gate-level checks of the synthesized netlist
gls_rc=0
if [ "${PNR_GLS_RUN:-1}" = 1 ]; then
  $PNR_GLS_CMD
  gls_rc=$?
else
  echo "gate-level checks not run (PNR_GLS_RUN=0)"
fi

[ "$failed" -eq 0 ] && [ "$gls_rc" -eq 0 ]
