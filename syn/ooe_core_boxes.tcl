# UNIT BLACK BOXES
# Runs in the flow's first Yosys step, after hierarchy has derived a module for
# each parameter set. Each module of a unit becomes a black box with the port
# widths of its own parameters. Derived names are hashed or carry values in
# binary, so each box is renamed with its values in decimal
# ($paramod\ooe_issue_queue\DEPTH=24\NUM_PORTS=3...), which the link step reads.
foreach module [split [tee -q -s result.string select -list-mod *] "\n"] {
  if {![regexp {^(?:\$paramod(?:\$[0-9a-f]+)?\\)?([^\\]+)} $module -> box] || $box ni $::env(OOE_BOXES)} {
    continue
  }
  blackbox =$module
  set name "\$paramod\\$box"
  foreach line [split [tee -q -s result.string dump =$module] "\n"] {
    if {[regexp {^\s*parameter \\(\S+) (\S+)$} $line -> parameter value]} {
      append name "\\$parameter=$value"
    }
  }
  chtype -set $name */t:$module
  yosys rename $module $name
}

# The units' own submodules are no longer used.
hierarchy -top $::env(DESIGN_NAME)
