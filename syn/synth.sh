#!/usr/bin/env bash
# Synthesis of one build a module at a time, and setup timing of the linked netlist
set -euo pipefail
cd "$(dirname "$0")/.."

: "${FLOW_HOME:?FLOW_HOME is not set, so the ASAP7 Liberty files cannot be found}"
BUILD=$(realpath -m "${BUILD:-build/synth}")
FILELIST=${FILELIST:-mtp_dfe}
TIMING=${TIMING:-1}
TIMING_ONLY=${TIMING_ONLY:-0}
ONLY=${ONLY:-}
JOBS=${JOBS:-1}
PERIOD_PS=2713
LIB_DIR=$FLOW_HOME/platforms/asap7/lib/NLDM
PYTHON=${PYTHON:-python3}
export TMPDIR=/tmp

SHARED_UNITS=(mtp_cfg mtp_obs mtp_cap mtp_dma mtp_align mtp_adapt mtp_coef)
CHAIN_UNITS=(mtp_duc mtp_cfr mtp_dpd mtp_out)
MODULES=(mtp_dfe mtp_chain mtp_cfg mtp_obs mtp_cap mtp_dma mtp_out mtp_coef mtp_align mtp_adapt
  mtp_duc mtp_cfr mtp_dpd)
# Large repeated submodules, inner ones first. The smaller ones (floating-point units,
# magnitude, reciprocal, CFR peak engine) stay flattened, because as parts they cost far
# more slack or area than the synthesis time they saved.
PART_TYPES=(mtp_cfr_generator mtp_duc_fir mtp_duc_carrier mtp_align_lane mtp_adapt_gram_lane
  mtp_dpd_branch)
MACROS=(fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64)
DONT_USE=('*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*')

started=$(date +%s)
out=$BUILD/$FILELIST
cache=$BUILD/modules
mkdir -p "$BUILD/lib" "$cache" "$out"
rm -f "$out"/{sta.tcl,sta.log,summary.txt}
if [[ $TIMING_ONLY == 1 ]]; then
  [[ -f $out/netlist.v && -f $out/modules.txt ]] || {
    echo "no netlist of $FILELIST to time in $out"
    exit 1
  }
else
  rm -rf "$out"/{split,netlist.v,modules.txt}
  mkdir -p "$out/split"
fi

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
lib_args="" dont_use="" macro_args="" macro_files=""
for file in "${cell_libs[@]}"; do lib_args+=" -liberty $file"; done
for file in "${DONT_USE[@]}"; do dont_use+=" -dont_use $file"; done
for macro in "${MACROS[@]}"; do
  macro_args+=" -liberty $LIB_DIR/$macro.lib"
  macro_files+=" $LIB_DIR/$macro.lib"
done

# One synthesis per distinct module. A module is looked up by a key made of its
# elaborated RTLIL, its source files and this recipe, so the builds share what they
# have in common and a run after an RTL change synthesizes only the modules it touched.
recipe="synth -flatten -booth -noabc; dfflibmap; abc_speed -D $PERIOD_PS;$dont_use"

synthesize() {
  local module=$1 dir=$2 work=$2.tmp
  rm -rf "$work"
  mkdir -p "$work"
  printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' >"$work/abc.constr"
  {
    for macro in "${MACROS[@]}"; do echo "read_liberty -lib $LIB_DIR/$macro.lib"; done
    echo "read_rtlil $out/split/$module.il"
    echo "hierarchy -top $module"
    echo "synth -top $module -flatten -booth -noabc"
    echo "opt_clean"
    echo "rename -wire -suffix _reg t:\$_*DFF*"
    echo "dfflibmap -liberty ${seq_lib[0]}$dont_use"
    echo "abc -script $FLOW_HOME/scripts/abc_speed.script -D $PERIOD_PS -constr $work/abc.constr$lib_args$dont_use"
    echo "opt_clean"
    echo "hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L"
    echo "setundef -zero"
    echo "tee -q -o $work/stat.json stat -json$lib_args$macro_args"
    echo "write_verilog -noattr -noexpr $work/netlist.v"
  } >"$work/synth.ys"
  local begin=$SECONDS
  if ! yosys -q -l "$work/synth.log" -s "$work/synth.ys" >/dev/null 2>&1; then
    echo "synthesis of $module failed, see $work/synth.log"
    return 1
  fi
  echo $((SECONDS - begin)) >"$work/seconds"
  mv "$work" "$dir"
}

synthesize_build() {
  # Cut the build into its units, one chain and the top level
  echo "elaboration of $FILELIST"
  if ! FILELIST=$FILELIST SPLIT_DIR=$out/split SHARED_UNITS="${SHARED_UNITS[*]}" \
    CHAIN_UNITS="${CHAIN_UNITS[*]}" PART_TYPES="${PART_TYPES[*]}" MACRO_LIBS="${macro_files# }" PYTHON=$PYTHON \
    yosys -q -l "$out/split.log" -c syn/synth_split.tcl >/dev/null 2>&1; then
    echo "elaboration failed, see $out/split.log"
    return 1
  fi

  local pending=() parts=()
  mapfile -t parts <"$out/split/parts.txt"
  : >"$out/modules.txt"
  for module in "${parts[@]}" "${MODULES[@]}"; do
    key=$("$PYTHON" syn/rtlil_key.py "$out/split/$module.il" "$recipe") || return 1
    dir=$cache/$module-$key
    if [[ -n $ONLY && " $ONLY " != *" $module "* ]]; then
      [[ -f $dir/netlist.v ]] || continue
    elif [[ -f $dir/netlist.v ]]; then
      echo "$module: netlist $key reused"
    else
      pending+=("$(stat -c %s "$out/split/$module.il") $module $dir")
    fi
    echo "$module $dir" >>"$out/modules.txt"
  done

  # Missing modules, largest first, up to JOBS yosys runs at once
  local queue=() running
  [[ ${#pending[@]} -eq 0 ]] || mapfile -t queue < <(printf '%s\n' "${pending[@]}" | sort -rn)
  for entry in "${queue[@]}"; do
    read -r _ module dir <<<"$entry"
    while running=$(jobs -rp | wc -l) && ((running >= JOBS)); do
      wait -n || true
    done
    echo "$module: synthesis $(basename "$dir")"
    { synthesize "$module" "$dir" && echo "$module: $(cat "$dir/seconds") s"; } &
  done
  wait || true
  for entry in "${queue[@]}"; do
    read -r _ module dir <<<"$entry"
    [[ -f $dir/netlist.v ]] || return 1
  done

  if [[ -n $ONLY ]]; then
    echo "modules synthesized: $ONLY"
    return 0
  fi

  # One netlist of the build, every module once
  while read -r module dir; do cat "$dir/netlist.v"; done <"$out/modules.txt" >"$out/netlist.v.tmp"
  mv "$out/netlist.v.tmp" "$out/netlist.v"
  echo "netlist of $FILELIST: $out/netlist.v"
}

if [[ $TIMING_ONLY != 1 ]]; then
  synthesize_build || exit 1
  [[ -z $ONLY ]] || exit 0
fi

# Setup timing
# Resets are unbuffered before placement, so only data pins are timed and the
# recovery and removal checks of the asynchronous reset pins are left to layout.
# The reset nets are listed on their own with their fanout, as they are not timed here.
# Ports carry no input or output delay, so the paths timed are those between
# registers and macros, within a unit and between units.
if [[ $TIMING == 1 ]]; then
  {
    for file in "${cell_libs[@]}"; do echo "read_liberty $file"; done
    for macro in "${MACROS[@]}"; do echo "read_liberty $LIB_DIR/$macro.lib"; done
    echo "read_verilog $out/netlist.v"
    echo "link_design mtp_dfe"
    echo "set sta_recovery_removal_checks_enabled 0"
    echo "create_clock -name clk -period $PERIOD_PS [get_ports clk]"
    echo "check_setup -verbose"
    cat <<'EOF'
puts "== reset nets"
set reset_pins 0
foreach pin [get_fanout -from [get_ports rst_n] -flat -pin_levels 1 -trace_arcs all] {
  if {[get_property $pin lib_pin_name] in {RESETN SETN}} {
    incr reset_pins
  }
}
puts "reset net rst_n rst_n reset_pins $reset_pins other_pins 0 units top"
set reset_flops [get_cells -quiet {u_rst_sync.* u_rst_tree.*}]
if {[llength $reset_flops] == 0} {
  puts "Error: no reset flop found"
}
foreach flop $reset_flops {
  set frontier [get_pins -of_objects $flop -filter "direction == output"]
  while {[llength $frontier] > 0} {
    set driver [lindex $frontier 0]
    set frontier [lrange $frontier 1 end]
    set reset_pins 0
    set other_pins 0
    set buffers 0
    set units {}
    foreach pin [get_fanout -from $driver -flat -pin_levels 1 -trace_arcs all] {
      if {[get_full_name $pin] == [get_full_name $driver]} {
        continue
      }
      set cell [get_cells -of_objects $pin]
      if {[regexp {^(INV|BUF)} [get_property $cell ref_name]]} {
        lappend frontier [get_pins -of_objects $cell -filter "direction == output"]
        incr buffers
        continue
      }
      if {[get_property $pin lib_pin_name] in {RESETN SETN}} {
        incr reset_pins
      } else {
        incr other_pins
      }
      set path [split [get_full_name $pin] /]
      set unit [expr {[llength $path] > 2 ? [lindex $path 0] : "top"}]
      if {[lsearch -exact $units $unit] < 0} {
        lappend units $unit
      }
    }
    if {$buffers == 0 || $reset_pins + $other_pins > 0} {
      set units [expr {[llength $units] > 0 ? [join $units ,] : "none"}]
      puts "reset net [get_full_name $flop] [get_full_name $driver] reset_pins $reset_pins other_pins $other_pins units $units"
    }
  }
}
EOF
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
    echo "timing could not link the netlist or find the reset flops, see $out/sta.log"
    exit 1
  fi
fi

echo "run time $(($(date +%s) - started)) s"
"$PYTHON" syn/synth_summary.py "$out" | tee "$out/summary.txt"
