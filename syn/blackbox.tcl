# Elaboration names each kept module after its instance, so every hardened
# block is turned into an empty module under its own name, which the
# block's abstract then stands in for. Blocks with type parameters cannot be
# read as black boxes directly.
foreach module $::env(ADL_HARD_MODULES) {
  set names {}
  foreach name [split [tee -q -s result.string select -list-mod "$module\$*"] "\n"] {
    if { [string match "$module\$*" $name] } {
      lappend names $name
    }
  }
  if { [llength $names] != 1 } {
    error "blackbox: expected one elaborated module for $module, found [llength $names]"
  }
  set name [lindex $names 0]
  yosys blackbox =$name
  if { $name ne $module } {
    yosys rename $name $module
    yosys chtype -map $name $module
  }
}
hierarchy -top $::env(DESIGN_NAME)
