# Crossing FIFO at depth 4 with free clocks and free resets.
# prove: unbounded proof (abc pdr) of every assertion.
# bmc: bounded check of 40 global-clock steps, quicker to give a trace.
# cover: reachability of a restart with words flowing after it, so the proof
# is known not to hold vacuously.
[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: timeout 600
bmc: mode bmc
bmc: depth 40
bmc: timeout 300
cover: mode cover
cover: depth 80
cover: timeout 600
multiclock on

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top mgb_cdc_fifo_formal mgb_sync.sv mgb_reset_sync.sv mgb_cdc_restart.sv mgb_cdc_fifo.sv mgb_cdc_fifo_formal.sv
prep -top mgb_cdc_fifo_formal

[files]
../rtl/prim/mgb_sync.sv
../rtl/prim/mgb_reset_sync.sv
../rtl/prim/mgb_cdc_restart.sv
../rtl/prim/mgb_cdc_fifo.sv
mgb_cdc_fifo_formal.sv
