#!/usr/bin/env bash
# Whole-design synthesis and setup timing at the ASAP7 slow corner
set -euo pipefail
cd "$(dirname "$0")/.."

: "${FLOW_HOME:?FLOW_HOME is not set, so the ASAP7 Liberty files cannot be found}"
BUILD=$(realpath -m "${BUILD:-build/synth}")
FILELIST=${FILELIST:-mtp_dfe_1ch}
TIMING=${TIMING:-1}
PERIOD_PS=2713
LIB_DIR=$FLOW_HOME/platforms/asap7/lib/NLDM
export TMPDIR=/tmp

MACROS=(fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64)
DONT_USE=('*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*')
PYTHON=${PYTHON:-python3}

# Units keep their own level of hierarchy: a module named after its folder under rtl/
units=()
for dir in rtl/*/; do
  name=$(basename "$dir")
  case $name in pkg | common | top) continue ;; esac
  units+=("mtp_$name")
done

out=$BUILD/$FILELIST
mkdir -p "$BUILD/lib" "$out"
rm -f "$out"/{sta.log,summary.txt}
[[ ${TIMING_ONLY:-0} == 1 ]] || rm -f "$out"/{netlist.v,stat.json,synth.log}

# Slow-corner RVT cell libraries, unpacked once
for file in "$LIB_DIR"/asap7sc7p5t_{AO,OA,SIMPLE}_RVT_SS_nldm_211120.lib.gz \
  "$LIB_DIR"/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  "$LIB_DIR"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib; do
  name=$(basename "$file" .gz)
  [[ ! -f $BUILD/lib/$name ]] || continue
  if [[ $file == *.gz ]]; then zcat "$file"; else cat "$file"; fi >"$BUILD/lib/$name.tmp"
  mv "$BUILD/lib/$name.tmp" "$BUILD/lib/$name"
done

cell_libs=("$BUILD"/lib/*.lib)
seq_lib=("$BUILD"/lib/asap7sc7p5t_SEQ_RVT_SS_*.lib)
lib_args="" dont_use="" macro_args=""
for file in "${cell_libs[@]}"; do lib_args+=" -liberty $file"; done
for file in "${DONT_USE[@]}"; do dont_use+=" -dont_use $file"; done
for macro in "${MACROS[@]}"; do macro_args+=" -liberty $LIB_DIR/$macro.lib"; done
printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' >"$out/abc.constr"

# Synthesis
{
  for macro in "${MACROS[@]}"; do echo "read_liberty -lib $LIB_DIR/$macro.lib"; done
  echo "read_slang -DSYNTHESIS --keep-hierarchy -F rtl/$FILELIST.f --top mtp_dfe"
  echo "hierarchy -check -top mtp_dfe"
  for unit in "${units[@]}"; do
    echo "setattr -mod -set keep_hierarchy 1 $unit\$*"
  done
  echo "synth -top mtp_dfe -flatten -booth -noabc"
  echo "opt_clean"
  echo "rename -wire -suffix _reg t:\$_*DFF*"
  echo "dfflibmap -liberty ${seq_lib[0]}$dont_use"
  echo "abc -script $FLOW_HOME/scripts/abc_speed.script -D $PERIOD_PS -constr $out/abc.constr$lib_args$dont_use"
  echo "opt_clean"
  echo "hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L"
  echo "setundef -zero"
  echo "tee -q -o $out/stat.json stat -json$lib_args$macro_args"
  echo "write_verilog -noattr -noexpr $out/netlist.v"
} >"$out/synth.ys"

if [[ ${TIMING_ONLY:-0} == 1 && -f $out/netlist.v && -f $out/stat.json ]]; then
  echo "timing only, on the netlist in $out"
else
  echo "synthesis of $FILELIST in $out"
  if ! yosys -q -l "$out/synth.log" -s "$out/synth.ys" >/dev/null 2>&1; then
    echo "synthesis failed, see $out/synth.log"
    exit 1
  fi
fi

# Setup timing
# Resets are unbuffered before placement, so only data pins are timed. Ports carry
# no input or output delay, so the paths timed are those between registers and macros.
# The reset synchronizer drives every asynchronous reset pin on one unbuffered net, so its
# paths are reported on their own first and then cut from the data paths, because the
# reset tree is only built at placement.
if [[ $TIMING == 1 ]]; then
  {
    for file in "${cell_libs[@]}"; do echo "read_liberty $file"; done
    for macro in "${MACROS[@]}"; do echo "read_liberty $LIB_DIR/$macro.lib"; done
    echo "read_verilog $out/netlist.v"
    echo "link_design mtp_dfe"
    echo "set sta_recovery_removal_checks_enabled 0"
    echo "create_clock -name clk -period $PERIOD_PS [get_ports clk]"
    echo "check_setup -verbose"
    echo "puts \"== reset paths\""
    echo "report_checks -path_delay max -from [get_cells u_rst_sync.sync_q_reg] -group_path_count 20 -endpoint_path_count 1 -format full -digits 1"
    echo "set_false_path -from [get_cells u_rst_sync.sync_q_reg]"
    echo "puts \"== data paths\""
    echo "report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 -format full -digits 1"
    echo "report_tns -digits 1"
    echo "report_wns -digits 1"
  } >"$out/sta.tcl"

  echo "timing of $FILELIST"
  if ! sta -no_init -no_splash -exit "$out/sta.tcl" >"$out/sta.log" 2>&1; then
    echo "timing failed, see $out/sta.log"
    exit 1
  fi
  if grep -Eq '^Error|not found' "$out/sta.log"; then
    echo "timing could not link the netlist, see $out/sta.log"
    exit 1
  fi
fi

"$PYTHON" syn/synth_summary.py "$out" "${units[@]}" | tee "$out/summary.txt"
