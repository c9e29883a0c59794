rtl/pkg/nrc_pkg.sv
rtl/preeq/nrc_preeq_pkg.sv
+incdir+rtl/include
rtl/preeq/nrc_booth_pp.sv
rtl/preeq/nrc_csa_tree.sv
rtl/preeq/nrc_preeq_ctrl.sv
rtl/preeq/nrc_preeq.sv
