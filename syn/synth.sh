#!/bin/sh
# Usage: syn/synth.sh <out dir> <layout 0|1> <jobs> <build>...
set -eu

out=$1
layout=$2
jobs=$3
shift 3

nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
rm -f "$out/done"
mkdir -p "$out/lib"

# LIBRARIES
# The standard-cell libraries are unpacked into the build folder at run time.
libs=""
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  gunzip -c "$nldm/asap7sc7p5t_$name.lib.gz" > "$out/lib/$name.lib"
  libs="$libs $out/lib/$name.lib"
done
seq_lib=$nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
libs="$libs $seq_lib"
macro_libs=$(ls "$nldm"/fakeram7_*.lib "$nldm"/fakeregfile_*.lib | tr '\n' ' ')

GSL_LAYOUT=$layout
GSL_LIBS=$libs
GSL_SEQ_LIB=$seq_lib
GSL_MACRO_LIBS=$macro_libs
GSL_PERIOD=2500
TMPDIR=/tmp
export GSL_LAYOUT GSL_LIBS GSL_SEQ_LIB GSL_MACRO_LIBS GSL_PERIOD TMPDIR

for build in "$@"; do
  case $build in
    mem) GSL_COHERENT=0 list=rtl/gsl_mem.f ;;
    coh) GSL_COHERENT=1 list=rtl/gsl_coh.f ;;
    *) echo "unknown build $build" >&2; exit 1 ;;
  esac
  GSL_SRC="$(grep -v '^+' $list | tr '\n' ' ') rtl/gsl_ram_sp_macro.v rtl/gsl_ram_1r1w_macro.v"
  export GSL_COHERENT GSL_SRC
  dir=$out/$build
  rm -rf "$dir"
  mkdir -p "$dir"

  # UNITS
  GSL_UNIT=list GSL_OUT=$dir/design yosys -q -l "$dir/list.log" -c syn/synth.tcl
  (cat "$dir/design.units"; echo top) > "$dir/jobs"

  # SYNTHESIS, one process per unit
  # Each unit writes its run time in seconds next to its netlist.
  xargs -P "$jobs" -n 1 sh -c '
    start=$(date +%s)
    GSL_UNIT=$1 GSL_OUT=$0/$1 yosys -q -l $0/$1.log -c syn/synth.tcl > /dev/null 2>&1 || {
      echo "synthesis of $1 failed, see $0/$1.log" >&2
      exit 255
    }
    echo $(($(date +%s) - start)) > $0/$1.seconds
  ' "$dir" < "$dir/jobs"

  # TIMING, whole design from the unit netlists, and the port budgets of
  # every block of make pnr (budget/<block>.sdc)
  start=$(date +%s)
  GSL_LIBS="$libs" GSL_MACRO_LIBS="$macro_libs" GSL_TOP=gsl_top \
    GSL_NETLISTS="$(sed "s#.*#$dir/&.v#" "$dir/jobs" | tr '\n' ' ')" \
    GSL_UNITS="$(cat "$dir/design.units" | tr '\n' ' ')" GSL_PATHS=10 GSL_OUT=$dir/sta \
    GSL_BLOCKS="$(cat "$dir/design.blocks" | tr '\n' ' ')" GSL_BUDGETS=$dir/budget \
    sta -no_init -exit syn/sta.tcl > "$dir/sta.log" 2>&1 || {
    echo "timing of $build failed, see $dir/sta.log" >&2
    exit 1
  }
  echo $(( $(date +%s) - start )) > "$dir/sta.seconds"
done

python3 syn/report.py "$out" "$layout" "$@"

# A finished run of both builds at the layout size is what make pnr needs
if [ "$layout" = 1 ] && [ "$*" = "mem coh" ]; then
  date > "$out/done"
fi
