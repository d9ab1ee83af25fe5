# Reset timed from the tree on

if {[llength [get_ports -quiet rst_n]] > 0} {
  puts "reset: timing paths from rst_n again"
  unset_path_exceptions -from [get_ports rst_n]
}
