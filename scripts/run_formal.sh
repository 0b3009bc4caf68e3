#!/usr/bin/env bash
# Runs every SymbiYosys job under dv/formal and prints "N passed, N failed".
# A job counts as passed only when every task of it reports PASS.
set -u
root="$(cd "$(dirname "$0")/.." && pwd)"
build="$(cd "$root" && realpath -m "${BUILD_DIR:-$root/build}")/formal"
only=" $* "
jobs="${JOBS:-$(nproc)}"
mkdir -p "$build"
pass=0; fail=0
failed_names=""

# the tasks of a job, one a line, or the job name for a job without tasks
tasks_of() {
    awk '/^\[tasks\]/ { t = 1; next } /^\[/ { t = 0 } t && NF { print $1 }' "$1"
}

# one task a process, JOBS at a time; the jobs with the most tasks hold the
# longest proofs and start first
names=()
queue=()
declare -A task_count
while read -r count sby; do
    name="$(basename "$sby" .sby)"
    if [ -n "${*:-}" ] && [[ "$only" != *" $name "* ]]; then continue; fi
    names+=("$name")
    rm -rf "$build/$name.tasks"
    mkdir -p "$build/$name.tasks"
    tasks=$(tasks_of "$sby")
    task_count[$name]=$(echo $tasks | wc -w)
    if [ -z "$tasks" ]; then
        queue+=("$sby -")
        task_count[$name]=1
    else
        for task in $tasks; do queue+=("$sby $task"); done
    fi
done < <(for sby in $(find "$root/dv/formal" -name '*.sby' | sort); do
    count=$(tasks_of "$sby" | wc -l)
    echo "$count $sby"
done | sort -s -k1,1nr)

run_task() {
    local sby="$1" task="$2" name dir prefix start rc
    name="$(basename "$sby" .sby)"
    dir="$(dirname "$sby")"
    start=$(date +%s)
    # every task has a work folder of its own, and with it a status database
    # of its own: tasks that shared one database failed at random when one of
    # them removed or locked it while the others were starting
    if [ "$task" = "-" ]; then
        (cd "$dir" && timeout 900 sby -f -j 1 -d "$build/$name.tasks/work" "$name.sby") > "$build/$name.tasks/-.log" 2>&1
    else
        (cd "$dir" && timeout 900 sby -f -j 1 -d "$build/$name.tasks/$task.work" "$name.sby" "$task") > "$build/$name.tasks/$task.log" 2>&1
    fi
    rc=$?
    echo "$rc $(( $(date +%s) - start ))" > "$build/$name.tasks/$task.result.new"
    mv "$build/$name.tasks/$task.result.new" "$build/$name.tasks/$task.result"
}

for entry in "${queue[@]}"; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 0.5; done
    run_task ${entry} &
done
wait

for name in "${names[@]}"; do
    log="$build/$name.log"
    cat "$build/$name.tasks"/*.log > "$log" 2>/dev/null
    rc=0; secs=0; ntasks=0
    for result in "$build/$name.tasks"/*.result; do
        [ -f "$result" ] || continue
        read -r task_rc task_secs < "$result" || { task_rc=255; task_secs=0; }
        ntasks=$((ntasks + 1))
        [ "$task_rc" -ne 0 ] && rc=$task_rc
        [ "$task_secs" -gt "$secs" ] && secs=$task_secs
    done
    # a task without a result did not run to its end
    [ "$ntasks" -ne "${task_count[$name]}" ] && rc=255
    # every task must end in PASS, and an unknown or missing status fails
    tasks=$(grep -c 'DONE (' "$log")
    passed=$(grep -c 'DONE (PASS' "$log")
    if [ "$rc" -eq 0 ] && [ "$tasks" -gt 0 ] && [ "$tasks" -eq "$passed" ] && [ "$tasks" -eq "$ntasks" ]; then
        pass=$((pass+1)); echo "PASS  $name (longest task ${secs}s, $passed tasks)"
    else
        fail=$((fail+1)); failed_names="$failed_names $name"
        echo "FAIL  $name (longest task ${secs}s, rc=$rc, log $log)"
        grep -E 'DONE|summary: .*(FAIL|failed|UNKNOWN|ERROR)|ERROR' "$log" | tail -n 15 | sed 's/^/      /'
    fi
done

[ -n "$failed_names" ] && echo "failed:$failed_names"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
