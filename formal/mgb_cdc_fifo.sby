# Crossing FIFO at depth 4 with free clocks and free resets, the write clock
# no faster than the read clock.
# prove: unbounded proof (abc pdr) of every assertion of the FIFO harness,
# which assumes that the writer runs by the first word when the read side was
# released first.
# start: unbounded proof (abc pdr) of that assumption on mgb_cdc_restart, with
# the engine's first sample edge.
# bmc: bounded check of 40 global-clock steps, quicker to give a trace.
# cover and startcover: reachability of a restart with words flowing after it,
# and of the first word edge with both sides running after a write reset, so
# both proofs are known not to hold vacuously.
[tasks]
prove
bmc
cover
start
startcover

[options]
prove: mode prove
prove: timeout 600
bmc: mode bmc
bmc: depth 40
bmc: timeout 300
cover: mode cover
cover: depth 80
cover: timeout 600
start: mode prove
start: timeout 600
startcover: mode cover
startcover: depth 100
startcover: timeout 600
multiclock on

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc bitwuzla
start: abc pdr
startcover: smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL --top mgb_cdc_fifo_formal mgb_sync.sv mgb_reset_sync.sv mgb_cdc_restart.sv mgb_cdc_fifo.sv mgb_cdc_fifo_formal.sv
prove: prep -top mgb_cdc_fifo_formal
bmc: read_slang -D FORMAL --top mgb_cdc_fifo_formal mgb_sync.sv mgb_reset_sync.sv mgb_cdc_restart.sv mgb_cdc_fifo.sv mgb_cdc_fifo_formal.sv
bmc: prep -top mgb_cdc_fifo_formal
cover: read_slang -D FORMAL --top mgb_cdc_fifo_formal mgb_sync.sv mgb_reset_sync.sv mgb_cdc_restart.sv mgb_cdc_fifo.sv mgb_cdc_fifo_formal.sv
cover: prep -top mgb_cdc_fifo_formal
start: read_slang -D FORMAL --top mgb_cdc_restart_formal mgb_pkg.sv mgb_sync.sv mgb_reset_sync.sv mgb_cdc_restart.sv mgb_cdc_restart_formal.sv
start: prep -top mgb_cdc_restart_formal
startcover: read_slang -D FORMAL --top mgb_cdc_restart_formal mgb_pkg.sv mgb_sync.sv mgb_reset_sync.sv mgb_cdc_restart.sv mgb_cdc_restart_formal.sv
startcover: prep -top mgb_cdc_restart_formal

[files]
../rtl/mgb_pkg.sv
../rtl/prim/mgb_sync.sv
../rtl/prim/mgb_reset_sync.sv
../rtl/prim/mgb_cdc_restart.sv
../rtl/prim/mgb_cdc_fifo.sv
mgb_cdc_fifo_formal.sv
mgb_cdc_restart_formal.sv
