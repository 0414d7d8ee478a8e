// Crossing testbench
+define+MGB_SYNC_LATE_CAPTURE
dv/tb_crossing/waivers.vlt
rtl/mgb_pkg.sv
rtl/prim/mgb_sync.sv
rtl/prim/mgb_reset_sync.sv
rtl/prim/mgb_cdc_restart.sv
rtl/prim/mgb_cdc_fifo.sv
rtl/prim/mgb_cdc_handshake.sv
rtl/prim/mgb_ram_sp.sv
rtl/ingest/mgb_ingest_events.sv
rtl/ingest/mgb_ingest.sv
rtl/timebase/mgb_timebase.sv
dv/tb_crossing/tb_crossing.sv
