# ============================================================================
# tools/synth.tcl : gatesyn synthesis and timing of one block
# ============================================================================
# Libraries come from the environment, because their lists are long:
# LIB_FILES for the cells and MACRO_LIB_FILES for the RAM macros.

if {[llength $argv] < 4} {
  error "usage: gatesyn tools/synth.tcl TOP OUT_DIR FILE_LIST SDC \[NAME=VALUE ..\]"
}
lassign $argv top out_dir file_list sdc_file
set parameters [lrange $argv 4 end]
file mkdir $out_dir

# ============================================================================
# File list
# ============================================================================
# Reads -f lists, +incdir+, -y folders and plain paths relative to the
# current folder.
proc read_file_list {list_file sources_var includes_var folders_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  upvar $folders_var folders
  set handle [open $list_file r]
  set words [split [read $handle] "\n"]
  close $handle
  set pending {}
  foreach line $words {
    set line [string trim [regsub {//.*$} $line ""]]
    foreach word $line {
      if {$pending eq "list"} {
        read_file_list $word sources includes folders
        set pending {}
      } elseif {$pending eq "folder"} {
        lappend folders $word
        set pending {}
      } elseif {$word eq "-f" || $word eq "-F"} {
        set pending list
      } elseif {$word eq "-y"} {
        set pending folder
      } elseif {[string match "+incdir+*" $word]} {
        foreach folder [split [string range $word 8 end] "+"] {
          if {$folder ne ""} {
            lappend includes $folder
          }
        }
      } elseif {$word ne ""} {
        lappend sources $word
      }
    }
  }
}

set sources {}
set includes {}
set folders {}
read_file_list $file_list sources includes folders

# ============================================================================
# Libraries
# ============================================================================
if {![info exists ::env(LIB_FILES)] || $::env(LIB_FILES) eq ""} {
  error "LIB_FILES is not set"
}
set dont_use {}
if {[info exists ::env(DONT_USE_CELLS)]} {
  set dont_use $::env(DONT_USE_CELLS)
}
read_liberty -dont_use $dont_use {*}$::env(LIB_FILES)

# Macros last, so the cell library sets the time unit
set macro_libs {}
if {[info exists ::env(MACRO_LIB_FILES)]} {
  set macro_libs $::env(MACRO_LIB_FILES)
}
if {[llength $macro_libs] > 0} {
  read_liberty {*}$macro_libs
}

set threads 1
if {[info exists ::env(SYNTH_THREADS)]} {
  set threads $::env(SYNTH_THREADS)
}
set_thread_count $threads

set_tie_cells -per_port -z_outputs
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_port_buffer BUFx2_ASAP7_75t_R

# ============================================================================
# Design
# ============================================================================
set rtl_options [list -top $top -ignore_assertions]
foreach folder $includes {
  lappend rtl_options -include $folder
}
foreach folder $folders {
  lappend rtl_options -library_dir $folder
}
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}

# A register may not hold its complement, so the equivalence check can pair
# registers one to one.
set_design_rules -same_polarity

read_rtl {*}$rtl_options {*}$sources
link_design $top
read_sdc $sdc_file

# Options of synthesize for this unit, from tools/synth.mk
set synth_options {}
if {[info exists ::env(SYNTH_OPTIONS)]} {
  set synth_options $::env(SYNTH_OPTIONS)
}
synthesize {*}$synth_options -stages $out_dir/stages

# ============================================================================
# Results
# ============================================================================
write_netlist $out_dir/$top.v

report_results > $out_dir/results.rpt
report_cell_usage -flat > $out_dir/area.rpt
report_checks -group_path_count 500 -format end > $out_dir/endpoints.rpt
report_checks -group_path_count 20 > $out_dir/paths.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_memories > $out_dir/memories.rpt
report_check_types -violators > $out_dir/checks.rpt
report_results
