# Placement reach and routing reserve before global routing

# The reserve is set at floorplan and again here, so a run continued from a
# clock tree result made with the platform's reserve routes with this one
source [file join [file dirname [info script]] reach_hook.tcl]
source [file join [file dirname [info script]] fastroute.tcl]
