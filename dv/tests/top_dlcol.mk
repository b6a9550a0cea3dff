# Downlink columns that the arithmetic cannot hold, through lm_top: faint exact copies, which must be
# held to the direction bound or excluded, and ordinary blocks, of which none may be excluded.
# This file must sort after model.mk and top.mk, which define the library and the harness.

DLCOL_TESTS := top_dlcol_faint top_dlcol_ordinary
TESTS += $(DLCOL_TESTS)
top_dlcol_faint_KIND := py
top_dlcol_faint_TOP := dv/scripts/dl_columns.py
top_dlcol_faint_ARGS := faint --name top_dlcol_faint --seed 61 --lib $(MODEL_LIB) --harness $(HARNESS_BIN) \
  --runner top_dlcol_faint_jobs
top_dlcol_faint_TIMEOUT := 600

# 576 single-block jobs, 8 per algorithm, shape and peak amplitude
top_dlcol_ordinary_KIND := py
top_dlcol_ordinary_TOP := dv/scripts/dl_columns.py
top_dlcol_ordinary_ARGS := ordinary --name top_dlcol_ordinary --seed 62 --blocks 8 --lib $(MODEL_LIB) \
  --harness $(HARNESS_BIN) --runner top_dlcol_ordinary_jobs
top_dlcol_ordinary_TIMEOUT := 600

$(addprefix test-,$(DLCOL_TESTS)): $(HARNESS_BIN) $(MODEL_LIB)
