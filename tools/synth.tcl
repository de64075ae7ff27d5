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
if {[llength $keep] > 0} {
  set_keep_hierarchy $keep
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
read_rtl -top $top -ignore_assertions {*}$rtl_options {*}$rtl_files
foreach sdc [env_list SYNTH_SDC] {
  read_sdc $sdc
}

# Build
puts "synth: building $top"
set synth_options {}
if {[env_list SYNTH_STAGES] ne {}} {
  lappend synth_options -stages $::env(SYNTH_STAGES)
}
synthesize {*}$synth_options

# Reports
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cell_usage.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 30 -format end > $out_dir/endpoints.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_check_types -max_slew -max_capacitance -max_fanout > $out_dir/checks.txt
write_netlist $out_dir/netlist.v
puts "synth: reports in $out_dir"
