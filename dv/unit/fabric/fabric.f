+incdir+rtl/include
+define+HYL_SIM
rtl/common/hyl_fifo.v
rtl/common/hyl_rr_arb.v
rtl/fabric/hyl_fabric_ingress.v
rtl/fabric/hyl_fabric_up.v
rtl/fabric/hyl_fabric_down.v
rtl/fabric/hyl_fabric_match.v
rtl/fabric/hyl_fabric_ddat.v
rtl/fabric/hyl_fabric.v
dv/checkers/hyl_fifo_chk.sv
dv/checkers/hyl_rr_arb_chk.sv
dv/checkers/hyl_fabric_ingress_chk.sv
dv/checkers/hyl_fabric_chk.sv
dv/unit/fabric/tb_fabric.sv

dv/checkers/hyl_fifo_fv_chk.sv
dv/checkers/hyl_rr_arb_fv_chk.sv
dv/checkers/hyl_fabric_ingress_fv_chk.sv
dv/checkers/hyl_fabric_fv_chk.sv