# Repair after clock tree synthesis and global routing adds buffers that detailed placement
# must then legalize among the RAM macros. In the forwarding unit five of them found no free
# site within the default window of 500 sites and 100 rows, and the run stopped. Those stages
# call detailed_placement without arguments, so the window is widened here (in microns).
if {[info procs fl_stock_detailed_placement] eq ""} {
  rename detailed_placement fl_stock_detailed_placement
  proc detailed_placement {args} {
    fl_stock_detailed_placement -max_displacement {100 100} {*}$args
  }
}
