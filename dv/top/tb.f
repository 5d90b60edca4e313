+incdir+dv/top
+incdir+dv/include
dv/top/shn_tb_pkg.sv
dv/top/tb_shn_top.sv
