// Loop engine arithmetic units
// top: mgb_loop_cordic mgb_loop_mac mgb_loop_recip mgb_loop_log
rtl/prim/mgb_normalize.sv
rtl/prim/mgb_tag_pipe.sv
rtl/loop/mgb_loop_tables_pkg.sv
rtl/loop/mgb_loop_cordic.sv
rtl/loop/mgb_loop_mac.sv
rtl/loop/mgb_loop_recip.sv
rtl/loop/mgb_loop_log.sv
