#!/bin/bash
# Usage: syn/pnr/pnr.sh <build dir> [<block>...]
# PNR_SYNTH names the output of make synth LAYOUT=1, which holds the port
# budgets of every block and the list of blocks. With no block named, every
# block of both builds is laid out, the largest first.
set -eu

build=$1
shift
root=$(pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
min_free=${PNR_MIN_FREE_GB:-6}
wait_min=${PNR_WAIT_MIN:-120}
jobs=${PNR_JOBS:-1}
cores=${PNR_CORES:-$(( $(nproc) / jobs ))}
synth=$(realpath -m "${PNR_SYNTH:-build/synth/layout}")
status=0

# UNIT TABLE
python3 syn/pnr/units.py "$root" "$build/units.mk"

# BLOCKS
# Every block that make synth LAYOUT=1 lists (design.blocks), u_coh from the
# coherent build, with its cells in that synthesis. With no block named, all
# of them are laid out, the largest first.
python3 - "$synth" "$build/units.mk" > "$build/blocks.txt" <<'PY'
import json, re, sys
synth, table = sys.argv[1:]
modules = dict(re.findall(r"^gsl_module_(\S+) := (\S+)$", open(table).read(), re.M))
blocks = {}
units = {}
for build in ("mem", "coh"):
    for block in open(f"{synth}/{build}/design.blocks").read().split():
        if build == "mem" or block == "u_coh":
            blocks[block] = build
    # A unit inside a generate block (g_coh.u_coh) goes by its own name
    for unit in open(f"{synth}/{build}/design.units").read().split():
        units[build, unit.split(".")[-1]] = unit
def own(block):
    # Yosys's statistics give a cut child's module with its own cells and the
    # unit with all of them, so a unit's children are taken off
    build = blocks[block]
    stat = json.load(open(f"{synth}/{build}/{units[build, block.split('.')[0]]}.stat.json"))
    if "." in block:
        # A second cut child of one module has the child's name added
        name = "\\" + modules[block]
        stats = stat["modules"]
        return stats.get(f"{name}_{block.rsplit('.', 1)[1]}", stats[name])["num_cells"]
    return stat["design"]["num_cells"] - sum(own(b) for b in blocks if b.startswith(block + "."))
for block in sorted(blocks, key=own, reverse=True):
    print(block, own(block))
PY
if [ $# -eq 0 ]; then
  set -- $(awk '{ print $1 }' "$build/blocks.txt")
fi

# MEMORY
# Each block reserves an estimate of its peak memory, 1 GB and 0.3 GB for
# every 1,000 cells, from the detailed routing of gsl_atomic (7.7 GB for
# 24,300 cells on four threads). A block starts when its reservation fits in
# the memory that the running blocks leave, or when it would run alone.
total_gb=$(free -g | awk '/^Mem:/ { print $2 }')
declare -A need=()
for unit in "$@"; do
  cells=$(awk -v unit="$unit" '$1 == unit { print $2 }' "$build/blocks.txt")
  need[$unit]=$(( 1 + 3 * ${cells:-0} / 10000 ))
done

# FINAL REPORT HOOK
# ORFS reports only the worst slack over all corners, so its final report
# step sources this file to write each corner's worst setup and hold slack
# and whether every net is routed.
cat > "$build/final.tcl" <<'TCL'
set file [open $::env(REPORTS_DIR)/6_checks.txt w]
foreach scene $::env(CORNERS) {
  puts $file "$scene [sta::worst_slack -scene $scene -max] [sta::worst_slack -scene $scene -min]"
}
puts $file "routed [design_is_routed -verbose]"
close $file
TCL

run_unit() {
  unit=$1
  summary="$build/$unit.summary"
  : > "$summary"

  # PORT BUDGETS
  budget=$synth/$( [ "$unit" = u_coh ] && echo coh || echo mem )/budget/$unit.sdc
  if [ ! -f "$budget" ]; then
    echo "$unit not started: no port budgets in $budget, run make synth LAYOUT=1" >&2
    echo "$unit not started, no port budgets" >> "$summary"
    return 1
  fi

  # MEMORY
  # A block waits for PNR_MIN_FREE_GB of available memory while the blocks
  # beside it run, for at most PNR_WAIT_MIN minutes.
  waited=0
  free_gb=$(free -g | awk '/^Mem:/ { print $7 }')
  while [ "$free_gb" -lt "$min_free" ] && [ "$waited" -lt "$(( wait_min * 60 ))" ]; do
    sleep 30
    waited=$(( waited + 30 ))
    free_gb=$(free -g | awk '/^Mem:/ { print $7 }')
  done
  if [ "$free_gb" -lt "$min_free" ]; then
    echo "$unit not started: $free_gb GB available, $min_free GB needed" >&2
    echo "$unit not started, $free_gb GB available" >> "$summary"
    return 1
  fi

  # LAYOUT
  # Each unit starts from synthesis, so the run time and peak memory are whole.
  for kind in logs results reports objects; do
    rm -rf "$build/$kind/asap7/$unit"
  done
  if ! /usr/bin/time -v -o "$build/$unit.time" \
    env GSL_BUDGET="$budget" make -f "$FLOW_HOME/Makefile" NUM_CORES="$cores" DESIGN_CONFIG="$root/syn/pnr/config.mk" GSL_UNIT="$unit" GSL_SYNTH="$synth" \
    WORK_HOME="$build" POST_FINAL_REPORT_TCL="$build/final.tcl" finish > "$build/$unit.log" 2>&1; then
    echo "layout of $unit failed, see $build/$unit.log" >&2
    echo "$unit flow failed" >> "$summary"
    return 1
  fi

  # CHECKS
  if ! python3 - "$build" "$unit" >> "$summary" <<'PY'
import json, re, sys
build, unit = sys.argv[1:]
logs = f"{build}/logs/asap7/{unit}/base"
route = json.load(open(f"{logs}/5_2_route.json"))
final = json.load(open(f"{logs}/6_report.json"))
corners = {}
routed = False
for line in open(f"{build}/reports/asap7/{unit}/base/6_checks.txt"):
    fields = line.split()
    if fields[0] == "routed":
        routed = fields[1] == "1"
    else:
        corners[fields[0]] = (float(fields[1]), float(fields[2]))
times = open(f"{build}/{unit}.time").read()
seconds = sum(float(x) * 60 ** i for i, x in enumerate(reversed(
    re.search(r"Elapsed \(wall clock\) time.*: (\S+)", times).group(1).split(":"))))
peak = int(re.search(r"Maximum resident set size \(kbytes\): (\d+)", times).group(1)) / 2**20
drc = route["detailedroute__route__drc_errors"]
passed = drc == 0 and routed and set(corners) == {"WC", "BC"} and \
    min(min(pair) for pair in corners.values()) >= 0
print(f"{unit:<22} {final['finish__design__instance__count']:>8} "
      f"{final['finish__design__instance__area']:>9.0f} "
      f"{corners['WC'][0]:>8.1f} {corners['WC'][1]:>8.1f} "
      f"{corners['BC'][0]:>8.1f} {corners['BC'][1]:>8.1f} "
      f"{drc:>4} {'yes' if routed else 'no':>6} {seconds / 60:>6.0f} {peak:>7.1f} {'pass' if passed else 'FAIL'}")
sys.exit(0 if passed else 1)
PY
  then
    echo "$unit checks not met or a report is missing" >> "$summary"
    return 1
  fi
}


# UNITS
# Up to PNR_JOBS blocks run side by side, each on its share of the cores.
declare -A reserved=()
finish_any() {
  local pid
  for pid in "${!reserved[@]}"; do
    if ! kill -0 "$pid" 2> /dev/null; then
      wait "$pid" || status=1
      unset "reserved[$pid]"
    fi
  done
}
in_use() {
  local pid sum=0
  for pid in "${!reserved[@]}"; do
    sum=$(( sum + reserved[$pid] ))
  done
  echo $sum
}
for unit in "$@"; do
  while :; do
    finish_any
    running=${#reserved[@]}
    if [ "$running" -eq 0 ] || { [ "$running" -lt "$jobs" ] &&
      [ $(( $(in_use) + need[$unit] )) -le "$total_gb" ]; }; then
      break
    fi
    sleep 30
  done
  run_unit "$unit" &
  reserved[$!]=${need[$unit]}
  sleep 60
done
while [ ${#reserved[@]} -gt 0 ]; do
  finish_any
  sleep 30
done

# SUMMARY
# One line for every unit laid out in this folder, from its latest run.
printf '%-22s %8s %9s %8s %8s %8s %8s %4s %6s %6s %7s %s\n' unit cells area_um2 \
  wc_setup wc_hold bc_setup bc_hold drc routed min peak_gb result > "$build/summary.txt"
cat "$build"/*.summary >> "$build/summary.txt"

cat "$build/summary.txt"
exit $status
