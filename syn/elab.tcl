# Elaboration check: no latch, loop, undriven or multiply driven net
yosys -import

set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set macros [glob -nocomplain $platform/fakeram*.lib $platform/fakeregfile*.lib]
if {[llength $macros] == 0} {
  error "no fakeram libraries under $platform"
}
foreach lib $macros {
  read_liberty -lib $lib
}

read_slang -f $::env(ELAB_LIST) --top $::env(ELAB_TOP)
hierarchy -check -top $::env(ELAB_TOP)
yosys proc
flatten
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
