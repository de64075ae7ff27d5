# Synthesis of one top, with reports by unit

lassign $argv top file_list out_dir
file mkdir $out_dir

proc env_list {name} {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  return {}
}

# Read a file list: +incdir+, +define+, -I, -f and file names
proc read_file_list {path} {
  global rtl_files rtl_options
  set handle [open $path r]
  set text [read $handle]
  close $handle
  regsub -all {//[^\n]*} $text {} text
  regsub -all {#[^\n]*} $text {} text
  set words [regexp -all -inline {\S+} $text]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {[string match {+incdir+*} $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne {}} {
          lappend rtl_options -include $dir
        }
      }
    } elseif {[string match {+define+*} $word]} {
      foreach definition [lrange [split $word +] 2 end] {
        if {$definition ne {}} {
          lappend rtl_options -define $definition
        }
      }
    } elseif {$word eq {-f}} {
      incr i
      read_file_list [lindex $words $i]
    } elseif {$word eq {-I}} {
      incr i
      lappend rtl_options -include [lindex $words $i]
    } elseif {[string match {-I*} $word]} {
      lappend rtl_options -include [string range $word 2 end]
    } else {
      lappend rtl_files $word
    }
  }
}

set rtl_files {}
set rtl_options {}
foreach definition [env_list SYNTH_DEFINES] {
  lappend rtl_options -define $definition
}
read_file_list $file_list
puts "synth: $top from [llength $rtl_files] files"

# Libraries and settings
if {[env_list SYNTH_THREADS] ne {}} {
  set_thread_count $::env(SYNTH_THREADS)
}
foreach lib [env_list SYNTH_LIBS] {
  read_liberty $lib
}
set_dont_use [env_list SYNTH_DONT_USE]
foreach lef [env_list SYNTH_LEFS] {
  read_lef $lef
}
set keep [env_list SYNTH_KEEP]
set apart [env_list SYNTH_KEEP_APART]
set keep_in_place {}
foreach unit $keep {
  if {[lsearch -exact $apart $unit] < 0} {
    lappend keep_in_place $unit
  }
}
if {[llength $keep_in_place] > 0} {
  set_keep_hierarchy $keep_in_place
}

# Build the units of SYNTH_KEEP_APART once, apart from their places. A whole
# top does so by itself for its large repeated units, and a part of it that
# holds one copy needs this to time their borders by shares as well. No
# constant passes such a border, so the unit comes out a little larger than
# in the top.
if {[llength $apart] > 0} {
  set_keep_hierarchy -ports $apart
}
if {[env_list SYNTH_MEMORY_MAX_BITS] ne {}} {
  set_memory_limit $::env(SYNTH_MEMORY_MAX_BITS)
}
set_reset_inputs i_rst_n
set_design_rules -same_polarity

# Design and constraints
foreach module [env_list SYNTH_BLACKBOX] {
  lappend rtl_options -blackbox $module
}
foreach parameter [env_list SYNTH_PARAMETERS] {
  lappend rtl_options -parameter $parameter
}

# Name each black box by its parameters, as the reference of the check does
if {[env_list SYNTH_BOXES_BY_PARAMETERS] eq {1}} {
  lappend rtl_options -boxes_by_parameters
}
read_rtl -top $top -ignore_assertions {*}$rtl_options {*}$rtl_files
foreach sdc [env_list SYNTH_SDC] {
  read_sdc $sdc
}

# Name of a module without the variant tags that synthesis adds
proc base_name {module} {
  regsub {\$.*$} [string trimleft $module \\] {} module
  regsub {__[0-9a-f]{6,}$} $module {} module
  return $module
}

# Find the places of the kept units while the hierarchy still has its names
set unit_places [dict create]
foreach unit $keep {
  dict set unit_places $unit {}
  foreach cell [get_cells -quiet -hierarchical -filter "ref_name =~ ${unit}*"] {
    if {[base_name [get_property $cell ref_name]] eq $unit} {
      dict lappend unit_places $unit [get_full_name $cell]
    }
  }
}

# Build
puts "synth: building $top"
set synth_options {}
if {[env_list SYNTH_STAGES] ne {}} {
  lappend synth_options -stages $::env(SYNTH_STAGES)
}
if {[env_list SYNTH_EFFORT] ne {}} {
  lappend synth_options -effort $::env(SYNTH_EFFORT)
}
synthesize {*}$synth_options

# Reports
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cell_usage.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 8 > $out_dir/estimate.txt
report_checks -path_count 30 -format end > $out_dir/endpoints.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_check_types -max_slew -max_capacitance -max_fanout > $out_dir/checks.txt

# Time every bit at the border of each kept unit over the whole netlist: an
# input by its loads inside the unit, an output by its loads outside. A bit
# that no clock reaches is written as untimed, and the units left after 20
# minutes as skipped.
proc border_slack {net place side} {
  set loads {}
  set drivers {}
  foreach pin [get_pins -quiet -of_objects $net] {
    set inside [string equal -length [string length $place/] [get_full_name $pin] $place/]
    if {[get_property $pin direction] ne "input"} {
      lappend drivers $pin
    } elseif {$inside == ($side eq "in")} {
      lappend loads $pin
    }
  }

  # An output that only ports of the top read is timed at its driver
  if {[llength $loads] == 0 && $side eq "out"} {
    set loads $drivers
  }
  set worst 1e30
  foreach pin $loads {
    set slack [get_property $pin slack_max]
    if {$slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

set places [open $out_dir/places.txt w]
dict for {unit unit_list} $unit_places {
  foreach place $unit_list {
    puts $places "$unit $place"
  }
}
close $places

# A layout run times the whole design itself, so SYNTH_BORDERS=0 leaves the
# border timing out
set border_places $unit_places
if {[env_list SYNTH_BORDERS] eq {0}} {
  set border_places [dict create]
}

set borders [open $out_dir/borders.txt w]
puts $borders "# unit side bits untimed worst_slack worst_bit"
set border_worst {}
set border_start [clock seconds]
dict for {unit unit_list} $border_places {
  foreach {side pattern} {in i_* out o_*} {
    if {[clock seconds] - $border_start > 1200} {
      puts $borders "$unit $side skipped"
      continue
    }
    set bits 0
    set untimed 0
    set worst 1e30
    set worst_net none
    foreach place $unit_list {
      foreach net [get_nets -quiet $place/$pattern] {
        # The clock is not a data path, and the reset is cut before placement
        if {[regexp {/i_(clk|rst_n)$} [get_full_name $net]]} {
          continue
        }
        incr bits
        set slack [border_slack $net $place $side]
        if {$slack >= 1e29} {
          incr untimed
        } elseif {$slack < $worst} {
          set worst $slack
          set worst_net [get_full_name $net]
        }
      }
    }
    if {$worst >= 1e29} {
      set worst none
    }
    puts $borders "$unit $side $bits $untimed $worst $worst_net"
    if {$worst_net ne "none"} {
      lappend border_worst [list $unit $side $worst $worst_net]
    }
  }
}
close $borders

# The worst whole path through the border of each unit that misses the
# clock, one for each unit, each within a time limit
set border_paths [open $out_dir/border_paths.txt w]
close $border_paths
set border_start [clock seconds]
set border_done {}
foreach entry [lsort -real -index 2 $border_worst] {
  lassign $entry unit side slack net
  if {$slack >= 0} {
    break
  }
  if {[lsearch -exact $border_done $unit] >= 0} {
    continue
  }
  lappend border_done $unit
  set border_paths [open $out_dir/border_paths.txt a]
  if {[clock seconds] - $border_start > 900} {
    puts $border_paths "=== $unit $side $net"
    puts $border_paths "not reported: the time limit of the border paths was reached"
    close $border_paths
    continue
  }
  close $border_paths
  report_checks -through [get_nets $net] -path_count 1 > $out_dir/border_path.txt
  set handle [open $out_dir/border_path.txt r]
  set text [read $handle]
  close $handle
  set border_paths [open $out_dir/border_paths.txt a]
  puts $border_paths "=== $unit $side $net"
  puts $border_paths $text
  close $border_paths
}
file delete $out_dir/border_path.txt
write_netlist $out_dir/netlist.v
puts "synth: reports in $out_dir"
