+incdir+dv/demod/tb
rtl/demod/oc_demod_pkg.sv
dv/demod/unit/ref_model/tb_oc_demod_ref_model_pkg.sv
dv/demod/unit/ref_model/tb_oc_demod_ref_model.sv
