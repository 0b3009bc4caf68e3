#!/usr/bin/env bash
set -u

out_dir=$1
design=$2
cell=$3
pin=$4
fault=$5
test=${PNR_GLS_TEST:-top_main_path}
mkdir -p "$out_dir"
faulty=$out_dir/${design}_fault.v
log=$out_dir/$test.log

missed() {
  echo "gate-level fault run of $design NOT SHOWN ($1)"
  exit 1
}

case "$fault" in
  0 | 1 | invert) ;;
  *) missed "fault '$fault' is none of 0, 1 and invert" ;;
esac

# synthesis, unless a netlist is given
netlist=${PNR_GLS_NETLIST:-}
if [ -z "$netlist" ]; then
  $PNR_SYNTH_RUN "$out_dir/synth" "$design" > "$out_dir/synth.out" 2>&1 ||
    missed "synthesis, see $out_dir/synth.out"
  netlist=$out_dir/synth/$design/$design.v
fi
[ -f "$netlist" ] || missed "no netlist $netlist"

# the copy ties one input pin of the cell or inverts one of its outputs
python3 - "$netlist" "$faulty" "$cell" "$pin" "$fault" <<'EOF' || missed "the fault could not be applied"
import re
import sys

source, target, cell, pin, fault = sys.argv[1:]
lines = open(source).read().split("\n")
head = re.compile(r"^\s*\S+\s+" + re.escape("\\" + cell) + r"\s+\($")
starts = [number for number, line in enumerate(lines) if head.match(line)]
if len(starts) != 1:
    sys.exit(f"{len(starts)} instances named {cell}")
start = starts[0]
end = start
while not lines[end].strip().startswith(");"):
    end += 1
connection = re.compile(r"^(\s*\." + re.escape(pin) + r"\()(.*)(\),?)$")
found = [number for number in range(start, end) if connection.match(lines[number])]
if len(found) != 1:
    sys.exit(f"pin {pin} of {cell} found {len(found)} times")
first, net, last = connection.match(lines[found[0]]).groups()
if fault == "invert":
    lines[found[0]] = first + "ipr_fault_net" + last
    lines[start:start] = ["  wire ipr_fault_net;", f"  assign {net} = ~ipr_fault_net;"]
    print(f"{cell} pin {pin}: net {net} inverted")
else:
    lines[found[0]] = first + f"1'b{fault}" + last
    print(f"{cell} pin {pin}: net {net} replaced by 1'b{fault}")
open(target, "w").write("\n".join(lines))
EOF

# the same test as on the good netlist, which must now fail
PNR_GLS_TEST=$test tools/pnr_gls_test.sh "$out_dir" "$design" "$faulty"
rc=$?
[ "$rc" -ne 0 ] || missed "$test passed on the faulty netlist"
grep -q '^TEST FAILED' "$log" || missed "no TEST FAILED in $log, so the run did not end on a check"
echo "gate-level fault run of $design SHOWN: $test failed on the faulty netlist"
grep -m 5 -E 'Error|error|mismatch|FAILED' "$log" | sed 's/^/  /'
exit 0
