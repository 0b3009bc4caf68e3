#!/usr/bin/env bash
# Proves a mutant of the table equal to the original RTL. The mutated line is
# applied to a copy outside the source tree, exactly as the mutant run does,
# and the proof passes only when eqy exits 0 with every partition proven.
#
# With -n the edits of ID/negative.tsv are applied to both copies on top of
# the mutant, which makes the two versions differ at a compared point. The
# check then passes only when eqy finds a partition not equivalent, so an
# error, a time-out or an undecided partition fails it.
set -u
root="$(cd "$(dirname "$0")/../../.." && pwd)"
negative=0
if [ "${1:-}" = "-n" ]; then negative=1; shift; fi
id="${1:?usage: run.sh [-n] MUTANT_ID}"
config="$root/dv/mutants/equiv/$id/$id.eqy"
edits="$root/dv/mutants/equiv/$id/negative.tsv"
work="${BUILD_DIR:-$root/build}/equiv/$id"
[ $negative -eq 1 ] && work="$work-negative"
[ -f "$config" ] || { echo "FAIL  $id (no proof set-up)"; exit 1; }
if [ $negative -eq 1 ] && [ ! -f "$edits" ]; then echo "FAIL  $id (no negative edits)"; exit 1; fi

row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[ -n "$row" ] || { echo "FAIL  $id (not in the mutant table)"; exit 1; }
IFS=$'\t' read -r _ _ file line _ old new _ <<< "$row"

# replace the line equal to OLD nearest to LINE (0 for the first) with NEW
edit() {
    python3 - "$@" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
hits = [i for i, l in enumerate(lines) if l.strip() == old]
if not hits:
    sys.exit(1)
i = min(hits, key=lambda k: abs(k - (number - 1)))
indent = lines[i][: len(lines[i]) - len(lines[i].lstrip())]
lines[i] = indent + new
open(path, "w").write("\n".join(lines))
PY
}

rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp "$root"/rtl/*.v "$root"/rtl/*.vh "$work/gold/"
cp "$root"/rtl/*.v "$root"/rtl/*.vh "$work/gate/"
edit "$work/gate/$(basename "$file")" "$line" "$old" "$new" || { echo "FAIL  $id (line gone)"; exit 1; }
if cmp -s "$root/$file" "$work/gate/$(basename "$file")"; then
    echo "FAIL  $id (mutant not applied)"; exit 1
fi

if [ $negative -eq 1 ]; then
    while IFS=$'\t' read -r efile eold enew; do
        case "$efile" in ''|\#*) continue ;; esac
        for side in gold gate; do
            edit "$work/$side/$(basename "$efile")" 0 "$eold" "$enew" || { echo "FAIL  $id (negative edit not found: $eold)"; exit 1; }
        done
    done < "$edits"
fi

cp "$config" "$work/"
# environment wrappers of the proof, if any
for extra in "$root/dv/mutants/equiv/$id/"*.v; do
    [ -f "$extra" ] && cp "$extra" "$work/"
done
(cd "$work" && timeout 1800 eqy -j "${EQY_JOBS:-2}" -f "$id.eqy") > "$work/eqy.log" 2>&1
rc=$?
if [ $negative -eq 1 ]; then
    if grep -q "partitions not equivalent" "$work/eqy.log" && ! grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
        echo "PASS  $id negative, difference found in $(grep -o "partition '[^']*' using strategy '[^']*': partitions not equivalent" "$work/eqy.log" | head -n 1 | cut -d"'" -f2) (log $work/eqy.log)"
    else
        echo "FAIL  $id negative, no difference found (rc=$rc, log $work/eqy.log)"
        tail -n 20 "$work/eqy.log" | sed 's/^/      /'
        exit 1
    fi
elif [ $rc -eq 0 ] && grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
    echo "PASS  $id (log $work/eqy.log)"
else
    echo "FAIL  $id (rc=$rc, log $work/eqy.log)"
    tail -n 20 "$work/eqy.log" | sed 's/^/      /'
    exit 1
fi
