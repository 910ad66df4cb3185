-f dv/unit/tracker_align/tracker_align.f
dv/unit/tracker_align_noninc/tb_tracker_align_noninc.sv
