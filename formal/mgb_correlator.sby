# Correlator visits and per-block progress at two channels, RAM contents abstracted
# visits: unbounded proof (abc pdr) of the visit and ring-read properties.
# progress: unbounded proof (abc pdr) of the per-block progress bound, which
# no bounded task can reach (288 cycles).
# visits_bmc: bounded check of 40 cycles, quicker to give a trace.
# cover: a ring read, two channels in one block, and the next block taken.
[tasks]
visits
progress
visits_bmc
cover

[options]
visits: mode prove
visits: timeout 2700
progress: mode prove
progress: timeout 2700
visits_bmc: mode bmc
visits_bmc: depth 40
cover: mode cover
cover: depth 40
# Traces of this design take minutes to write, so only the witness file is kept
vcd off

[engines]
visits: abc pdr
progress: abc pdr
visits_bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
visits: read_slang -D FORMAL --top mgb_correlator_formal mgb_pkg.sv mgb_reset_sync.sv mgb_ram_sp_abstract.sv mgb_ram_1r1w_abstract.sv mgb_fifo.sv mgb_corr_pending.sv mgb_corr_preload.sv mgb_corr_sched.sv mgb_corr_join.sv mgb_corr_wipe.sv mgb_corr_datapath.sv mgb_corr_owed.sv mgb_corr_dump.sv mgb_correlator.sv mgb_correlator_formal.sv
visits_bmc: read_slang -D FORMAL --top mgb_correlator_formal mgb_pkg.sv mgb_reset_sync.sv mgb_ram_sp_abstract.sv mgb_ram_1r1w_abstract.sv mgb_fifo.sv mgb_corr_pending.sv mgb_corr_preload.sv mgb_corr_sched.sv mgb_corr_join.sv mgb_corr_wipe.sv mgb_corr_datapath.sv mgb_corr_owed.sv mgb_corr_dump.sv mgb_correlator.sv mgb_correlator_formal.sv
progress: read_slang -D FORMAL -D PROGRESS --top mgb_correlator_formal mgb_pkg.sv mgb_reset_sync.sv mgb_ram_sp_abstract.sv mgb_ram_1r1w_abstract.sv mgb_fifo.sv mgb_corr_pending.sv mgb_corr_preload.sv mgb_corr_sched.sv mgb_corr_join.sv mgb_corr_wipe.sv mgb_corr_datapath.sv mgb_corr_owed.sv mgb_corr_dump.sv mgb_correlator.sv mgb_correlator_formal.sv
cover: read_slang -D FORMAL -D PROGRESS --top mgb_correlator_formal mgb_pkg.sv mgb_reset_sync.sv mgb_ram_sp_abstract.sv mgb_ram_1r1w_abstract.sv mgb_fifo.sv mgb_corr_pending.sv mgb_corr_preload.sv mgb_corr_sched.sv mgb_corr_join.sv mgb_corr_wipe.sv mgb_corr_datapath.sv mgb_corr_owed.sv mgb_corr_dump.sv mgb_correlator.sv mgb_correlator_formal.sv
prep -top mgb_correlator_formal
memory_map
opt -fast
opt_clean -purge

[files]
../rtl/mgb_pkg.sv
../rtl/prim/mgb_reset_sync.sv
mgb_ram_sp_abstract.sv
mgb_ram_1r1w_abstract.sv
../rtl/prim/mgb_fifo.sv
../rtl/correlator/mgb_corr_pending.sv
../rtl/correlator/mgb_corr_preload.sv
../rtl/correlator/mgb_corr_sched.sv
../rtl/correlator/mgb_corr_join.sv
../rtl/correlator/mgb_corr_wipe.sv
../rtl/correlator/mgb_corr_datapath.sv
../rtl/correlator/mgb_corr_owed.sv
../rtl/correlator/mgb_corr_dump.sv
../rtl/correlator/mgb_correlator.sv
mgb_correlator_formal.sv
