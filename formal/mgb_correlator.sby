# Correlator visits and per-block progress at two channels, RAM contents abstracted
[tasks]
visits
progress
visits_bmc
progress_bmc
cover

[options]
visits: mode prove
progress: mode prove
visits_bmc: mode bmc
visits_bmc: depth 60
progress_bmc: mode bmc
progress_bmc: depth 120
cover: mode cover
cover: depth 60

[engines]
visits: abc pdr
progress: abc pdr
visits_bmc: smtbmc bitwuzla
progress_bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
visits: read_slang -D FORMAL --top mgb_correlator_formal mgb_pkg.sv mgb_reset_sync.sv mgb_ram_sp_abstract.sv mgb_ram_1r1w_abstract.sv mgb_fifo.sv mgb_corr_pending.sv mgb_corr_sched.sv mgb_corr_datapath.sv mgb_corr_dump.sv mgb_correlator.sv mgb_correlator_formal.sv
visits_bmc: read_slang -D FORMAL --top mgb_correlator_formal mgb_pkg.sv mgb_reset_sync.sv mgb_ram_sp_abstract.sv mgb_ram_1r1w_abstract.sv mgb_fifo.sv mgb_corr_pending.sv mgb_corr_sched.sv mgb_corr_datapath.sv mgb_corr_dump.sv mgb_correlator.sv mgb_correlator_formal.sv
progress: read_slang -D FORMAL -D PROGRESS --top mgb_correlator_formal mgb_pkg.sv mgb_reset_sync.sv mgb_ram_sp_abstract.sv mgb_ram_1r1w_abstract.sv mgb_fifo.sv mgb_corr_pending.sv mgb_corr_sched.sv mgb_corr_datapath.sv mgb_corr_dump.sv mgb_correlator.sv mgb_correlator_formal.sv
progress_bmc: read_slang -D FORMAL -D PROGRESS --top mgb_correlator_formal mgb_pkg.sv mgb_reset_sync.sv mgb_ram_sp_abstract.sv mgb_ram_1r1w_abstract.sv mgb_fifo.sv mgb_corr_pending.sv mgb_corr_sched.sv mgb_corr_datapath.sv mgb_corr_dump.sv mgb_correlator.sv mgb_correlator_formal.sv
cover: read_slang -D FORMAL -D PROGRESS --top mgb_correlator_formal mgb_pkg.sv mgb_reset_sync.sv mgb_ram_sp_abstract.sv mgb_ram_1r1w_abstract.sv mgb_fifo.sv mgb_corr_pending.sv mgb_corr_sched.sv mgb_corr_datapath.sv mgb_corr_dump.sv mgb_correlator.sv mgb_correlator_formal.sv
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
../rtl/correlator/mgb_corr_sched.sv
../rtl/correlator/mgb_corr_datapath.sv
../rtl/correlator/mgb_corr_dump.sv
../rtl/correlator/mgb_correlator.sv
mgb_correlator_formal.sv
