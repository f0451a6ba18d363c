# Extraction in the final report

# Keep the parasitics of a layout with shorts
# The router leaves a few shorts at macro pins, and extraction would then stop the final
# report with RCX-0577 and no netlist, DEF or timing. The sign-off step still counts them.
rename extract_parasitics akg_extract_parasitics
proc extract_parasitics {args} {
  akg_extract_parasitics -allow_connection_faults {*}$args
}
