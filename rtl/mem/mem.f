rtl/mem/hyl_mem_handler.v
rtl/mem/hyl_axi_mem_port.v
rtl/cfg/hyl_apb_regs.v
