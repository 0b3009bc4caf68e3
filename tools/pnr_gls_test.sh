#!/usr/bin/env bash
set -u

out_dir=$1
design=$2
netlist=$3
test=${PNR_GLS_TEST:-top_main_path}
mkdir -p "$out_dir"
log=$out_dir/$test.log

fail() {
  echo "gate-level $test of $design FAILED ($1)"
  exit 1
}

# top, seed and model sources from the test list
read -r top seed csrcs < <(awk -v name="$test" '$1 == name { print $3, $5, $6 }' dv/lists/*.list)
[ -n "${csrcs:-}" ] || fail "no line for $test in dv/lists"
flist=syn/pnr/${design}_tb_gls.f
[ -f "$flist" ] || fail "no netlist file list $flist"
[ -f "$netlist" ] || fail "no netlist $netlist"
export PNR_GLS_NETLIST=$netlist
sources=""
[ "$csrcs" != "-" ] && sources=${csrcs//,/ }

# four-state from unknown register and memory contents
start=$(date +%s)
timeout "${PNR_GLS_TEST_TIMEOUT:-7200}" $SIM -nospecify -f "$flist" $sources --top "$top" \
  $SIM_SEED_OPT "$seed" "+IPR_TEST=$test" > "$log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))

if [ "$rc" -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
  echo "gate-level $test of $design PASSED in ${seconds}s ($(grep -m 1 'records compared' "$log"))"
  exit 0
fi
fail "exit $rc after ${seconds}s, see $log"
