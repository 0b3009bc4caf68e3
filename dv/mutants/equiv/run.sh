#!/usr/bin/env bash
# Proves a mutant of the table equal to the original RTL. The mutated line is
# applied to a copy outside the source tree, exactly as the mutant run does,
# and the proof passes only when eqy exits 0 with every partition proven.
set -u
root="$(cd "$(dirname "$0")/../../.." && pwd)"
id="${1:?usage: run.sh MUTANT_ID}"
config="$root/dv/mutants/equiv/$id/$id.eqy"
work="${BUILD_DIR:-$root/build}/equiv/$id"
[ -f "$config" ] || { echo "FAIL  $id (no proof set-up)"; exit 1; }

row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[ -n "$row" ] || { echo "FAIL  $id (not in the mutant table)"; exit 1; }
IFS=$'\t' read -r _ _ file line _ old new _ <<< "$row"

rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp "$root"/rtl/*.v "$root"/rtl/*.vh "$work/gold/"
cp "$root"/rtl/*.v "$root"/rtl/*.vh "$work/gate/"
python3 - "$work/gate/$(basename "$file")" "$line" "$old" "$new" <<'PY' || { echo "FAIL  $id (line gone)"; exit 1; }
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
if cmp -s "$root/$file" "$work/gate/$(basename "$file")"; then
    echo "FAIL  $id (mutant not applied)"; exit 1
fi

cp "$config" "$work/"
(cd "$work" && timeout 1800 eqy -f "$id.eqy") > "$work/eqy.log" 2>&1
rc=$?
if [ $rc -eq 0 ] && grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
    echo "PASS  $id (log $work/eqy.log)"
else
    echo "FAIL  $id (rc=$rc, log $work/eqy.log)"
    tail -n 20 "$work/eqy.log" | sed 's/^/      /'
    exit 1
fi
