# FP32 FMA and special function unit tests

FP_VECTOR_DIR := $(BUILD)/fp_vectors
FP_VECTOR_GEN := dv/scripts/gen_fp_vectors.py

$(FP_VECTOR_DIR)/fma.hex: $(FP_VECTOR_GEN)
	@mkdir -p $(@D)
	$(PYTHON) $(FP_VECTOR_GEN) fma --seed 1 --out $@

$(FP_VECTOR_DIR)/sfu.hex: $(FP_VECTOR_GEN)
	@mkdir -p $(@D)
	$(PYTHON) $(FP_VECTOR_GEN) sfu --seed 1 --out $@

test-fma_vectors: $(FP_VECTOR_DIR)/fma.hex
test-sfu_vectors: $(FP_VECTOR_DIR)/sfu.hex

TESTS += fma_vectors
fma_vectors_KIND := sv
fma_vectors_TOP := tb_lm_fp32_fma
fma_vectors_FILES := rtl/lm_pkg.sv rtl/lm_fp32_fma.sv dv/tb/tb_lm_fp32_fma.sv
fma_vectors_CSRC :=
fma_vectors_ARGS := +seed=1 +vectors=$(FP_VECTOR_DIR)/fma.hex

TESTS += sfu_vectors
sfu_vectors_KIND := sv
sfu_vectors_TOP := tb_lm_sfu
sfu_vectors_FILES := rtl/lm_pkg.sv rtl/lm_fp32_fma.sv rtl/lm_sfu_table.sv rtl/lm_sfu.sv dv/tb/tb_lm_sfu.sv
sfu_vectors_CSRC :=
sfu_vectors_ARGS := +seed=1 +vectors=$(FP_VECTOR_DIR)/sfu.hex

# Error of the reciprocal and inverse square root against the correctly rounded result
TESTS += sfu_accuracy
sfu_accuracy_KIND := py
sfu_accuracy_TOP := $(FP_VECTOR_GEN)
sfu_accuracy_ARGS := accuracy --seed 1 --count 200000 --max-ulp-recip 1 --max-ulp-rsqrt 1
