rtl/common/hyl_sram_sp.v
rtl/common/hyl_sram_1r1w.v
rtl/common/hyl_secded_enc.v
rtl/common/hyl_secded_dec.v
rtl/slice/hyl_repl.v
rtl/slice/hyl_data_array.v
rtl/slice/hyl_data_buffer.v
