dv/tb/tb.vlt
dv/tb/ob_tb_if.sv
+incdir+rtl
+incdir+dv/tb
dv/tb/ob_tb_pkg.sv
dv/tb/tb_top.sv
dv/tb/ob_regs_dpi.cpp
