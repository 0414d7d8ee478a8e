-f rtl/mgb.f
+incdir+dv/tb_top
dv/tb/mgb_fe_pkg.sv
dv/tb/mgb_fe_model.sv
dv/tb/mgb_axil_if.sv
dv/tb/mgb_axil_bfm.sv
dv/tb/mgb_axi_if.sv
dv/tb/mgb_axi_mem.sv
dv/model/mgb_model_pkg.sv
dv/tb_top/tb_top_pkg.sv
dv/tb_top/tb_top_word_probe.sv
dv/tb_top/tb_top.sv
dv/sva/mgb_conservation_sva.sv
dv/sva/mgb_visits_sva.sv
dv/sva/mgb_progress_sva.sv
dv/sva/mgb_sva_bind.sv
dv/tb_top/tb_top_cover.sv
dv/plant/mgb_fe_model.cpp
dv/model/mgb_model.cpp
dv/model/mgb_model_dpi.cpp
dv/model/mgb_model_loop.cpp
dv/model/mgb_model_loop_dpi.cpp
