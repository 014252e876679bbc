set out $::env(SPLIT_DIR)
set units $::env(SPLIT_UNITS)

set macro_args {}
foreach macro $::env(SPLIT_MACROS) {
  lappend macro_args --blackboxed-module $macro
}

# the block is read once, with the frontend arguments of the OpenROAD flow
yosys read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
  -f rtl/prim_sim_macros.f -f rtl/wk_rc.f --top wk_rc {*}$macro_args
yosys setattr -unset init
yosys hierarchy -check -top wk_rc
source syn/canonicalize.tcl
yosys hierarchy -top wk_rc

# One instance stands for every root-port copy of a unit, and the host port's
# copy is synthesized on its own, because its parameters differ.
yosys tee -q -o $out/modules.txt ls
set channel [open $out/modules.txt]
set modules [read $channel]
close $channel
set kept {}
set stand_in {}
foreach module [split [string trim $modules] "\n"] {
  set module [string trimleft [string trim $module] "\\"]
  if {![regexp {^([a-z_0-9]+)\$wk_rc\.((g_\w+\[\d+\]\.)?u_\w+)$} $module -> base path]} {
    continue
  }
  if {[lsearch -exact $units $base] < 0} {
    continue
  }
  if {[regexp {^g_\w+\[(\d+)\]} $path -> index]} {
    set name [expr {$index == 8 ? "${base}_8" : "${base}_0"}]
    set first [expr {$index == 0 || $index == 8}]
  } else {
    set name $base
    set first 1
  }
  if {$first} {
    lappend kept $module $name
  } else {
    lappend stand_in $module $name
  }
}

foreach {module name} $kept {
  yosys rename $module $name
  yosys chtype -map $module $name wk_rc
}
foreach {module name} $stand_in {
  yosys chtype -map $module $name wk_rc
}
yosys hierarchy -top wk_rc

# the Verilog writer has no form for a bitwise multiplexer
yosys bwmuxmap

# A file is replaced only when its text changes, so that the flow synthesizes
# again only the units that changed.
proc write_if_changed {path} {
  yosys write_verilog -noattr $path.new
  if {[file exists $path]} {
    set channel [open $path]
    set old [read $channel]
    close $channel
    set channel [open $path.new]
    set new [read $channel]
    close $channel
    if {$old eq $new} {
      file delete $path.new
      return
    }
  }
  file rename -force $path.new $path
}

# each unit alone, with the modules below it, listed largest first
yosys design -save block
set sizes {}
foreach {module name} $kept {
  yosys design -load block
  yosys hierarchy -top $name
  write_if_changed $out/$name.v
  lappend sizes [list $name [file size $out/$name.v]]
}
set listing [open $out/units.txt w]
foreach entry [lsort -integer -decreasing -index 1 $sizes] {
  puts $listing [lindex $entry 0]
}
close $listing

# the glue, with an empty module for every unit
yosys design -load block
foreach macro $::env(SPLIT_MACROS) {
  yosys delete =$macro
}
foreach {module name} $kept {
  yosys blackbox $name
  yosys setattr -mod -unset blackbox =$name
}
yosys hierarchy -top wk_rc
set checkpoint $out/glue.il
yosys write_rtlil $checkpoint
set names {}
foreach {module name} $kept {
  lappend names $name
}
puts [exec python3 [file join [file dirname [info script]] shared_outputs.py] $checkpoint \\wk_rc {*}$names]
yosys design -reset
yosys read_rtlil $checkpoint
file delete $checkpoint
yosys hierarchy -top wk_rc
yosys tee -q -o $out/glue_check.txt check
write_if_changed $out/wk_rc.v
