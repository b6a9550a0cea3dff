# Directed numeric cases of the second design review, on the reference model

SR_PY_TESTS := model_sr3_zf_retry_sinr model_sr4_dl_column_power
$(addprefix test-,$(SR_PY_TESTS)): $(MODEL_LIB)

TESTS += model_sr3_zf_retry_sinr
model_sr3_zf_retry_sinr_KIND := py
model_sr3_zf_retry_sinr_TOP := dv/scripts/sr_cases.py
model_sr3_zf_retry_sinr_ARGS := sr3 --name model_sr3_zf_retry_sinr --seed 1 --count 4 --lib $(MODEL_LIB)

TESTS += model_sr4_dl_column_power
model_sr4_dl_column_power_KIND := py
model_sr4_dl_column_power_TOP := dv/scripts/sr_cases.py
model_sr4_dl_column_power_ARGS := sr4 --name model_sr4_dl_column_power --seed 1 --count 4 --lib $(MODEL_LIB)
