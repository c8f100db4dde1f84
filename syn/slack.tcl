# Worst slack of a set of path groups at one corner, or "none" without a path

# Every group but the recovery and removal checks
proc clock_groups {} {
  return [lsearch -all -inline -not -regexp [sta::path_group_names] {^(asynchronous|unconstrained)$}]
}

proc worst_slack {scene delay groups} {
  set paths [find_timing_paths -path_delay $delay -scenes $scene -path_group $groups -sort_by_slack]
  if {[llength $paths] == 0} {
    return "none"
  }
  return [format %.3f [expr {1e9 * [[lindex $paths 0] slack]}]]
}
