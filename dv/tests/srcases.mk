# Directed numeric cases of the weight path, on the reference model

SR_PY_TESTS := model_sr3_zf_retry_sinr model_sr4_dl_column_power model_sr_identical_layers \
  model_sr_loaded_condition model_sr_zf_singular model_sr_rzf_dependent model_sr_zf_store_rounding
$(addprefix test-,$(SR_PY_TESTS)): $(MODEL_LIB)

TESTS += model_sr3_zf_retry_sinr
model_sr3_zf_retry_sinr_KIND := py
model_sr3_zf_retry_sinr_TOP := dv/scripts/sr_cases.py
model_sr3_zf_retry_sinr_ARGS := sr3 --name model_sr3_zf_retry_sinr --seed 1 --count 4 --lib $(MODEL_LIB)

TESTS += model_sr4_dl_column_power
model_sr4_dl_column_power_KIND := py
model_sr4_dl_column_power_TOP := dv/scripts/sr_cases.py
model_sr4_dl_column_power_ARGS := sr4 --name model_sr4_dl_column_power --seed 1 --count 4 --lib $(MODEL_LIB)

TESTS += model_sr_identical_layers
model_sr_identical_layers_KIND := py
model_sr_identical_layers_TOP := dv/scripts/sr_cases.py
model_sr_identical_layers_ARGS := identical --name model_sr_identical_layers --seed 1 --count 4 --lib $(MODEL_LIB)

TESTS += model_sr_loaded_condition
model_sr_loaded_condition_KIND := py
model_sr_loaded_condition_TOP := dv/scripts/sr_cases.py
model_sr_loaded_condition_ARGS := condition --name model_sr_loaded_condition --seed 1 --count 4 --lib $(MODEL_LIB)

TESTS += model_sr_zf_singular
model_sr_zf_singular_KIND := py
model_sr_zf_singular_TOP := dv/scripts/sr_cases.py
model_sr_zf_singular_ARGS := zf_singular --name model_sr_zf_singular --seed 1 --count 4 --lib $(MODEL_LIB)

TESTS += model_sr_rzf_dependent
model_sr_rzf_dependent_KIND := py
model_sr_rzf_dependent_TOP := dv/scripts/sr_cases.py
model_sr_rzf_dependent_ARGS := rzf_dependent --name model_sr_rzf_dependent --seed 1 --count 4 --lib $(MODEL_LIB)

TESTS += model_sr_zf_store_rounding
model_sr_zf_store_rounding_KIND := py
model_sr_zf_store_rounding_TOP := dv/scripts/sr_cases.py
model_sr_zf_store_rounding_ARGS := store_rounding --name model_sr_zf_store_rounding --seed 1 --count 40 --lib $(MODEL_LIB)
