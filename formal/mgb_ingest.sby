# Sample conservation through the ingest at two words a block, with the ring
# contents and the crossing abstracted
# bmc: bounded check of 20 cycles, which reach the second ready block, of
# slot ownership, event order and ready blocks.
# reported: the same for a block passed over and words after its event.
# cover: a lost block after some of its words were written, and a second
# ready block taken.
[tasks]
cover
bmc
reported

[options]
bmc: mode bmc
bmc: depth 20
bmc: timeout 1200
reported: mode bmc
reported: depth 20
reported: timeout 900
cover: mode cover
cover: depth 20
cover: timeout 300

[engines]
bmc: smtbmc yices
reported: smtbmc yices
cover: smtbmc bitwuzla

[script]
bmc: read_slang -D FORMAL --top mgb_ingest_formal mgb_pkg.sv mgb_reset_sync.sv mgb_cdc_fifo_abstract.sv mgb_ram_sp_abstract.sv mgb_ingest_events.sv mgb_ingest.sv mgb_ingest_formal.sv
cover: read_slang -D FORMAL --top mgb_ingest_formal mgb_pkg.sv mgb_reset_sync.sv mgb_cdc_fifo_abstract.sv mgb_ram_sp_abstract.sv mgb_ingest_events.sv mgb_ingest.sv mgb_ingest_formal.sv
reported: read_slang -D FORMAL -D REPORTED --top mgb_ingest_formal mgb_pkg.sv mgb_reset_sync.sv mgb_cdc_fifo_abstract.sv mgb_ram_sp_abstract.sv mgb_ingest_events.sv mgb_ingest.sv mgb_ingest_formal.sv
prep -top mgb_ingest_formal

[files]
../rtl/mgb_pkg.sv
../rtl/prim/mgb_reset_sync.sv
mgb_cdc_fifo_abstract.sv
mgb_ram_sp_abstract.sv
../rtl/ingest/mgb_ingest_events.sv
../rtl/ingest/mgb_ingest.sv
mgb_ingest_formal.sv
