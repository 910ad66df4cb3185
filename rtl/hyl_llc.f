+incdir+rtl/include
rtl/common/hyl_fifo.v
rtl/common/hyl_rr_arb.v
rtl/fabric/hyl_fabric_ingress.v
rtl/fabric/hyl_fabric_up.v
rtl/fabric/hyl_fabric_down.v
rtl/fabric/hyl_fabric_match.v
rtl/fabric/hyl_fabric_ddat.v
rtl/fabric/hyl_fabric.v
-f rtl/slice/data.f
-f rtl/slice/slice.f
rtl/mem/hyl_mem_handler.v
rtl/mem/hyl_axi_mem_port.v
rtl/cfg/hyl_apb_regs.v
-f rtl/io/io.f
rtl/top/hyl_llc_top.v
