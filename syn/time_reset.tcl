# =============================================================================
# time_reset.tcl : times reset paths again once the reset is buffered
# =============================================================================

# Sourced before each step from resize on, because the floorplan's SDC that
# those steps read still holds the exception of cdm.sdc.
unset_path_exceptions -from [get_ports i_rst_n]
