# At the request class width
[gold]
read_slang --top hyl_fabric_up -G WIDTH=53 +incdir+gold/rtl/include gold/rtl/common/hyl_rr_arb.v gold/rtl/fabric/hyl_fabric_up.v
prep -top hyl_fabric_up

[gate]
read_slang --top hyl_fabric_up -G WIDTH=53 +incdir+gate/rtl/include gate/rtl/common/hyl_rr_arb.v gate/rtl/fabric/hyl_fabric_up.v
prep -top hyl_fabric_up

[partition *]
merge *

[strategy sat]
use sat
depth 5
