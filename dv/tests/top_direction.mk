# Downlink precoder direction on dependent columns after a retry, on the model alone and on lm_top.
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

# The same copies under RZF regularizations of 2^-20, 2^-19 and 2^-17 of the largest diagonal,
# which can pass the first attempt
TESTS += model_dl_faint_rzf_direction
model_dl_faint_rzf_direction_KIND := py
model_dl_faint_rzf_direction_TOP := dv/scripts/dl_direction.py
model_dl_faint_rzf_direction_ARGS := model --faint --rzf-loading -20 -19 -17 --name model_dl_faint_rzf_direction --seed 1 \
  --lib $(MODEL_LIB)
test-model_dl_faint_rzf_direction: $(MODEL_LIB)
