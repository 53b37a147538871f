+incdir+dv/tb
dv/tb/oc_tb_if.sv
dv/tb/oc_tb_pkg.sv
dv/tb/tb_top.sv
