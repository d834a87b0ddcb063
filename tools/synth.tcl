# =============================================================================
# synth.tcl : gatesyn run of one top for the ASAP7 slow corner
# =============================================================================

# Words: top, file lists (one word), SDC, output folder, threads, then the Liberty files
# with the macros last, because the first file sets the units.
lassign $argv top file_lists sdc out_dir threads
set libs [lrange $argv 5 end]

# -----------------------------------------------------------------------------
# File list
# -----------------------------------------------------------------------------
proc list_sources {path} {
  set sources {}
  set handle [open $path]
  foreach word [split [read $handle]] {
    if {$word eq "" || [string match "//*" $word]} {
      continue
    }
    if {[string match "+define+*" $word]} {
      continue
    }
    lappend sources $word
  }
  close $handle
  return $sources
}

set sources {}
foreach file_list $file_lists {
  foreach word [list_sources $file_list] {
    if {$word eq "-f"} {
      set nested 1
    } elseif {[info exists nested]} {
      unset nested
      lappend sources {*}[list_sources $word]
    } else {
      lappend sources $word
    }
  }
}

# -----------------------------------------------------------------------------
# Read
# -----------------------------------------------------------------------------
set_thread_count $threads
set_design_rules -same_polarity
set_memory_limit 4096
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$libs
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
read_rtl -top $top -define CDM_MACROS {*}$sources
read_sdc $sdc

# Address and data nets of tiled RAMs reach many macro pins of 5 fF each.
# Buffering them here keeps the reported paths close to the layout's. The
# build aims at 90% of the period by its layout estimate, because it trades
# all spare time for area and would otherwise keep no time for layout.
set_layout_estimate -figures {pin_trees 4 aim 0.90}

# -----------------------------------------------------------------------------
# Build and report
# -----------------------------------------------------------------------------
file mkdir $out_dir
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

report_results
report_design_area
report_checks -path_count 10
report_checks -path_count 100 -format end
report_estimate -path_count 2
report_cell_usage
