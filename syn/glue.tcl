# The front end names each instance's module after its path, so the 31 merge nodes arrive as 31
# modules. Each unit is mapped onto one black box under the module name of its own run, so that
# the unit netlists link in place.
set kept {}
foreach module [tee -q -s result.string select -list-mod *] {
  set unit [lindex [split $module "\$"] 0]
  if {$unit ni $::env(RH_GLUE_UNITS) || $unit eq $module} {
    continue
  }
  yosys chtype -map $module $unit
  if {$unit ni $kept} {
    yosys rename $module $unit
    yosys blackbox $unit
    lappend kept $unit
  }
}

foreach unit $::env(RH_GLUE_UNITS) {
  if {$unit ni $kept} {
    error "glue: no instance of $unit"
  }
}

# drop the modules below the black boxes
hierarchy -top $::env(DESIGN_NAME)
