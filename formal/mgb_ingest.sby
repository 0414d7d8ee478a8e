# Sample conservation through the ingest, with the ring contents abstracted
# prove: unbounded proof (abc pdr) of every assertion.
# bmc: bounded check of 40 cycles, quicker to give a trace.
# cover: a watched block reported lost after some of its words were written.
[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: timeout 2700
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top mgb_ingest_formal mgb_pkg.sv mgb_sync.sv mgb_reset_sync.sv mgb_cdc_restart.sv mgb_cdc_fifo.sv mgb_ram_sp_abstract.sv mgb_ingest_events.sv mgb_ingest.sv mgb_ingest_formal.sv
prep -top mgb_ingest_formal

[files]
../rtl/mgb_pkg.sv
../rtl/prim/mgb_sync.sv
../rtl/prim/mgb_reset_sync.sv
../rtl/prim/mgb_cdc_restart.sv
../rtl/prim/mgb_cdc_fifo.sv
mgb_ram_sp_abstract.sv
../rtl/ingest/mgb_ingest_events.sv
../rtl/ingest/mgb_ingest.sv
mgb_ingest_formal.sv
