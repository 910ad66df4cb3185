rtl/slice/hyl_snoop_filter.v
