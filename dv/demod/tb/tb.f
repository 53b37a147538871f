+incdir+dv/demod/tb
dv/demod/tb/oc_demod_tb_if.sv
dv/demod/tb/oc_demod_tb_pkg.sv
dv/demod/tb/oc_demod_ring_monitor.sv
dv/demod/tb/oc_demod_tb_binds.sv
dv/demod/tb/tb_demod_top.sv
