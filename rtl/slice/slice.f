rtl/slice/hyl_presence.v
rtl/slice/hyl_coh_decode.v
rtl/slice/hyl_filter_actions.v
rtl/slice/hyl_coh_engine.v
rtl/slice/hyl_tag_arb.v
rtl/slice/hyl_filter_ctl.v
rtl/slice/hyl_victim_writer.v
rtl/slice/hyl_maint_walker.v
rtl/slice/hyl_filter_pipe.v
-f rtl/slice/filter.f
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
