`verilator_config

// Every concurrent assertion with disable iff makes the simulator keep a
// clocked copy of the reset, which lint then reports as a reset used both
// ways. The RTL itself uses these resets only asynchronously. The second
// waiver covers the same report when it names the register inside the reset
// synchronizer that drives a domain reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*Signal flopped as both synchronous and async: '*rst_ni'"
lint_off -rule SYNCASYNCNET -file "*rtl/prim/mgb_reset_sync.sv" -match "*stage_q'"

// The package carries every format constant of the interface document, and
// each build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/mgb_pkg.sv"
