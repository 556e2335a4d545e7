# gatesyn script: one top for ASAP7 RVT at the slow corner
#
# Usage: gatesyn tools/syn.tcl TOP FILE_LIST OUT_DIR SDC [THREADS [STAGES_DIR]]
#
# STAGES_DIR, when given, receives the inner stages that guide eqcheck.

if {[llength $argv] < 4} {
  error "usage: gatesyn tools/syn.tcl TOP FILE_LIST OUT_DIR SDC \[THREADS \[STAGES_DIR\]\]"
}
lassign $argv top file_list out_dir sdc_file threads stages_dir
if {$threads eq ""} {
  set threads 1
}
set stage_args {}
if {$stages_dir ne ""} {
  set stage_args [list -stages $stages_dir]
}

if {![info exists ::env(FLOW_HOME)]} {
  error "FLOW_HOME is not set"
}
set platform_dir $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform_dir/lib/NLDM
set lef_dir $platform_dir/lef

proc require_file {path} {
  if {![file isfile $path]} {
    error "missing input: $path"
  }
  return $path
}

# Standard cells, RVT, slow corner
set cell_libs {}
foreach name {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
} {
  lappend cell_libs [require_file $lib_dir/$name]
}

# SRAM macros, the 2,048-row tiles and the 256-row tiles of the node bank lines
#
# The platform ships one Liberty view of each macro, at the typical corner, so
# a slow view is taken only if one turns up beside it.
set macros {fakeram7_2048x39 fakeram7_256x34}
set macro_libs {}
foreach macro $macros {
  set macro_lib ""
  foreach candidate [lsort [glob -nocomplain -directory $lib_dir ${macro}_*.lib]] {
    if {[regexp -nocase {_(ss|slow|wc)[_.]} [file tail $candidate]]} {
      set macro_lib $candidate
    }
  }
  if {$macro_lib eq ""} {
    set macro_lib [require_file $lib_dir/$macro.lib]
  }
  puts "macro library: $macro_lib"
  lappend macro_libs $macro_lib
}

# The first library sets the units, so the cells go ahead of the macros
read_liberty {*}$cell_libs
foreach macro_lib $macro_libs {
  read_liberty $macro_lib
}

read_lef [require_file $lef_dir/asap7_tech_1x_201209.lef]
read_lef [require_file $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef]
foreach macro $macros {
  read_lef [require_file $lef_dir/$macro.lef]
}
flow_source [require_file $platform_dir/setRC.tcl]

# Cells the layout flow keeps out
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}

set_thread_count $threads
set_reset_inputs rst_ni
set_design_rules -same_polarity

# Sources
proc list_sources {list_file} {
  set sources {}
  set channel [open [require_file $list_file] r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[lindex $line 0] eq "-f"} {
      lappend sources {*}[list_sources [lindex $line 1]]
    } else {
      lappend sources [require_file $line]
    }
  }
  close $channel
  return $sources
}

read_rtl -top $top {*}[list_sources $file_list]
read_sdc [require_file $sdc_file]

# Build buffer trees on nets that reach many register and macro pins, as the
# macro write data does. Left to layout, they make the netlist's own timing
# report misses that only the estimate of the layout accounts for.
set_layout_estimate -figures {pin_trees 8}

synthesize {*}$stage_args

# Reports
file mkdir $out_dir
report_results > $out_dir/results.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count 20 > $out_dir/checks.rpt
report_checks -path_count 5000 -format end > $out_dir/endpoints.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_check_types > $out_dir/drv.rpt
write_netlist $out_dir/$top.v
