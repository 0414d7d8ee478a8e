`verilator_config

// Clock periods and reset offsets are variables, so the delays are not constant.
lint_off -rule ZERODLY -file "*dv/tb_crossing/tb_crossing.sv"
