+incdir+dv/demod/tb
rtl/demod/oc_demod_tables_pkg.sv
rtl/demod/oc_demod_cordic.sv
rtl/demod/oc_demod_log2db.sv
dv/demod/unit/oc_demod_math/tb_oc_demod_math.sv
