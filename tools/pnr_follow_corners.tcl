# Layout hook before global routing: a mode for each corner, so that the port
# clock follows each corner's own tree in this step's repairs

set corner_constraints [file join $::env(OBJECTS_DIR) port_clock_corners.sdc]
write_sdc $corner_constraints

# The first new name takes over the flow's scenes and drops their
# constraints, so nothing is timed in that mode from here on
set_mode flow_scenes

foreach corner $::env(CORNERS) {
  set_mode $corner
  read_sdc -mode $corner $corner_constraints
  define_scene $corner -mode $corner -liberty $::env([string toupper $corner]_LIB_FILES)
}

set_mode [lindex $::env(CORNERS) 0]
