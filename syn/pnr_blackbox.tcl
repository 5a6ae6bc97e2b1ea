# drop the parameters of every black-boxed sub-block instance, because the
# flow's netlist reader cannot parse a parameter list on a macro instance
set dump_file [file join $::env(RESULTS_DIR) blackbox_params.il]
foreach block $::env(SYNTH_BLACKBOXES) {
  tee -q -o $dump_file dump t:$block
  set handle [open $dump_file r]
  set names [dict create]
  foreach line [split [read $handle] "\n"] {
    if {[regexp {^\s*parameter\s+\\(\S+)} $line -> name]} {
      dict set names $name 1
    }
  }
  close $handle

  set unset_args {}
  foreach name [dict keys $names] {
    lappend unset_args -unset $name
  }
  if {[llength $unset_args] > 0} {
    setparam {*}$unset_args t:$block
  }
}
