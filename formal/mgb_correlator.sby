# Correlator visits and per-block progress at two channels and two words a
# block, with the RAM contents and the datapath abstracted
# visits: bounded check of the visit and ring-read properties over 44
# cycles. The cover takes a third block at cycle 43 after two blocks with
# visits, so the depth holds two whole blocks and the hand-over between
# them. The correlator's own assertions are left to simulation here, to keep
# the solver on the harness properties.
# progress: unbounded proof (abc pdr) of the per-block progress bound of
# 288 cycles, together with the helper invariants, at 16 words a block
# (LONG_BLOCK), where each code generator store is taken before the next one
# arrives. It does not finish, and no bounded check reaches two blocks of
# that bound (about 580 cycles), so the task fails the target.
# invariants: the helper invariants of the progress harness alone, at 16
# words a block, proved by k-induction of length 4.
# cover: a ring read, two channels in one block, the next block taken, and
# a third block taken after two with visits.
[tasks]
visits
progress
invariants
cover

[options]
visits: mode bmc
visits: depth 44
visits: timeout 1800
progress: mode prove
progress: timeout 300
invariants: mode prove
invariants: depth 4
invariants: timeout 300
cover: mode cover
cover: depth 44
cover: timeout 1800
# Traces of this design take minutes to write, so only the witness file is kept
vcd off

[engines]
visits: smtbmc bitwuzla
progress: abc pdr
invariants: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_verilog -formal -sv -D MGB_FREE_BODY mgb_formal_free.sv
visits: read_slang --blackboxed-module mgb_formal_free -D FORMAL --top mgb_correlator_formal mgb_pkg.sv mgb_formal_free.sv mgb_reset_sync.sv mgb_ram_sp_abstract.sv mgb_ram_1r1w_abstract.sv mgb_fifo.sv mgb_corr_pending.sv mgb_corr_preload.sv mgb_corr_sched.sv mgb_corr_join.sv mgb_corr_datapath_abstract.sv mgb_corr_owed.sv mgb_corr_dump.sv mgb_correlator.sv mgb_correlator_formal.sv
progress: read_slang --blackboxed-module mgb_formal_free -D FORMAL -D PROGRESS -D LONG_BLOCK --top mgb_correlator_formal mgb_pkg.sv mgb_formal_free.sv mgb_reset_sync.sv mgb_ram_sp_abstract.sv mgb_ram_1r1w_abstract.sv mgb_fifo.sv mgb_corr_pending.sv mgb_corr_preload.sv mgb_corr_sched.sv mgb_corr_join.sv mgb_corr_datapath_abstract.sv mgb_corr_owed.sv mgb_corr_dump.sv mgb_correlator.sv mgb_correlator_formal.sv
invariants: read_slang --blackboxed-module mgb_formal_free -D FORMAL -D PROGRESS -D INVARIANTS -D LONG_BLOCK --top mgb_correlator_formal mgb_pkg.sv mgb_formal_free.sv mgb_reset_sync.sv mgb_ram_sp_abstract.sv mgb_ram_1r1w_abstract.sv mgb_fifo.sv mgb_corr_pending.sv mgb_corr_preload.sv mgb_corr_sched.sv mgb_corr_join.sv mgb_corr_datapath_abstract.sv mgb_corr_owed.sv mgb_corr_dump.sv mgb_correlator.sv mgb_correlator_formal.sv
cover: read_slang --blackboxed-module mgb_formal_free -D FORMAL -D PROGRESS --top mgb_correlator_formal mgb_pkg.sv mgb_formal_free.sv mgb_reset_sync.sv mgb_ram_sp_abstract.sv mgb_ram_1r1w_abstract.sv mgb_fifo.sv mgb_corr_pending.sv mgb_corr_preload.sv mgb_corr_sched.sv mgb_corr_join.sv mgb_corr_datapath_abstract.sv mgb_corr_owed.sv mgb_corr_dump.sv mgb_correlator.sv mgb_correlator_formal.sv
prep -top mgb_correlator_formal
visits: chformal -assert -remove mgb_correlator_formal %n
progress: chformal -assert -remove mgb_correlator_formal %n
invariants: chformal -assert -remove mgb_correlator_formal %n
cover: chformal -assert -remove
memory_map
opt -fast
opt_clean -purge

[files]
../rtl/mgb_pkg.sv
mgb_formal_free.sv
../rtl/prim/mgb_reset_sync.sv
mgb_ram_sp_abstract.sv
mgb_ram_1r1w_abstract.sv
../rtl/prim/mgb_fifo.sv
../rtl/correlator/mgb_corr_pending.sv
../rtl/correlator/mgb_corr_preload.sv
../rtl/correlator/mgb_corr_sched.sv
../rtl/correlator/mgb_corr_join.sv
mgb_corr_datapath_abstract.sv
../rtl/correlator/mgb_corr_owed.sv
../rtl/correlator/mgb_corr_dump.sv
../rtl/correlator/mgb_correlator.sv
mgb_correlator_formal.sv
