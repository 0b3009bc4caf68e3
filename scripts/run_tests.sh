#!/usr/bin/env bash
# Runs the tests of a list, JOBS at a time, and prints "N passed, N failed".
# The simulator command comes from the make include: SIM, SIM_SEED_OPT,
# SIM_RANDINIT_OPT (with @SEED@ and @DUT@ placeholders). Every simulation gets
# the plusarg +IPR_TEST=<name>, by which a bench that serves several tests picks one.
# TEST_KINDS (default "sim command") selects simulation tests, command tests or
# both; the kind "coverage-known" adds the simulation tests of
# dv/coverage/known_failing.list, whose verdict the coverage step does not give.
set -u
list="$1"; shift
only=" $* "
root="$(cd "$(dirname "$0")/.." && pwd)"
known="$root/dv/known_failing.list"
build="${BUILD_DIR:-$root/build}/tests"
jobs="${JOBS:-$(nproc)}"
kinds=" ${TEST_KINDS:-sim command} "
for kind in $kinds; do
    case "$kind" in
        sim|command|coverage-known) ;;
        *) echo "error: unknown test kind $kind"; echo "0 passed, 1 failed"; exit 1 ;;
    esac
done
coverage_known=""
if [ -f "$root/dv/coverage/known_failing.list" ]; then
    coverage_known=" $(sed 's/[[:space:]]*#.*//' "$root/dv/coverage/known_failing.list" | tr '\n' ' ') "
fi
mkdir -p "$build"

run_one() {
    local name="$1" flist="$2" top="$3" dut="$4" seed="$5" csrcs="$6" tmo="$7"
    local log="$build/$name.log" res="$build/$name.result" rc ok start secs
    start=$(date +%s)
    if [ "$flist" = "!" ]; then
        # a command test: the rest of the line is run from the repository root
        (cd "$root" && timeout 900 bash -c "$top $dut $seed $csrcs $tmo") > "$log" 2>&1
        rc=$?
    else
        local cs="" ri
        if [ "$csrcs" != "-" ]; then cs="${csrcs//,/ }"; fi
        ri="${SIM_RANDINIT_OPT//@SEED@/$seed}"; ri="${ri//@DUT@/$dut}"
        (cd "$root" && timeout "${tmo:-600}" $SIM -f "$flist" $cs --top "$top" ${SIM_SEED_OPT} "$seed" $ri "+IPR_TEST=$name") > "$log" 2>&1
        rc=$?
    fi
    secs=$(( $(date +%s) - start ))
    ok=0
    if [ "$flist" = "!" ]; then
        [ $rc -eq 0 ] && ok=1
    elif [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
        ok=1
    fi
    echo "$ok $rc $secs" > "$res"
}

names=()
while read -r name flist top dut seed csrcs tmo; do
    case "$name" in ''|\#*) continue ;; esac
    if [ -n "${*:-}" ] && [[ "$only" != *" $name "* ]]; then continue; fi
    if [ "$flist" = "!" ]; then kind=command; else kind=sim; fi
    if [[ "$kinds" != *" $kind "* ]]; then
        [ "$kind" = sim ] && [[ "$kinds" == *" coverage-known "* ]] && [[ "$coverage_known" == *" $name "* ]] || continue
    fi
    names+=("$name")
    rm -f "$build/$name.result"
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 0.5; done
    run_one "$name" "$flist" "$top" "$dut" "$seed" "$csrcs" "$tmo" &
done < "$list"
wait
if [ ${#names[@]} -eq 0 ]; then
    echo "error: no test selected"
    echo "0 passed, 1 failed"
    exit 1
fi

pass=0; fail=0; kfail=0
failed_names=""
for name in "${names[@]}"; do
    log="$build/$name.log"
    read -r ok rc secs < "$build/$name.result" || { ok=0; rc=255; secs=0; }
    isknown=0
    if [ -f "$known" ] && sed 's/[[:space:]]*#.*//' "$known" | grep -qx "$name"; then isknown=1; fi
    if [ "$ok" = "1" ]; then
        pass=$((pass+1)); echo "PASS  $name (${secs}s)"
        [ $isknown -eq 1 ] && echo "      note: $name is listed as a known failure but passed"
    elif [ $isknown -eq 1 ]; then
        kfail=$((kfail+1)); echo "KNOWN $name (${secs}s, rc=$rc, listed in doc/known_issues.rst)"
    else
        fail=$((fail+1)); failed_names="$failed_names $name"
        echo "FAIL  $name (${secs}s, rc=$rc, log $log)"
        tail -n 15 "$log" | sed 's/^/      /'
    fi
done
[ -n "$failed_names" ] && echo "failed:$failed_names"
echo "known failures: $kfail"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
