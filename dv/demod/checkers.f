dv/checkers/oc_if_checker.sv
dv/demod/checkers/oc_demod_port_checker.sv
dv/demod/checkers/oc_demod_regs_checker.sv
dv/demod/checkers/oc_demod_plan_checker.sv
dv/demod/checkers/oc_demod_ingest_checker.sv
dv/demod/checkers/oc_demod_ring_checker.sv
dv/demod/checkers/oc_demod_out_checker.sv
dv/demod/checkers/oc_demod_uw_checker.sv
dv/demod/checkers/oc_demod_track_checker.sv
dv/demod/checkers/oc_demod_cover.sv
dv/demod/checkers/oc_demod_binds.sv
dv/demod/checkers/oc_demod_binds_a.sv
dv/demod/checkers/oc_demod_binds_b.sv
dv/demod/checkers/oc_demod_binds_c.sv
dv/demod/checkers/oc_demod_binds_d.sv
