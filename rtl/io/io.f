+incdir+rtl/include
rtl/io/hyl_io_burst_decode.v
rtl/io/hyl_io_addr_next.v
rtl/io/hyl_io_credit.v
rtl/io/hyl_io_order.v
rtl/io/hyl_io_bursts.v
rtl/io/hyl_io_wfill.v
rtl/io/hyl_io_write.v
rtl/io/hyl_io_read.v
rtl/io/hyl_io_bridge.v
