#!/usr/bin/env bash
# Runs every SymbiYosys job under dv/formal and prints "N passed, N failed".
# A job counts as passed only when every task of it reports PASS.
set -u
root="$(cd "$(dirname "$0")/.." && pwd)"
build="$(cd "$root" && realpath -m "${BUILD_DIR:-$root/build}")/formal"
only=" $* "
mkdir -p "$build"
pass=0; fail=0
failed_names=""

jobs="${JOBS:-$(nproc)}"
# every job starts at once, its tasks sharing a part of the cores
per_job=$(( jobs / 3 )); [ $per_job -lt 1 ] && per_job=1
names=()
for sby in $(find "$root/dv/formal" -name '*.sby' | sort); do
    name="$(basename "$sby" .sby)"
    if [ -n "${*:-}" ] && [[ "$only" != *" $name "* ]]; then continue; fi
    names+=("$name")
    dir="$(dirname "$sby")"
    rm -f "$build/$name.result"
    (
        start=$(date +%s)
        (cd "$dir" && timeout 900 sby -f -j "$per_job" --prefix "$build/$name" "$name.sby") > "$build/$name.log" 2>&1
        echo "$? $(( $(date +%s) - start ))" > "$build/$name.result"
    ) &
done
wait

for name in "${names[@]}"; do
    log="$build/$name.log"
    read -r rc secs < "$build/$name.result" || { rc=255; secs=0; }
    # every task must end in PASS, and an unknown or missing status fails
    tasks=$(grep -c 'DONE (' "$log")
    passed=$(grep -c 'DONE (PASS' "$log")
    if [ "$rc" -eq 0 ] && [ "$tasks" -gt 0 ] && [ "$tasks" -eq "$passed" ]; then
        pass=$((pass+1)); echo "PASS  $name (${secs}s, $passed tasks)"
    else
        fail=$((fail+1)); failed_names="$failed_names $name"
        echo "FAIL  $name (${secs}s, rc=$rc, log $log)"
        grep -E 'DONE|summary: .*(FAIL|failed|UNKNOWN|ERROR)|ERROR' "$log" | tail -n 15 | sed 's/^/      /'
    fi
done

[ -n "$failed_names" ] && echo "failed:$failed_names"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
