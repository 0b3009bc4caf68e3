#!/usr/bin/env bash
# Line and branch coverage of the RTL with Verilator over the simulation tests
# of dv/lists (all of them, or the names given), then "N passed, N failed"
# counting every test and both goals. Each run is also a full test: it starts
# from a random register state drawn from the test's seed, and it passes only
# on its bench's verdict with no assertion failure.
set -u
root="$(cd "$(dirname "$0")/.." && pwd)"
build="$(cd "$root" && realpath -m "${BUILD_DIR:-$root/build}")/coverage"
jobs="${JOBS:-$(nproc)}"
# a caller that runs other steps beside this one can hold some of the jobs:
# the number in JOBS_FILE, while that file exists, caps them below JOBS
jobs_now() {
    local cap="$jobs"
    if [ -n "${JOBS_FILE:-}" ] && [ -s "$JOBS_FILE" ]; then
        read -r cap < "$JOBS_FILE" 2>/dev/null || cap="$jobs"
        case "$cap" in ''|*[!0-9]*) cap="$jobs" ;; esac
        [ "$cap" -gt "$jobs" ] && cap="$jobs"
        [ "$cap" -lt 1 ] && cap=1
    fi
    echo "$cap"
}
goal="${COVERAGE_GOAL:-90}"
# unoptimised models run slower than the simulator the list timeouts were set for
timeout_scale="${COVERAGE_TIMEOUT_SCALE:-2}"
only=" $* "
cd "$root" || exit 1
start_all=$(date +%s)

# the run times of the last run here set the start order of this one
declare -A last_secs
for result in "$build"/runs/*.result; do
    [ -f "$result" ] || continue
    read -r _ _ secs < "$result" && last_secs[$(basename "$result" .result)]="$secs"
done
rm -rf "$build/data" "$build/runs" "$build/annotated" "$build/obj"
mkdir -p "$build/obj" "$build/data" "$build/runs"

for tool in verilator verilator_coverage python3 cc; do
    if ! command -v "$tool" >/dev/null 2>&1; then
        echo "error: $tool not found"
        echo "0 passed, 1 failed"
        exit 1
    fi
done

# tables excluded as whole files are not instrumented at all
vlt="$build/coverage.vlt"
{
    echo '`verilator_config'
    sed -e 's/#.*//' dv/coverage/exclusions.txt | awk '$2 == "file" { printf "coverage_off -file \"*%s\"\n", $1 }'
} > "$vlt"

tests=()
declare -A build_of flist_of top_of seed_of csrc_of tmo_of
while read -r name flist top dut seed csrcs tmo; do
    case "$name" in ''|\#*) continue ;; esac
    [ "$flist" = "!" ] && continue
    if [ -n "${*:-}" ] && [[ "$only" != *" $name "* ]]; then continue; fi
    key="$(basename "$flist" .f)__${top}"
    tests+=("$name")
    build_of[$name]="$key"; flist_of[$key]="$flist"; top_of[$key]="$top"
    csrc_of[$key]="$csrcs"; seed_of[$name]="$seed"; tmo_of[$name]="${tmo:-600}"
done < <(cat dv/lists/*.list)

if [ ${#tests[@]} -eq 0 ]; then
    echo "error: no test selected"
    echo "0 passed, 1 failed"
    exit 1
fi

# the C models are compiled once and linked into every build that names them
csrc_dir="$build/obj/csrc"
mkdir -p "$csrc_dir"
for src in $(for key in "${!csrc_of[@]}"; do echo "${csrc_of[$key]//,/ }"; done | tr ' ' '\n' | grep -v '^-$' | sort -u); do
    object="$csrc_dir/$(echo "${src%.c}" | tr / _)"
    if ! cc -O2 -std=gnu99 -Idv/model -Iinclude -c "$src" -o "$object.o" > "$object.log" 2>&1; then
        echo "error: $src does not compile, see $object.log"
        echo "0 passed, 1 failed"
        exit 1
    fi
done

# start-up code compiles without optimisation, and the evaluation code at -O1,
# which runs as fast as -Os; unit models built at -O0 ran four to eight times
# slower, which cost more than it saved in their builds
build_options="OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1"
verilator_options="--cc --exe --main --timing --coverage-line --coverage-user -Wno-fatal --prefix Vtb -o sim"

# the objects of Verilator's run-time library that a model of the given folder links
global_objects() {
    awk '/^VM_GLOBAL_(FAST|SLOW) \+=/ { g = 1; next } g && /^ *$/ { g = 0 } g && $1 != "\\" { print $1 ".o" }' "$1/Vtb_classes.mk"
}

# the run-time library is compiled once, from a model that only finishes;
# each build takes a copy, which make sees as up to date
build_globals() {
    local dir="$build/obj/global" global
    mkdir -p "$dir/model"
    echo 'module ipr_cov_global; initial $finish; endmodule' > "$dir/model/ipr_cov_global.v"
    local copied=0
    if verilator $verilator_options --build --build-jobs "$jobs" "$dir/model/ipr_cov_global.v" "$vlt" \
        --top-module ipr_cov_global --Mdir "$dir/model" -MAKEFLAGS "$build_options" > "$dir/build.log" 2>&1; then
        copied=1
        for global in $(global_objects "$dir/model"); do
            cp "$dir/model/$global" "$dir/" || { copied=0; break; }
        done
    fi
    if [ $copied -eq 0 ]; then
        echo "note: each build compiles its own run-time library (see $dir/build.log)"
        rm -f "$dir"/*.o
    fi
}

build_one() {
    local key="$1" obj="$build/obj/$1" flist="${flist_of[$1]}" top="${top_of[$1]}"
    local csrcs="${csrc_of[$1]}" extra="" objs="" src rc compile_jobs=1 start global
    start=$(date +%s)
    # the full-chip build holds every top-level test and its runs are the longest,
    # so it goes first and compiles on every job
    if grep -qx 'rtl/ipr_top.v' "$flist"; then
        extra="dv/checkers/ipr_cov_points.sv"
        compile_jobs="$(jobs_now)"
    fi

    # every build starts afresh: make does not see a change of options, and the
    # objects of the last build were deleted after linking
    rm -rf "$obj"
    mkdir -p "$obj"
    echo "$build_options" > "$obj/options"
    if [ "$csrcs" != "-" ]; then
        for src in ${csrcs//,/ }; do
            objs="$objs $csrc_dir/$(echo "${src%.c}" | tr / _).o"
        done
    fi
    {
        # verilate, take the run-time library compiled once, then compile
        verilator $verilator_options -f "$flist" $extra "$vlt" --top-module "$top" \
            --Mdir "$obj" -LDFLAGS "$objs -lm" \
            && for global in $(global_objects "$obj"); do
                   if [ -f "$build/obj/global/$global" ]; then cp "$build/obj/global/$global" "$obj/"; fi
               done \
            && make -s -C "$obj" -f Vtb.mk -j "$compile_jobs" $build_options
    } > "$obj/build.log" 2>&1
    rc=$?
    # a full-chip build leaves some 250 MB of generated C++ and objects: only
    # the model binary is needed to run, so the rest goes
    if [ $rc -eq 0 ]; then
        find "$obj" -maxdepth 1 \( -name '*.o' -o -name '*.a' -o -name '*.cpp' -o -name '*.h' -o -name '*.d' -o -name '*.gch' \) -delete
    fi
    echo "$rc $(( $(date +%s) - start ))" > "$obj/build.rc.new" && mv "$obj/build.rc.new" "$obj/build.rc"
}

run_one() {
    local name="$1" key="${build_of[$1]}" log="$build/runs/$1.log" rc ok=0 start
    start=$(date +%s)
    if [ "$(cut -d' ' -f1 "$build/obj/$key/build.rc" 2>/dev/null)" = "0" ]; then
        (cd "$build/runs" && timeout "$(( ${tmo_of[$name]} * timeout_scale ))" "$build/obj/$key/sim" \
            +verilator+seed+"${seed_of[$name]}" +verilator+rand+reset+2 +verilator+error+limit+100000 "+IPR_TEST=$name" \
            +verilator+coverage+file+"$build/runs/$name.dat") > "$log" 2>&1
        rc=$?
        # an assertion failure leaves the exit code at 0 with the raised error limit
        if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log" \
            && ! grep -q '%Error' "$log" && [ -s "$build/runs/$name.dat" ]; then
            ok=1
        fi
    else
        rc=254
        echo "build of $key failed, see $build/obj/$key/build.log" > "$log"
    fi
    echo "$ok $rc $(( $(date +%s) - start ))" > "$build/runs/$name.result.new" && mv "$build/runs/$name.result.new" "$build/runs/$name.result"
}

build_globals

# full-chip builds first, and each test as soon as its build is done,
# top-level tests first as they run longest
keys=$(for key in "${!flist_of[@]}"; do
    if grep -qx 'rtl/ipr_top.v' "${flist_of[$key]}"; then echo "0 $key"; else echo "1 $key"; fi
done | sort | cut -d' ' -f2)
for key in $keys; do rm -f "$build/obj/$key/build.rc"; done
pending_keys=($keys)
# longest first within each group, by the last run's time or else the list's
# time-out, so that a long test does not start last and set the end
pending_tests=($(for name in "${tests[@]}"; do
    if grep -qx 'rtl/ipr_top.v' "${flist_of[${build_of[$name]}]}"; then group=0; else group=1; fi
    echo "$group ${last_secs[$name]:-${tmo_of[$name]}} $name"
done | sort -s -k1,1n -k2,2nr | cut -d' ' -f3))
while [ ${#pending_keys[@]} -gt 0 ] || [ ${#pending_tests[@]} -gt 0 ]; do
    if [ "$(jobs -rp | wc -l)" -lt "$(jobs_now)" ]; then
        # a test whose build is done goes ahead of the next build
        launched=0
        for i in "${!pending_tests[@]}"; do
            name="${pending_tests[$i]}"
            if [ -f "$build/obj/${build_of[$name]}/build.rc" ]; then
                run_one "$name" &
                unset "pending_tests[$i]"; pending_tests=("${pending_tests[@]}")
                launched=1
                break
            fi
        done
        [ $launched -eq 1 ] && continue
        if [ ${#pending_keys[@]} -gt 0 ]; then
            build_one "${pending_keys[0]}" &
            pending_keys=("${pending_keys[@]:1}")
            continue
        fi
    fi
    sleep 1
done
wait
build_secs=0
for key in $keys; do
    read -r brc bsecs < "$build/obj/$key/build.rc" 2>/dev/null || { brc=255; bsecs=0; }
    build_secs=$((build_secs + bsecs))
    if [ "$brc" != "0" ]; then
        echo "BUILD FAILED  $key (log $build/obj/$key/build.log)"
        grep -m 5 '%Error' "$build/obj/$key/build.log" | sed 's/^/      /'
        tail -n 3 "$build/obj/$key/build.log" | sed 's/^/      /'
    fi
done

pass=0; fail=0; kfail=0
dats=()
known="dv/known_failing.list"
known_cov="dv/coverage/known_failing.list"
for name in "${tests[@]}"; do
    read -r ok rc secs < "$build/runs/$name.result" || { ok=0; rc=255; secs=0; }
    isknown=0
    if [ -f "$known" ] && sed 's/[[:space:]]*#.*//' "$known" | grep -qx "$name"; then isknown=1; fi
    # failures seen only in this simulator's runs, listed in doc/known_issues.rst
    if [ -f "$known_cov" ] && sed 's/[[:space:]]*#.*//' "$known_cov" | grep -qx "$name"; then isknown=1; fi
    if [ "$ok" = "1" ]; then
        pass=$((pass+1)); dats+=("$build/runs/$name.dat")
        echo "PASS  $name (${secs}s)"
    elif [ $isknown -eq 1 ]; then
        kfail=$((kfail+1)); echo "KNOWN $name (${secs}s, rc=$rc)"
    else
        fail=$((fail+1))
        echo "FAIL  $name (${secs}s, rc=$rc, log $build/runs/$name.log)"
        grep -E '%Error|^TEST|records compared' "$build/runs/$name.log" | head -n 6 | sed 's/^/      /'
    fi
done

# only passing runs count towards coverage
merged="$build/data/merged.dat"
if [ ${#dats[@]} -gt 0 ]; then
    verilator_coverage --write "$merged" "${dats[@]}" > "$build/data/merge.log" 2>&1
    verilator_coverage --write-info "$build/data/coverage.info" "$merged" >> "$build/data/merge.log" 2>&1
    verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$merged" >> "$build/data/merge.log" 2>&1
fi
echo
if [ -s "$merged" ]; then
    python3 dv/coverage/report.py "$merged" --goal "$goal" \
        --exclusions dv/coverage/exclusions.txt --rtl rtl/*.v \
        --uncovered "$build/uncovered.txt" --cover-points "$build/cover_points.txt" \
        | tee "$build/summary.txt"
else
    echo "FAIL  line coverage (no data)" | tee "$build/summary.txt"
    echo "FAIL  branch coverage (no data)" | tee -a "$build/summary.txt"
fi
# for information only, the figure if the failing runs counted as well
all_dats=("$build"/runs/*.dat)
if [ ${#dats[@]} -lt ${#all_dats[@]} ] && [ -s "${all_dats[0]}" ]; then
    verilator_coverage --write "$build/data/all.dat" "${all_dats[@]}" >> "$build/data/merge.log" 2>&1
    python3 dv/coverage/report.py "$build/data/all.dat" --goal "$goal" \
        --exclusions dv/coverage/exclusions.txt --rtl rtl/*.v \
        --uncovered "$build/uncovered_all.txt" --cover-points "$build/cover_points_all.txt" \
        > "$build/summary_all.txt"
    echo "with the failing runs as well (not counted): $(grep '^total' "$build/summary_all.txt"),"\
        "$(grep '^cover points' "$build/summary_all.txt")"
fi
goal_pass=$(grep -c '^PASS ' "$build/summary.txt")
goal_fail=$(( 2 - goal_pass ))

echo "annotated sources in $build/annotated, uncovered lines in $build/uncovered.txt"
run_secs=0
for name in "${tests[@]}"; do
    read -r _ _ secs < "$build/runs/$name.result" 2>/dev/null && run_secs=$((run_secs + secs))
done
echo "$(echo $keys | wc -w) builds took $build_secs s and ${#tests[@]} runs $run_secs s, added up"
echo "run time $(( $(date +%s) - start_all ))s on $jobs jobs"
echo "known failures: $kfail"
pass=$((pass + goal_pass)); fail=$((fail + goal_fail))
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
