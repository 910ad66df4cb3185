+define+HYL_SIM
-f rtl/hyl_llc.f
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
