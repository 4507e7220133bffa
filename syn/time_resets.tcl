set reset_ports [get_ports -quiet {i_rst_n i_dp_rst_n}]
if {[llength $reset_ports] > 0} {
  unset_path_exceptions -from $reset_ports
}
