dv/demod/checkers/oc_demod_port_checker.sv
dv/demod/checkers/oc_demod_binds.sv
