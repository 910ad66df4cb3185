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
rtl/common/hyl_sram_sp.v
rtl/common/hyl_sram_1r1w.v
rtl/common/hyl_secded_enc.v
rtl/common/hyl_secded_dec.v
rtl/slice/hyl_repl.v
rtl/slice/hyl_data_array.v
rtl/slice/hyl_data_buffer.v
rtl/mem/hyl_mem_handler.v
rtl/slice/hyl_presence.v
rtl/slice/hyl_coh_decode.v
rtl/slice/hyl_coh_engine.v
rtl/slice/hyl_tag_arb.v
rtl/slice/hyl_maint_walker.v
rtl/slice/hyl_tag_front.v
rtl/slice/hyl_tag_lookup.v
rtl/slice/hyl_tag_write.v
rtl/slice/hyl_tag_pipe.v
rtl/slice/hyl_tracker_entry.v
rtl/slice/hyl_tracker_lists.v
rtl/slice/hyl_tracker_send.v
rtl/slice/hyl_tracker.v
rtl/slice/hyl_slice_pipe.v
rtl/slice/hyl_slice.v
dv/checkers/hyl_tracker_chk.sv
dv/checkers/hyl_tag_pipe_chk.sv
dv/checkers/hyl_tag_arb_chk.sv
dv/checkers/hyl_coh_engine_chk.sv
dv/unit/tracker/tb_tracker.sv

dv/checkers/hyl_fifo_fv_chk.sv
dv/checkers/hyl_rr_arb_fv_chk.sv
dv/checkers/hyl_mem_handler_fv_chk.sv