# Yosys script that cuts one build into the modules synthesized on their own
#
# Every unit, one chain and the top level are written as RTLIL under their plain
# names, and the chain and the top keep the modules below them as blackboxes.
# Reading the whole build first gives each unit exactly the parameters it has there.

set filelist $::env(FILELIST)
set out $::env(SPLIT_DIR)
set shared_units [split $::env(SHARED_UNITS) " "]
set chain_units [split $::env(CHAIN_UNITS) " "]
set part_types [split $::env(PART_TYPES) " "]

foreach macro [split $::env(MACRO_LIBS) " "] {
  yosys read_liberty -lib $macro
}
yosys read_slang -DSYNTHESIS --keep-hierarchy -F rtl/$filelist.f --top mtp_dfe
yosys hierarchy -top mtp_dfe
yosys tee -q -o $out/modules.txt ls
set modules [lrange [split [string trim [read [open $out/modules.txt]]] "\n"] 1 end]
set modules [lmap name $modules {string trim $name}]

proc derived {modules name path} {
  set wanted "$name\$mtp_dfe.$path"
  if {[lsearch -exact $modules $wanted] < 0} {
    error "module $wanted not found in the elaborated build"
  }
  return $wanted
}

# Rename a module and the cells that instantiate it
proc rename_module {old new} {
  yosys chtype -map $old $new
  yosys rename $old $new
}

# Large repeated submodules of a unit are synthesized once and kept as instances. The
# instances of one type are grouped by the key of their RTLIL over the whole build, so a
# part that two units share is written once. The first group of a type is named after
# the type, and the others get an index. A type that contains another must come after it
# in PART_TYPES, so that the inner part is already a blackbox in its RTLIL.
proc split_parts {unit} {
  global out part_types parts part_groups
  yosys tee -q -o $out/unit_modules.txt ls
  set names [lrange [split [string trim [read [open $out/unit_modules.txt]]] "\n"] 1 end]
  yosys design -save unit
  foreach type $part_types {
    set instances [lsort -dictionary [lsearch -all -inline -glob [lmap name $names {string trim $name}] "$type\$*"]]
    if {[llength $instances] == 0} {
      continue
    }
    set assigned {}
    foreach instance $instances {
      yosys design -load unit
      yosys hierarchy -top $instance -purge_lib
      yosys rename $instance $type
      yosys write_rtlil $out/part.il

      # The modules below an instance are named after its path, so the key leaves the path out
      set path [string range $instance [string length $type] end]
      set fd [open $out/part.il]
      set text [string map [list "$path." "\$."] [read $fd]]
      close $fd
      set fd [open $out/part.il w]
      puts -nonewline $fd $text
      close $fd
      set key [exec $::env(PYTHON) syn/rtlil_key.py $out/part.il]
      if {![dict exists $part_groups $type $key]} {
        set index [expr {[dict exists $part_groups $type] ? [dict size [dict get $part_groups $type]] : 0}]
        dict set part_groups $type $key [expr {$index == 0 ? $type : "${type}_$index"}]
      }
      lappend assigned $instance [dict get $part_groups $type $key]
    }
    file delete $out/part.il
    yosys design -load unit
    set named {}
    foreach {instance part} $assigned {
      if {[lsearch -exact $named $part] < 0} {
        rename_module $instance $part
        lappend named $part
      } else {
        yosys chtype -map $instance $part
      }
    }
    yosys hierarchy -top $unit
    yosys design -save unit
    foreach part $named {
      if {[lsearch -exact $parts $part] >= 0} {
        continue
      }
      yosys hierarchy -top $part -purge_lib
      yosys write_rtlil $out/$part.il
      yosys design -load unit
      lappend parts $part
    }
    foreach part $named {
      yosys blackbox $part
    }
    yosys hierarchy -top $unit
    yosys design -save unit
  }
}

set chain_count 0
while {[lsearch -exact $modules "mtp_chain\$mtp_dfe.g_chain\[$chain_count\].u_chain"] >= 0} {
  incr chain_count
}
if {$chain_count == 0} {
  error "no transmit chain in the elaborated build"
}
set fd [open $out/chains.txt w]
puts $fd $chain_count
close $fd

yosys design -save full

# Units, each with its own submodules
set parts {}
set part_groups {}
foreach unit $shared_units {
  yosys design -load full
  set name [derived $modules $unit u_[string range $unit 4 end]]
  yosys hierarchy -top $name
  rename_module $name $unit
  split_parts $unit
  yosys write_rtlil $out/$unit.il
}
foreach unit $chain_units {
  yosys design -load full
  set name [derived $modules $unit "g_chain\[0\].u_chain.u_[string range $unit 4 end]"]
  yosys hierarchy -top $name
  rename_module $name $unit
  split_parts $unit
  yosys write_rtlil $out/$unit.il
}
set fd [open $out/parts.txt w]
foreach part $parts {
  puts $fd $part
}
close $fd

# One chain, its units as blackboxes
yosys design -load full
set chain [derived $modules mtp_chain "g_chain\[0\].u_chain"]
yosys hierarchy -top $chain
foreach unit $chain_units {
  rename_module [derived $modules $unit "g_chain\[0\].u_chain.u_[string range $unit 4 end]"] $unit
  yosys blackbox $unit
}
yosys hierarchy -top $chain
rename_module $chain mtp_chain
yosys write_rtlil $out/mtp_chain.il

# Top level, every chain an instance of the one chain module
# The flops of the reset tree are alike, so synthesis would merge them into one flop per
# stage. They are kept apart, because each leaf must drive the reset pins of its own unit.
yosys design -load full
yosys setattr -set keep 1 mtp_rst_tree*/t:*dff*
foreach unit $shared_units {
  rename_module [derived $modules $unit u_[string range $unit 4 end]] $unit
  yosys blackbox $unit
}
rename_module $chain mtp_chain
for {set index 1} {$index < $chain_count} {incr index} {
  yosys chtype -map [derived $modules mtp_chain "g_chain\[$index\].u_chain"] mtp_chain
}
yosys blackbox mtp_chain
yosys hierarchy -top mtp_dfe
yosys write_rtlil $out/mtp_dfe.il
