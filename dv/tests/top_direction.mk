# Downlink precoder direction on dependent columns, on the model alone and on lm_top, and the
# downlink column tests.
# This file must sort after model.mk and top.mk, which define the library and the harness.

TESTS += model_dl_direction top_dl_direction
model_dl_direction_KIND := py
model_dl_direction_TOP := dv/scripts/dl_direction.py
model_dl_direction_ARGS := model --name model_dl_direction --seed 1 --lib $(MODEL_LIB)
test-model_dl_direction: $(MODEL_LIB)

# The harness runs the job file under its generic file-driven test top_num_dl
top_dl_direction_KIND := py
top_dl_direction_TOP := dv/scripts/dl_direction.py
top_dl_direction_ARGS := top --name top_dl_direction --seed 1 --lib $(MODEL_LIB) --harness $(HARNESS_BIN) \
  --runner top_num_dl
test-top_dl_direction: $(HARNESS_BIN) $(MODEL_LIB)

# Faint exact copies (layer 1 equal to layer 0 over 64, 256 or 1024), on the model
TESTS += model_dl_faint_direction
model_dl_faint_direction_KIND := py
model_dl_faint_direction_TOP := dv/scripts/dl_direction.py
model_dl_faint_direction_ARGS := model --faint --name model_dl_faint_direction --seed 1 --lib $(MODEL_LIB)
test-model_dl_faint_direction: $(MODEL_LIB)

# The same copies under RZF regularizations of 2^-20 to 2^-15 of the largest diagonal, which pass
# the first attempt. Every copy column is within the bound or excluded by the column tests.
TESTS += model_dl_faint_rzf_direction
model_dl_faint_rzf_direction_KIND := py
model_dl_faint_rzf_direction_TOP := dv/scripts/dl_direction.py
model_dl_faint_rzf_direction_ARGS := model --faint --rzf-loading -20 -19 -18 -17 -16 -15 \
  --name model_dl_faint_rzf_direction --seed 1 --lib $(MODEL_LIB)
test-model_dl_faint_rzf_direction: $(MODEL_LIB)

# Strong copies (layer 1 equal to layer 0 over 1, 2 or 4) under the same regularizations, whose
# columns keep enough bits and are held or excluded by the FP32 inverse test alone
TESTS += model_dl_copy_rzf_direction
model_dl_copy_rzf_direction_KIND := py
model_dl_copy_rzf_direction_TOP := dv/scripts/dl_direction.py
model_dl_copy_rzf_direction_ARGS := model --faint --divisors 1 2 4 --rzf-loading -20 -19 -18 -17 -16 -15 \
  --name model_dl_copy_rzf_direction --seed 1 --lib $(MODEL_LIB)
test-model_dl_copy_rzf_direction: $(MODEL_LIB)

# Ordinary downlink blocks at loaded condition numbers 10^3 to 10^5, none of whose columns may be
# excluded by the column tests
TESTS += model_dl_ordinary_columns
model_dl_ordinary_columns_KIND := py
model_dl_ordinary_columns_TOP := dv/scripts/dl_direction.py
model_dl_ordinary_columns_ARGS := model --ordinary 576 --name model_dl_ordinary_columns --seed 1 --lib $(MODEL_LIB)
test-model_dl_ordinary_columns: $(MODEL_LIB)
