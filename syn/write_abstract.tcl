# Timing abstract of a synthesized block

foreach library $::env(ABSTRACT_LIBS) {
  read_liberty $library
}
read_verilog $::env(ABSTRACT_NETLIST)
link_design $::env(ABSTRACT_TOP)
read_sdc $::env(ABSTRACT_SDC)

write_timing_model -library_name $::env(ABSTRACT_TOP)_abstract -cell_name $::env(ABSTRACT_TOP) \
  $::env(ABSTRACT_OUT)
puts "\[abstract\] $::env(ABSTRACT_TOP): $::env(ABSTRACT_OUT)"
