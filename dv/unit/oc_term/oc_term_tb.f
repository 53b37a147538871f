rtl/oc_pkg.sv
rtl/oc_termcmd_if.sv
rtl/oc_esn0_if.sv
rtl/oc_scan_if.sv
rtl/oc_plan_ctrl_if.sv
rtl/oc_tables_if.sv
rtl/oc_event_if.sv
rtl/oc_fifo.sv
rtl/oc_ram_1rw.sv
rtl/oc_ram_1r1w.sv
rtl/oc_term.sv
dv/checkers/oc_term_checker.sv
dv/unit/oc_term/oc_term_bind.sv
dv/unit/oc_term/oc_term_tb.sv
