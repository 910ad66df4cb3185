#!/usr/bin/env python3
"""Copy of hyl_data_buffer in which a core write leaves the fill flag set, for the stale-beat check."""

import sys
from pathlib import Path

root, out = Path(sys.argv[1]), Path(sys.argv[2])
source = (root / "rtl/slice/hyl_data_buffer.v").read_text()
guard = ("      wire clear_here = (core_wr_grant && core_wr_slot == SLOT_INDEX) ||\n"
         "          (arr_wr_valid && arr_wr_slot == SLOT_INDEX);\n")
if source.count(guard) != 1:
    sys.exit("copy.py: the fill flag's clear is not in rtl/slice/hyl_data_buffer.v as expected")

out.mkdir(parents=True, exist_ok=True)
copy = out / "hyl_data_buffer.v"
copy.write_text(source.replace(guard, "      wire clear_here = arr_wr_valid && arr_wr_slot == SLOT_INDEX;\n"))
files = (root / "dv/unit/data_buffer/data_buffer.f").read_text()
(out / "data_buffer.f").write_text(files.replace("rtl/slice/hyl_data_buffer.v", str(copy)))

# The run on the copy must end with this assertion's message
(out / "expect.txt").write_text("hyl_data_buffer: output read of slot\n")
