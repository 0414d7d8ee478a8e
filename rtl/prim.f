// Primitives and wrappers, independent of the package
// top: mgb_ram_sp mgb_ram_1r1w mgb_sync mgb_reset_sync mgb_fifo mgb_cdc_restart mgb_cdc_fifo mgb_cdc_handshake mgb_normalize mgb_tag_pipe
rtl/prim/mgb_sync.sv
rtl/prim/mgb_reset_sync.sv
rtl/prim/mgb_cdc_restart.sv
rtl/prim/mgb_cdc_fifo.sv
rtl/prim/mgb_cdc_handshake.sv
rtl/prim/mgb_fifo.sv
rtl/prim/mgb_ram_sp.sv
rtl/prim/mgb_ram_1r1w.sv
rtl/prim/mgb_normalize.sv
rtl/prim/mgb_tag_pipe.sv
