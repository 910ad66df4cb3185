# Non-inclusive build, which walks the filter ways as well
[gold]
read_slang --top hyl_maint_walker -G INCLUSIVE=0 +incdir+gold/rtl/include gold/rtl/slice/hyl_maint_walker.v
prep -top hyl_maint_walker

[gate]
read_slang --top hyl_maint_walker -G INCLUSIVE=0 +incdir+gate/rtl/include gate/rtl/slice/hyl_maint_walker.v
prep -top hyl_maint_walker

[partition *]
merge *

[strategy sat]
use sat
depth 5
