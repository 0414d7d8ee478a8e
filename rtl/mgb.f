// Melbourne-GNSS engine, full design
// top: mgb_top
rtl/mgb_pkg.sv
rtl/host/mgb_host_pkg.sv
-f rtl/prim.f
rtl/ingest/mgb_ingest_events.sv
rtl/ingest/mgb_ingest.sv
rtl/timebase/mgb_timebase.sv
rtl/codegen/mgb_codegen_lfsr.sv
rtl/codegen/mgb_codegen_phase.sv
rtl/codegen/mgb_codegen_mem.sv
rtl/codegen/mgb_codegen_setup.sv
rtl/codegen/mgb_codegen.sv
rtl/correlator/mgb_corr_pending.sv
rtl/correlator/mgb_corr_preload.sv
rtl/correlator/mgb_corr_sched.sv
rtl/correlator/mgb_corr_join.sv
rtl/correlator/mgb_corr_wipe.sv
rtl/correlator/mgb_corr_datapath.sv
rtl/correlator/mgb_corr_owed.sv
rtl/correlator/mgb_corr_dump.sv
rtl/correlator/mgb_correlator.sv
rtl/host/mgb_host_counter.sv
rtl/host/mgb_host_axil.sv
rtl/host/mgb_host_status.sv
rtl/host/mgb_host_signals.sv
rtl/host/mgb_host_profiles.sv
rtl/host/mgb_host_code_mem.sv
rtl/host/mgb_host_acq.sv
rtl/host/mgb_host_write.sv
rtl/host/mgb_host_stage.sv
rtl/host/mgb_host_time.sv
rtl/host/mgb_host_rings.sv
rtl/host/mgb_host_channels.sv
rtl/host/mgb_host.sv
rtl/record/mgb_record_ring.sv
rtl/record/mgb_record_beats.sv
rtl/record/mgb_record_arb.sv
rtl/record/mgb_record.sv
rtl/loop/mgb_loop_tables_pkg.sv
rtl/loop/mgb_loop_pkg.sv
rtl/loop/mgb_loop_cordic.sv
rtl/loop/mgb_loop_mac.sv
rtl/loop/mgb_loop_recip.sv
rtl/loop/mgb_loop_log.sv
rtl/loop/mgb_loop_bitsync.sv
rtl/loop/mgb_loop_power.sv
rtl/loop/mgb_loop_lock.sv
rtl/loop/mgb_loop_discriminator.sv
rtl/loop/mgb_loop_datapath.sv
rtl/loop/mgb_loop.sv
rtl/acq/mgb_acq_fft_pkg.sv
rtl/acq/mgb_acq_fft_table_pkg.sv
rtl/acq/mgb_acq_fft_delay.sv
rtl/acq/mgb_acq_fft_butterfly.sv
rtl/acq/mgb_acq_fft_twiddle.sv
rtl/acq/mgb_acq_fft.sv
rtl/acq/mgb_acq_pkg.sv
rtl/acq/mgb_acq_capture.sv
rtl/acq/mgb_acq_mixer.sv
rtl/acq/mgb_acq_replica.sv
rtl/acq/mgb_acq_product.sv
rtl/acq/mgb_acq_sums.sv
rtl/acq/mgb_acq_rank.sv
rtl/acq/mgb_acq_peaks.sv
rtl/acq/mgb_acq_seq.sv
rtl/acq/mgb_acq_dump.sv
rtl/acq/mgb_acq_regs.sv
rtl/acq/mgb_acq.sv
rtl/mgb_top.sv
