# Reset untimed before the tree

if {[llength [get_ports -quiet rst_n]] > 0} {
  puts "reset: paths from rst_n are false until clock tree synthesis"
  set_false_path -from [get_ports rst_n]
}
