# Reads the design again with slang flattening the hierarchy.
# With --keep-hierarchy, this yosys-slang adds a constant x driver to every bit of an interface-array
# modport output that a child drives through one element, and the real driver is lost at opt_clean.
# The flow's synthesis is flat anyway, so the design is elaborated flat here instead.
design -reset
source $::env(SCRIPTS_DIR)/synth_stdcells.tcl

set blackboxes {}
foreach cell [get_liberty_cell_names] {
  lappend blackboxes --blackboxed-module $cell
}
set extra_args {}
if {[info exists ::env(SYNTH_SLANG_ARGS)]} {
  set extra_args $::env(SYNTH_SLANG_ARGS)
}
read_slang -D SYNTHESIS --compat=vcs --ignore-assertions --top $::env(DESIGN_NAME) \
  {*}$::env(VERILOG_DEFINES) {*}$extra_args {*}$blackboxes {*}$::env(VERILOG_FILES)
setattr -unset init
hierarchy -check -top $::env(DESIGN_NAME)
