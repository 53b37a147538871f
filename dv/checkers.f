dv/checkers/oc_fifo_checker.sv
dv/checkers/oc_if_checker.sv
dv/checkers/oc_ram_checker.sv
dv/checkers/oc_cmd_checker.sv
dv/checkers/oc_term_checker.sv
dv/checkers/oc_mcs_checker.sv
dv/checkers/oc_alloc_checker.sv
dv/checkers/oc_full_checker.sv
dv/checkers/oc_place_checker.sv
dv/checkers/oc_seq_checker.sv
dv/checkers/oc_out_checker.sv
dv/checkers/oc_out_walk_checker.sv
dv/checkers/oc_ready_checker.sv
dv/checkers/oc_cover.sv
dv/checkers/oc_formal_props.sv
dv/checkers/oc_binds.sv
dv/unit/oc_term/oc_term_bind.sv
dv/unit/oc_place/oc_place_bind.sv
dv/unit/oc_seq/oc_seq_bind.sv
