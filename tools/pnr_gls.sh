#!/usr/bin/env bash
set -u

out_dir=$1
top=$2
mkdir -p "$out_dir"
log=$out_dir/reset.log

# synthesis, unless a netlist is given
netlist=${PNR_GLS_NETLIST:-}
if [ -z "$netlist" ]; then
  $PNR_SYNTH_RUN "$out_dir/synth" "$top" > "$out_dir/synth.out" 2>&1 || {
    echo "gate-level checks of $top FAILED (synthesis, see $out_dir/synth.out)"
    exit 1
  }
  netlist=$out_dir/synth/$top/$top.v
fi

# reset check from unknown values
start=$(date +%s)
timeout "${PNR_GLS_TIMEOUT:-3600}" $SIM -nospecify -f syn/pnr/cells.f "$netlist" \
  "syn/pnr/${top}_reset_tb.sv" --top "${top}_reset_tb" --seed 1 > "$log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))

reset_rc=1
if [ "$rc" -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
  echo "gate-level reset check of $top PASSED in ${seconds}s ($(grep '^reset check:' "$log"))"
  reset_rc=0
else
  echo "gate-level reset check of $top FAILED (exit $rc, see $log)"
fi

# one top-level test on the same netlist
tools/pnr_gls_test.sh "$out_dir/${PNR_GLS_TEST:-top_main_path}" "$top" "$netlist"
test_rc=$?

[ "$reset_rc" -eq 0 ] && [ "$test_rc" -eq 0 ]
