#!/bin/sh
# One eqcheck job: a netlist against the RTL reference of its top
#
# tools/equiv.sh NAME TOP NETLIST STAGES WORK [gatesyn source options...]
#
# STAGES is the folder of synthesize -stages for the netlist, or - for none.
# Prints "equiv NAME: proved|failed|undecided|error (...)" and exits 0 only
# when eqcheck proved the netlist equal.

set -u
name=$1
top=$2
netlist=$3
stages=$4
work=$5
shift 5

: "${EQCHECK:=eqcheck}"
: "${GATESYN:=gatesyn}"
: "${EQ_WALL:=3600}"
: "${EQ_THREADS:=3}"
: "${EQ_RSS_GB:=6}"
: "${EQ_BLACKBOXES:=}"

verdict() {
  echo "equiv $name: $1"
  exit "$2"
}

[ -f "$netlist" ] || verdict "error (no netlist at $netlist)" 1

# eqcheck refuses inputs in its own folder and any path through a link, so
# the inputs are copied one folder below the real work folder
rm -rf "$work"
mkdir -p "$work/in" || verdict "error (cannot make $work)" 1
work=$(cd "$work" && pwd -P)
# A module kept as a box is taken out of the netlist, where the unit keeps
# its submodules, and the reference's box stands for it on both sides
if [ -n "$EQ_BLACKBOXES" ]; then
  awk -v boxes="$EQ_BLACKBOXES" '
    BEGIN { count = split(boxes, list, " "); for (i = 1; i <= count; i++) box[list[i]] = 1 }
    /^module / { name = $2; sub(/[ (;].*/, "", name); skip = (name in box) }
    !skip { print }
    /^endmodule/ { skip = 0 }
  ' "$netlist" >"$work/in/net.v" || verdict "error (cannot copy the netlist)" 1
else
  cp "$netlist" "$work/in/net.v" || verdict "error (cannot copy the netlist)" 1
fi
hints=""
if [ "$stages" != - ]; then
  [ -d "$stages" ] || verdict "error (no stages folder at $stages)" 1
  cp -r "$stages" "$work/in/stages" || verdict "error (cannot copy the stages)" 1
  hints="hints: ['in/stages']"
fi

# Libraries: the slow corner used in synthesis, then the macros that the
# layout size places
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs="$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
$(ls "$lib_dir"/fakeram7_*.lib "$lib_dir"/fakeregfile_*.lib | sort)"
lib_flags=""
lib_list=""
for lib in $libs; do
  lib_flags="$lib_flags --lib $lib"
  lib_list="$lib_list${lib_list:+, }'$lib'"
done
box_flags=""
for box in $EQ_BLACKBOXES; do box_flags="$box_flags --blackbox $box"; done

# Reference
# shellcheck disable=SC2086
if ! $GATESYN ref --top "$top" --threads "$EQ_THREADS" $lib_flags $box_flags "$@" \
  -o "$work/in/ref.v" --findings "$work/in/ref.findings" >"$work/ref.log" 2>&1; then
  tail -n 20 "$work/ref.log"
  verdict "error (the reference was not written, see $work/ref.log)" 1
fi
[ -f "$work/in/ref.v.boxes" ] || : >"$work/in/ref.v.boxes"

# Filler, tap and decap cells carry no logic and have no library model
ignored=""
if [ -n "${EQ_IGNORED_CELLS:-}" ]; then
  for cell in $EQ_IGNORED_CELLS; do ignored="$ignored${ignored:+, }'$cell'"; done
  ignored="ignored_cells: [$ignored]"
fi

# Reads of the RAM tile rows past the last row, and a few index reads past
# the end of small tables, are x in the reference (see ref.findings), so an
# x of the reference may take any value. Both sides are compared after
# rst_n has been low for four clocks, because the reset opens every clock
# gate at once and a gated register needs the second edge to see it.
# Without a named reset eqcheck finds no relation between the registers.
cat >"$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: ${EQ_GOLDEN_X:-dont_care}
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: ${EQ_RESET_CYCLES:-4}
$hints
$ignored
budget_wall_s: $EQ_WALL
budget_rss_gb: $EQ_RSS_GB
threads: $EQ_THREADS
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

start=$(date +%s)
(cd "$work" && $EQCHECK --config job.yaml >run.log 2>&1)
rc=$?
seconds=$(( $(date +%s) - start ))
tail -n 5 "$work/run.log"
case $rc in
  0) verdict "proved ($seconds s)" 0 ;;
  1) verdict "failed, not equivalent ($seconds s, see $work/run.log)" 1 ;;
  2) verdict "undecided, no answer ($seconds s of $EQ_WALL, see $work/run.log)" 1 ;;
  *) verdict "error, eqcheck exit $rc ($seconds s, see $work/run.log)" 1 ;;
esac
