# MEND
if {[info exists ::env(ROUTE_MEND_TCL)] && $::env(ROUTE_MEND_TCL) ne ""} {
  source $::env(ROUTE_MEND_TCL)
}

# CHECK THE WHOLE DESIGN
# The router writes its report before any mending, so the report is written again from a check of the
# whole routed design. The report check reads this one.
drt::check_drc -output_file [file join $::env(REPORTS_DIR) 5_route_drc.rpt]
