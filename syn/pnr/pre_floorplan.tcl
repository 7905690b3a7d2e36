# Reset trees out of timing until placement

# The synchronized resets reach their whole domain through one unbuffered net
# until the placer buffers it, so the floorplan's repair would size for a
# delay that never exists. We time data paths only here, and the floorplan's
# closing hook puts the reset paths back before its constraints are written.
set reset_registers [get_cells -quiet {*rst.sync_q*}]
if {[llength $reset_registers] == 0} {
  error "no reset synchronizer found"
}
set_false_path -from $reset_registers
