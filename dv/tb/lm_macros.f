+define+LM_MACROS
dv/tb/lm_macro_models.sv
