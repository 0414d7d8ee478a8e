// Acquisition engine
// top: mgb_acq
rtl/mgb_pkg.sv
rtl/prim/mgb_ram_sp.sv
rtl/prim/mgb_fifo.sv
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
rtl/acq/mgb_acq_peaks.sv
rtl/acq/mgb_acq_seq.sv
rtl/acq/mgb_acq_dump.sv
rtl/acq/mgb_acq_regs.sv
rtl/acq/mgb_acq.sv
