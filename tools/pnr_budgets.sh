#!/usr/bin/env bash
set -u

out_dir=$1
mkdir -p "$out_dir"

# the top with every unit of the layout list as a black box, so that only
# the top's own logic is left between the units
blackboxes=()
for unit in $(sed -e 's/#.*//' syn/pnr/units.list); do
  blackboxes+=(--blackboxed-module "$unit")
done
${PNR_YOSYS:-yosys} -q -l "$out_dir/links.log" -p "read_slang -f rtl/ipr.f --top ipr_top ${blackboxes[*]}; hierarchy -top ipr_top; proc; flatten; opt_clean; write_json $out_dir/links.json" \
  > /dev/null 2>&1 || { echo "port budgets: elaboration of the top failed, see $out_dir/links.log"; exit 2; }

python3 scripts/port_budgets.py "$out_dir/links.json" syn/port_budgets.tsv syn/ipr_top.sdc syn/pnr/units.list syn/units.list \
  --list "$out_dir/connections.txt"
