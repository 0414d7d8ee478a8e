# Sample conservation through the ingest at two words a block, with the ring
# contents and the crossing abstracted
# bmc: bounded check of 21 cycles (0 to 20) of slot ownership, event order
# and ready blocks. The cover takes a second ready block at cycle 18 and a
# ready block from a slot that the correlator had released at cycle 20, so
# the depth holds two whole blocks through the ring and the event queue, and
# a slot's reuse. A full event queue (19 entries) needs more than 40 cycles
# and is not reached.
# reported: the same depth for a block passed over and words after its
# event, which take the solver longest.
# cover: a lost block after some of its words were written, a second ready
# block, and a slot written again and its ready block taken after the
# correlator released it.
[tasks]
reported
bmc
cover

[options]
bmc: mode bmc
bmc: depth 21
bmc: timeout 1200
reported: mode bmc
reported: depth 21
reported: timeout 900
cover: mode cover
cover: depth 21
cover: timeout 300

[engines]
bmc: smtbmc bitwuzla
reported: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_verilog -formal -sv -D MGB_FREE_BODY mgb_formal_free.sv
bmc: read_slang --blackboxed-module mgb_formal_free -D FORMAL --top mgb_ingest_formal mgb_pkg.sv mgb_formal_free.sv mgb_reset_sync.sv mgb_cdc_fifo_abstract.sv mgb_ram_sp_abstract.sv mgb_ingest_events.sv mgb_ingest.sv mgb_ingest_formal.sv
cover: read_slang --blackboxed-module mgb_formal_free -D FORMAL --top mgb_ingest_formal mgb_pkg.sv mgb_formal_free.sv mgb_reset_sync.sv mgb_cdc_fifo_abstract.sv mgb_ram_sp_abstract.sv mgb_ingest_events.sv mgb_ingest.sv mgb_ingest_formal.sv
reported: read_slang --blackboxed-module mgb_formal_free -D FORMAL -D REPORTED --top mgb_ingest_formal mgb_pkg.sv mgb_formal_free.sv mgb_reset_sync.sv mgb_cdc_fifo_abstract.sv mgb_ram_sp_abstract.sv mgb_ingest_events.sv mgb_ingest.sv mgb_ingest_formal.sv
prep -top mgb_ingest_formal

[files]
../rtl/mgb_pkg.sv
mgb_formal_free.sv
../rtl/prim/mgb_reset_sync.sv
mgb_cdc_fifo_abstract.sv
mgb_ram_sp_abstract.sv
../rtl/ingest/mgb_ingest_events.sv
../rtl/ingest/mgb_ingest.sv
mgb_ingest_formal.sv
