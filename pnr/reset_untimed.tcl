# Floorplan only: leave the synchronized reset untimed until it is buffered
set bsu_reset_cells [get_cells -quiet {u_reset_sync*}]
if {[llength $bsu_reset_cells] == 0} {
  error "reset_untimed: no reset synchronizer (u_reset_sync) in the netlist"
}
set_false_path -from $bsu_reset_cells
