#!/usr/bin/env bash
set -u

out_dir=$1
unit=$2
unit_dir=$out_dir/$unit
work=$unit_dir/flow
results=$work/results/asap7/$unit/base
logs=$work/logs/asap7/$unit/base
# PNR_KEEP_LAYOUT=1 redoes only the checks of a finished layout
keep_layout=0
if [ "${PNR_KEEP_LAYOUT:-0}" = 1 ] && [ -s "$results/6_final.odb" ]; then
  keep_layout=1
else
  rm -rf "$unit_dir"
fi
mkdir -p "$unit_dir" "$results"

flow_make() {
  $PNR_FLOW_MAKE DESIGN_CONFIG="$PNR_CONFIG" DESIGN_NAME="$unit" WORK_HOME="$work" \
    FLOW_VARIANT=base OPENROAD_EXE="$PNR_EXE" NUM_CORES="$PNR_CORES" \
    SYNTH_NETLIST_FILES="$netlist" ${PNR_FLOW_ARGS:-} "$@"
}

flow_value() {
  flow_make "print-$1" 2>/dev/null | sed -n "s/^$1: //p"
}

fail() {
  echo "PNR-RESULT $unit FAILED ($1, see $unit_dir)"
  exit 1
}

# resident memory of a process and all of its descendants, in kB
tree_rss() {
  ps -e -o pid=,ppid=,rss= | awk -v root="$1" '
    { parent[$1] = $2; rss[$1] = $3 }
    END {
      for (pid in parent) {
        up = pid
        while ((up in parent) && up != root) {
          up = parent[up]
        }
        if (up == root) {
          total += rss[pid]
        }
      }
      print total + 0
    }'
}

# memory that this unit needs free: its own PNR_MEM_GB, and for every unit
# already running the part of its PNR_MEM_GB that it has not taken yet
memory_needed() {
  local limit=$1 needed=$1 file pid rss
  for file in "$memory_dir"/*.pid; do
    [ -e "$file" ] || continue
    pid=$(cat "$file")
    kill -0 "$pid" 2>/dev/null || continue
    rss=$(tree_rss "$pid")
    [ "$rss" -lt "$limit" ] && needed=$((needed + limit - rss))
  done
  echo "$needed"
}

# memory guard, shared by all runs on the machine through PNR_MEM_DIR. A unit
# waits until MemAvailable covers what memory_needed gives, so that units
# started together cannot take the same free memory.
memory_dir=${PNR_MEM_DIR:-${TMPDIR:-/tmp}/pnr-memory}
mkdir -p "$memory_dir"
memory_limit=$(awk -v gb="${PNR_MEM_GB:-9}" 'BEGIN { printf "%d", gb * 1048576 }')
waited=0
exec 9> "$memory_dir/lock"
while :; do
  flock 9
  needed=$(memory_needed "$memory_limit")
  available=$(awk '/^MemAvailable:/ { print $2 }' /proc/meminfo)
  if [ "$available" -ge "$needed" ]; then
    echo $$ > "$memory_dir/$unit.$$.pid"
    flock -u 9
    break
  fi
  flock -u 9
  if [ "$waited" = 0 ]; then
    echo "memory guard: $unit waits, $((needed / 1048576)) GB needed, $((available / 1048576)) GB available ($(date +%T))"
  fi
  [ "$waited" -ge "${PNR_MEM_WAIT:-21600}" ] && fail "less than $((needed / 1048576)) GB free for ${waited}s"
  sleep "${PNR_MEM_POLL:-30}"
  waited=$((waited + ${PNR_MEM_POLL:-30}))
done
exec 9>&-
trap 'rm -f "$memory_dir/$unit.$$.pid"' EXIT
echo "memory guard: $unit starts after ${waited}s, $((available / 1048576)) GB available ($(date +%T))"

# sources, with the unit's own wrapper where it has one
file_list=$unit_dir/files.f
cp "${SYNTH_FILELIST:-rtl/ipr.f}" "$file_list"
wrapper=syn/pnr/units/$unit.v
[ -f "$wrapper" ] && echo "$wrapper" >> "$file_list"

# synthesis, with its inner stages kept for the equivalence run where the
# unit asks for them as hints
netlist=$unit_dir/synth/$unit/$unit.v
stages=$unit_dir/synth/stages
hints=$(flow_value EQUIVALENCE_HINTS)
[ -z "$hints" ] || [ "$hints" = stages ] || fail "unknown EQUIVALENCE_HINTS $hints"
if [ "$keep_layout" = 0 ]; then
  stage_dir=""
  [ "$hints" = stages ] && stage_dir=$stages
  SYNTH_STAGES=$stage_dir SYNTH_FILELIST=$file_list $PNR_SYNTH_RUN "$unit_dir/synth" "$unit" \
    > "$unit_dir/synth.out" 2>&1 || fail "synthesis"
fi
[ -s "$netlist" ] || fail "no netlist"

# layout from the netlist, with synthesis kept out of the flow's make
layout_rc=0
if [ "$keep_layout" = 0 ]; then
  cp "$netlist" "$results/1_2_yosys.v"
  sdc_file=$(flow_value SDC_FILE)
  cp "$sdc_file" "$results/1_2_yosys.sdc"
  flow_make -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish \
    > "$unit_dir/layout.log" 2>&1
  layout_rc=$?
fi

# router violations as the route step left them
route_drc=$(sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p' "$logs/5_2_route.log" 2>/dev/null | tail -n 1)
[ "$layout_rc" -eq 0 ] || fail "layout, ${route_drc:-no} router violations"
[ -s "$results/6_final.odb" ] && [ -s "$results/6_final.spef" ] || fail "no final layout"
[ -n "$route_drc" ] || fail "no violation count in the route log"

# wiring and rule checks of the final layout
PNR_RESULTS="$results" PNR_DRC_REPORT="$unit_dir/final_drc.rpt" \
  $PNR_EXE -exit -no_init -threads "$PNR_CORES" tools/pnr_checks.tcl > "$unit_dir/checks.log" 2>&1 ||
  fail "wiring and rule checks"
opens=$(sed -n 's/^PNR-OPENS //p' "$unit_dir/checks.log")
final_drc=$(sed -n 's/.*check_drc: \([0-9]*\) violations.*/\1/p' "$unit_dir/checks.log")
[ -n "$opens" ] && [ -n "$final_drc" ] || fail "no wiring or rule check"

# the layer blockages of the final database must all be in the final DEF
obstructions=$(sed -n 's/^PNR-OBSTRUCTIONS //p' "$unit_dir/checks.log")
def_blockages=$(awk '/^BLOCKAGES / { inside = 1; next } /^END BLOCKAGES/ { inside = 0 }
  inside && /- LAYER / { count++ } END { print count + 0 }' "$results/6_final.def")
[ -n "$obstructions" ] || fail "no blockage count"
[ "$def_blockages" -eq "$obstructions" ] ||
  fail "6_final.def holds $def_blockages of the $obstructions layer blockages"

# timing at each corner alone, on the extracted wires
declare -A wns tns hold_wns hold_tns limits
for corner in WC BC; do
  log=$unit_dir/timing_$corner.log
  CORNER=$corner PNR_LIBS="$(flow_value ${corner}_LIB_FILES)" PNR_RESULTS="$results" \
    PLATFORM_DIR="$FLOW_HOME/platforms/asap7" \
    $PNR_EXE -exit -no_init -threads "$PNR_CORES" syn/pnr/signoff_timing.tcl > "$log" 2>&1 ||
    fail "timing at $corner"
  wns[$corner]=$(sed -n 's/^worst slack max //p' "$log")
  tns[$corner]=$(sed -n 's/^tns max //p' "$log")
  hold_wns[$corner]=$(sed -n 's/^worst slack min //p' "$log")
  hold_tns[$corner]=$(sed -n 's/^tns min //p' "$log")
  for value in "${wns[$corner]}" "${tns[$corner]}" "${hold_wns[$corner]}" "${hold_tns[$corner]}"; do
    [[ "$value" =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || fail "unparsed timing at $corner"
  done
  limits[$corner]=$(sed -n 's/^limit violations slew \([0-9]*\) capacitance \([0-9]*\) fanout \([0-9]*\)$/\1\/\2\/\3/p' "$log")
  [ -n "${limits[$corner]}" ] || fail "no slew, capacitance and fanout check at $corner"
  if grep -q 'unconstrained\|combinational loop' "$log"; then
    fail "unconstrained endpoints or loops at $corner"
  fi
done

# hold buffers of every repair
hold_buffers=$(cat "$logs"/4_1_cts.log "$logs"/5_1_grt.log "$logs"/5_2_route.log 2>/dev/null |
  sed -n 's/.*Inserted \([0-9]*\) hold buffers.*/\1/p' | awk '{ n += $1 } END { print n + 0 }')

# cells and area without fillers and taps
read -r cells area macros < <(python3 - "$logs/6_report.json" <<'EOF'
import json
import sys
m = json.load(open(sys.argv[1]))
key = "finish__design__instance__"
cells = m[key + "count__stdcell"] - m.get(key + "count__class:tap_cell", 0)
area = m[key + "area__stdcell"] + m[key + "area__macros"]
print(cells, round(area, 1), m[key + "count__macros"])
EOF
) || fail "no metrics"

# equivalence of the routed netlist with the RTL
eq_dir=$unit_dir/eq
mkdir -p "$eq_dir/in"
lib_args=()
lib_list=""
for lib in $(flow_value WC_LIB_FILES); do
  lib_args+=(--lib "$lib")
  lib_list="$lib_list, '$lib'"
done
$PNR_REF_CMD --top "$unit" "${lib_args[@]}" -D IPR_MACROS -f "$file_list" \
  -o "$eq_dir/in/ref.v" --findings "$eq_dir/in/ref.findings" > "$eq_dir/ref.log" 2>&1 ||
  fail "reference"
reset_line=""
reset=$(flow_value EQUIVALENCE_RESET)
[ -n "$reset" ] && reset_line="reset: {$reset}
reset_cycles: $(flow_value EQUIVALENCE_RESET_CYCLES)"
cp "$results/6_final.v" "$eq_dir/in/net.v"
hints_line=""
if [ "$hints" = stages ]; then
  [ -s "$stages/hints.lec" ] || fail "no synthesis stages"
  rm -rf "$eq_dir/in/stages"
  cp -r "$stages" "$eq_dir/in/stages"
  hints_line="hints: ['in/stages']"
fi
wall=${PNR_EQ_WALL:-$(flow_value EQUIVALENCE_WALL)}
cat > "$eq_dir/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list#, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
$reset_line
$hints_line
report_json: 'eq.json'
log_file: 'eq.log'
threads: $PNR_CORES
budget_wall_s: ${wall:-3600}
EOF
(cd "$eq_dir" && $EQ_CMD --config job.yaml > eq.out 2>&1)
eq_rc=$?
equivalence=fail
[ "$eq_rc" -eq 0 ] && equivalence=pass

status=PASS
[ "$route_drc" -eq 0 ] && [ "$final_drc" -eq 0 ] && [ "$opens" -eq 0 ] || status=FAILED
[ "$equivalence" = pass ] || status=FAILED
for corner in WC BC; do
  awk -v s="${wns[$corner]}" -v h="${hold_wns[$corner]}" 'BEGIN { exit !(s < 0 || h < 0) }' &&
    status=FAILED
  [ "${limits[$corner]}" = 0/0/0 ] || status=FAILED
done

printf 'PNR-RESULT %s %s drc %s/%s opens %s WC %s %s %s %s BC %s %s %s %s limits %s %s cells %s macros %s area %s hold buffers %s blockages %s eq %s(%s)\n' \
  "$unit" "$status" "$route_drc" "$final_drc" "$opens" \
  "${wns[WC]}" "${tns[WC]}" "${hold_wns[WC]}" "${hold_tns[WC]}" \
  "${wns[BC]}" "${tns[BC]}" "${hold_wns[BC]}" "${hold_tns[BC]}" \
  "${limits[WC]}" "${limits[BC]}" \
  "$cells" "$macros" "$area" "$hold_buffers" "$obstructions" "$equivalence" "$eq_rc"
[ "$status" = PASS ]
