#!/usr/bin/env bash
# Applies each row of the mutant table to a copy of the repository and runs
# the row's test there. A mutant is killed when that test fails; a build error
# is reported separately and is never a kill. Prints "N passed, N failed",
# where a killed mutant passes.
set -u
root="$(cd "$(dirname "$0")/.." && pwd)"
table="$root/dv/mutants/mutants.tsv"
waived="$root/dv/mutants/waived.tsv"
work="$(cd "$root" && realpath -m "${BUILD_DIR:-$root/build}")/mutants"
mkdir -p "$work"
if [ ! -f "$table" ]; then echo "no mutant table"; echo "0 passed, 1 failed"; exit 1; fi
jobs="${JOBS:-$(nproc)}"
# mutants run side by side, each with two simulations at a time
slots=$(( jobs / 2 )); [ $slots -lt 1 ] && slots=1

# one row: writes "<outcome> <message>" to $work/<id>.result
mutant_one() {
    local id="$1" unit="$2" file="$3" line="$4" old="$5" new="$6" test="$7"
    local copy="$work/$id" res="$work/$id.result" tests out nrun nfail ntimeout
    rm -rf "$copy"; mkdir -p "$copy"
    (cd "$root" && tar --exclude=./build --exclude=./.git -cf - .) | (cd "$copy" && tar -xf -)
    python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
# the recorded line, or the nearest line with the same text if lines moved
hits = [i for i, l in enumerate(lines) if l.strip() == old]
if not hits:
    sys.exit("line gone: " + path + ":" + str(number))
i = min(hits, key=lambda k: abs(k - (number - 1)))
indent = lines[i][: len(lines[i]) - len(lines[i].lstrip())]
lines[i] = indent + new
open(path, "w").write("\n".join(lines))
PY
    if [ $? -ne 0 ]; then echo "broken GONE  $id $file:$line (line no longer matches)" > "$res"; return; fi
    if ! (cd "$copy" && ${VERILATOR:-verilator} --lint-only -Wno-fatal -Wno-lint -Wno-style -Irtl -f rtl/ipr.f --top-module ipr_top > "$work/$id.build.log" 2>&1); then
        echo "broken NOBUILD $id $file:$line (does not build, row to be removed)" > "$res"; rm -rf "$copy"; return
    fi
    tests="${test//+/ }"
    out=$(cd "$copy" && BUILD_DIR="$copy/build" JOBS=2 make -s unit T="$tests" 2>&1)
    nrun=$(echo "$out" | grep -cE "^(PASS|FAIL) ")
    nfail=$(echo "$out" | grep -cE "^FAIL ")
    ntimeout=$(echo "$out" | grep -cE "^FAIL .*rc=124")
    if [ "$nrun" -ne "$(echo $tests | wc -w)" ]; then
        echo "survived NO RUN $id ($unit): not every test of $test ran" > "$res"
    elif [ "$nfail" -gt 0 ] && [ "$nfail" -eq "$ntimeout" ]; then
        echo "survived TIMEOUT $id ($unit, $file:$line): wall-clock time-out is no kill" > "$res"
    elif [ "$nfail" -eq 0 ]; then
        # a survivor counts only if its equivalence proof runs and passes, or
        # if it is one of the at most two waived rows
        if [ -f "$root/dv/mutants/equiv/$id/$id.eqy" ]; then
            if BUILD_DIR="$work" bash "$root/dv/mutants/equiv/run.sh" "$id" > "$work/$id.equiv.log" 2>&1; then
                echo "equivalent EQUIVALENT $id ($unit, $file:$line), proof passed" > "$res"
            else
                echo "survived SURVIVED $id ($unit, $file:$line) against $test, equivalence proof failed: $(tail -n 1 "$work/$id.equiv.log")" > "$res"
            fi
        elif [ -f "$waived" ] && grep -q "^$id	" "$waived"; then
            echo "waived WAIVED $id ($unit, $file:$line) $(grep "^$id	" "$waived" | cut -f2)" > "$res"
        else
            echo "survived SURVIVED $id ($unit, $file:$line) against $test" > "$res"
        fi
    else
        echo "killed KILLED $id ($unit, $file:$line) by $(echo "$out" | grep -E "^FAIL " | grep -v "rc=124" | awk '{print $2}' | tr '\n' ' ')" > "$res"
    fi
    rm -rf "$copy"
}

ids=()
while IFS=$'\t' read -r id unit file line kind old new test; do
    case "$id" in ''|\#*) continue ;; esac
    if [ -n "${MUTANTS_ONLY:-}" ] && [[ " $MUTANTS_ONLY " != *" $id "* ]]; then continue; fi
    ids+=("$id")
    rm -f "$work/$id.result"
    while [ "$(jobs -rp | wc -l)" -ge "$slots" ]; do sleep 1; done
    mutant_one "$id" "$unit" "$file" "$line" "$old" "$new" "$test" &
done < "$table"
wait

killed=0; survived=0; broken=0; equivalent=0; waived_n=0
for id in "${ids[@]}"; do
    if ! read -r outcome message < "$work/$id.result"; then
        outcome=survived; message="NO RESULT $id (the run of this row ended without a result)"
    fi
    echo "$message"
    case "$outcome" in
        killed) killed=$((killed+1)) ;;
        equivalent) equivalent=$((equivalent+1)) ;;
        waived) waived_n=$((waived_n+1)) ;;
        broken) broken=$((broken+1)) ;;
        *) survived=$((survived+1)) ;;
    esac
done
if [ -f "$waived" ] && [ "$(grep -vc '^#' "$waived")" -gt 2 ]; then
    echo "more than two waived rows in $waived"; survived=$((survived+1))
fi
echo "mutants killed $killed, proved equivalent $equivalent, waived $waived_n, survived $survived, unusable $broken"
# a row that no longer applies or builds is a check that cannot run
echo "$((killed+equivalent+waived_n)) passed, $((survived+broken)) failed"
[ $((survived+broken)) -eq 0 ]
