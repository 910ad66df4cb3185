+incdir+rtl/include
+define+HYL_SIM
rtl/common/hyl_fifo.v
rtl/slice/hyl_tracker_send.v
dv/unit/tracker_send/tb_tracker_send.sv
