+incdir+dv/demod/tb
dv/demod/unit/ref_dsp/tb_oc_demod_ref_dsp_vectors.sv
