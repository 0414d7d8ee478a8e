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
rtl/codegen/mgb_codegen.sv
rtl/correlator/mgb_corr_pending.sv
rtl/correlator/mgb_corr_sched.sv
rtl/correlator/mgb_corr_datapath.sv
rtl/correlator/mgb_corr_dump.sv
rtl/correlator/mgb_correlator.sv
rtl/host/mgb_host_counter.sv
rtl/host/mgb_host_axil.sv
rtl/host/mgb_host_status.sv
rtl/host/mgb_host_signals.sv
rtl/host/mgb_host_code_mem.sv
rtl/host/mgb_host.sv
rtl/record/mgb_record_ring.sv
rtl/record/mgb_record_beats.sv
rtl/record/mgb_record.sv
rtl/mgb_top.sv
