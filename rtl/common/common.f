common/mtp_fifo.sv
common/mtp_ram_sp.sv
common/mtp_ram_1r1w.sv
common/mtp_sync2.sv
common/mtp_rst_sync.sv
common/mtp_rst_tree.sv
common/mtp_delay.sv
common/mtp_mag.sv
common/mtp_recip.sv
common/mtp_fp_round.sv
common/mtp_fp_add.sv
common/mtp_fp_mul.sv
common/mtp_fp_rsqrt_table.sv
common/mtp_fp_rsqrt.sv
common/mtp_fp_i2f.sv
common/mtp_fp_f2i16.sv
