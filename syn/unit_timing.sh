#!/usr/bin/env bash
# Quick per-unit synthesis and setup timing at the ASAP7 slow corner
set -euo pipefail
cd "$(dirname "$0")/.."

: "${FLOW_HOME:?FLOW_HOME is not set, so the ASAP7 Liberty files cannot be found}"
BUILD=$(realpath -m "${BUILD:-build/timing}")
JOBS=${JOBS:-2}
PERIOD_PS=2713
LIB_DIR=$FLOW_HOME/platforms/asap7/lib/NLDM
export TMPDIR=/tmp

ALL_TOPS=(mtp_duc mtp_cfr mtp_dpd_hb mtp_dpd_branch mtp_dpd mtp_out mtp_cfg mtp_obs
  mtp_cap mtp_dma mtp_mag mtp_recip mtp_align mtp_adapt mtp_coef)
PACKAGES=(pkg/mtp_pkg.sv pkg/mtp_coef_pkg.sv cfg/mtp_cfg_reg_pkg.sv dpd/mtp_dpd_pkg.sv
  align/mtp_align_pkg.sv)
MACROS=(fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64)
DONT_USE=('*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*')

unit_filelist() {
  case $1 in
    mtp_dpd*) echo dpd/dpd.f ;;
    mtp_mag | mtp_recip) ;;
    mtp_*) echo "${1#mtp_}/${1#mtp_}.f" ;;
  esac
}

# Slow-corner RVT cell libraries, unpacked once
prepare_libs() {
  mkdir -p "$BUILD/lib"
  local file name
  for file in "$LIB_DIR"/asap7sc7p5t_{AO,OA,SIMPLE}_RVT_SS_nldm_211120.lib.gz \
    "$LIB_DIR"/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    "$LIB_DIR"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib; do
    name=$(basename "$file" .gz)
    [[ ! -f $BUILD/lib/$name ]] || continue
    if [[ $file == *.gz ]]; then zcat "$file"; else cat "$file"; fi >"$BUILD/lib/$name.tmp"
    mv "$BUILD/lib/$name.tmp" "$BUILD/lib/$name"
  done
}

run_unit() {
  local top=$1 out=$BUILD/$1
  mkdir -p "$out"
  rm -f "$out"/{netlist.v,summary.txt,sta.log,synth.log}

  local sources=() file list
  sources+=("${PACKAGES[@]/#/rtl/}")
  while read -r file; do sources+=("rtl/$file"); done <rtl/common/common.f
  list=$(unit_filelist "$top")
  if [[ -n $list ]]; then
    while read -r file; do
      [[ -z $file || " ${PACKAGES[*]} " == *" $file "* ]] || sources+=("rtl/$file")
    done <"rtl/$list"
  fi

  local cell_libs=("$BUILD"/lib/*.lib) seq_lib=("$BUILD"/lib/asap7sc7p5t_SEQ_RVT_SS_*.lib)
  local lib_args="" dont_use="" macro
  for file in "${cell_libs[@]}"; do lib_args+=" -liberty $file"; done
  for file in "${DONT_USE[@]}"; do dont_use+=" -dont_use $file"; done

  # Driver and load as the flow sets them for abc's buffering and sizing
  printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' >"$out/abc.constr"

  local script=$out/synth.ys
  {
    for macro in "${MACROS[@]}"; do echo "read_liberty -lib $LIB_DIR/$macro.lib"; done
    echo "read_slang -DSYNTHESIS --top $top ${sources[*]}"
    echo "hierarchy -check -top $top"
    echo "synth -top $top -flatten -booth -noabc"
    echo "opt_clean"
    # Flops named after their registers, so the path reports are readable
    echo "rename -wire -suffix _reg t:\$_*DFF*"
    echo "dfflibmap -liberty ${seq_lib[0]}$dont_use"
    echo "abc -script $FLOW_HOME/scripts/abc_speed.script -D $PERIOD_PS -constr $out/abc.constr$lib_args$dont_use"
    echo "opt_clean"
    echo "hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L"
    echo "setundef -zero"
    echo "stat$lib_args"
    echo "write_verilog -noattr -noexpr $out/netlist.v"
  } >"$script"

  if ! yosys -q -l "$out/synth.log" -s "$script" >/dev/null 2>&1; then
    echo "$top ERROR synthesis_failed - -" >"$out/summary.txt"
    return 0
  fi

  {
    for file in "${cell_libs[@]}"; do echo "read_liberty $file"; done
    for macro in "${MACROS[@]}"; do echo "read_liberty $LIB_DIR/$macro.lib"; done
    echo "read_verilog $out/netlist.v"
    echo "link_design $top"
    # Resets are unbuffered before placement, so only data pins are timed
    echo "set sta_recovery_removal_checks_enabled 0"
    echo "create_clock -name clk -period $PERIOD_PS [get_ports clk]"
    echo "check_setup -verbose"
    echo "report_checks -path_delay max -format full -fields {fanout} -digits 1"
    echo "report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end"
    echo "report_tns -digits 1"
    echo "report_wns -digits 1"
  } >"$out/sta.tcl"

  if ! sta -no_init -no_splash -exit "$out/sta.tcl" >"$out/sta.log" 2>&1; then
    echo "$top ERROR sta_failed - -" >"$out/summary.txt"
    return 0
  fi

  # An unlinked cell would silently cut paths
  if grep -Eq '^Error|not found' "$out/sta.log"; then
    echo "$top ERROR sta_link - -" >"$out/summary.txt"
    return 0
  fi

  local slack start end
  slack=$(awk '/slack \((MET|VIOLATED)\)/ {print $1; exit}' "$out/sta.log")
  start=$(awk '/^Startpoint:/ {print $2; exit}' "$out/sta.log")
  end=$(awk '/^Endpoint:/ {print $2; exit}' "$out/sta.log")
  if [[ -z $slack || -z $start || -z $end ]]; then
    echo "$top ERROR no_timed_path - -" >"$out/summary.txt"
  elif awk -v s="$slack" 'BEGIN {exit !(s < 0)}'; then
    echo "$top VIOLATED $slack $start $end" >"$out/summary.txt"
  else
    echo "$top MET $slack $start $end" >"$out/summary.txt"
  fi
}

# Units named on the command line, or all of them
tops=("$@")
[[ ${#tops[@]} -gt 0 ]] || tops=("${ALL_TOPS[@]}")

prepare_libs
for top in "${tops[@]}"; do
  run_unit "$top" &
  while (($(jobs -rp | wc -l) >= JOBS)); do wait -n || true; done
done
wait

# Summary, failing on a violation or on a unit that could not be measured
status=0
echo "Worst register-to-register setup path at $PERIOD_PS ps (pre-layout, no wire load)"
printf '%-16s %-9s %10s  %s -> %s\n' unit result slack_ps startpoint endpoint
for top in "${tops[@]}"; do
  if [[ ! -f $BUILD/$top/summary.txt ]]; then
    echo "$top ERROR not_run - -" >"$BUILD/$top/summary.txt"
  fi
  read -r name result slack start end <"$BUILD/$top/summary.txt"
  printf '%-16s %-9s %10s  %s -> %s\n' "$name" "$result" "$slack" "$start" "$end"
  [[ $result == MET ]] || status=1
done
exit $status
