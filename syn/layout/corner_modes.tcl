# Each corner is timed in a mode of its own, so the virtual clock of the port
# delays takes the clock tree's arrival at that corner. Under one mode for both
# corners it took the fast corner's earliest arrival and the slow corner's
# latest one, so hold repair padded the inputs at WC and the outputs at BC.
# The flow reads the first corner's libraries and the constraints of the step,
# and this hook runs after that load in each step from global placement on.
set corners $::env(CORNER_MODES)
if {[llength [get_modes [lindex $corners end]]] == 0} {
  set constraints $::env(OBJECTS_DIR)/corner_modes.sdc
  write_sdc $constraints

  # LIBRARIES
  # The macros have one Liberty file for both corners, read with the first.
  foreach corner [lrange $corners 1 end] {
    foreach lib_file $::env(${corner}_MODE_CELL_LIBS) {
      read_liberty $lib_file
    }
  }

  # MODES AND SCENES
  # The first mode takes the place of the default one, and the first scene
  # that of the default scene.
  set_mode [lindex $corners 0]
  read_sdc $constraints
  foreach corner [lrange $corners 1 end] {
    read_sdc -mode $corner $constraints
  }
  foreach corner $corners {
    define_scene $corner -mode $corner \
      -liberty [concat $::env(${corner}_MODE_CELL_LIBS) $::env(MODE_MACRO_LIBS)]
  }
  set_mode [lindex $corners 0]

  # The flow's reports then name a scene for each corner where a command
  # needs one (report_power).
  set ::env(CORNERS) $corners
  puts "corner modes: [llength [get_modes]] modes, scenes [join [lmap scene [get_scenes] {get_full_name $scene}]]"
}
