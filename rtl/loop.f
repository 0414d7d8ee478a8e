// Loop engine alone
// top: mgb_loop
rtl/mgb_pkg.sv
-f rtl/prim.f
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
