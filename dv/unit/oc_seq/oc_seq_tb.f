rtl/oc_pkg.sv
rtl/oc_plan_ctrl_if.sv
rtl/oc_commit_if.sv
rtl/oc_tables_if.sv
rtl/oc_event_if.sv
rtl/oc_seq_time.sv
rtl/oc_seq.sv
dv/checkers/oc_seq_checker.sv
dv/unit/oc_seq/oc_seq_bind.sv
dv/unit/oc_seq/oc_seq_tb.sv
