+incdir+rtl/include
+incdir+dv/unit
+define+HYL_SIM
dv/sram_models/fakeram7_128x64.v
dv/sram_models/fakeram7_2048x39.v
dv/sram_models/fakeram7_256x256.v
dv/sram_models/fakeram7_256x32.v
dv/sram_models/fakeram7_256x34.v
dv/sram_models/fakeram7_64x21.v
dv/sram_models/fakeram7_64x25.v
dv/sram_models/fakeram7_64x256.v
dv/sram_models/fakeram7_64x28.v
dv/sram_models/fakeram_256x128.v
dv/sram_models/fakeram_256x64.v
dv/sram_models/fakeram_32x46.v
dv/sram_models/fakeram_512x8.v
dv/sram_models/fakeram_64x20.v
dv/sram_models/fakeram_64x22.v
dv/sram_models/fakeregfile_128x64.v
dv/sram_models/fakeregfile_32x46.v
dv/sram_models/fakeregfile_64x64.v
rtl/common/hyl_fifo.v
rtl/common/hyl_rr_arb.v
-f rtl/slice/data.f
rtl/mem/hyl_mem_handler.v
-f rtl/slice/slice.f
dv/checkers/hyl_tracker_chk.sv
dv/checkers/hyl_tag_pipe_chk.sv
dv/checkers/hyl_tag_arb_chk.sv
dv/checkers/hyl_coh_engine_chk.sv
dv/checkers/hyl_snoop_filter_chk.sv
dv/unit/tracker_align/tb_tracker_align.sv

dv/checkers/hyl_fifo_fv_chk.sv
dv/checkers/hyl_rr_arb_fv_chk.sv
dv/checkers/hyl_mem_handler_fv_chk.sv
dv/checkers/hyl_snoop_filter_fv_chk.sv