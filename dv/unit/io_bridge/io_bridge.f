+incdir+rtl/include
+define+HYL_SIM
dv/sram_models/fakeregfile_128x64.v
dv/sram_models/fakeregfile_32x46.v
dv/sram_models/fakeregfile_64x64.v
rtl/common/hyl_fifo.v
rtl/common/hyl_rr_arb.v
rtl/common/hyl_sram_1r1w.v
-f rtl/io/io.f
dv/checkers/hyl_fifo_chk.sv
dv/checkers/hyl_rr_arb_chk.sv
dv/checkers/hyl_io_bridge_chk.sv
dv/unit/io_bridge/tb_io_bridge.sv

dv/checkers/hyl_fifo_fv_chk.sv
dv/checkers/hyl_rr_arb_fv_chk.sv
dv/checkers/hyl_io_order_fv_chk.sv
dv/checkers/hyl_io_bursts_fv_chk.sv
dv/checkers/hyl_io_read_fv_chk.sv