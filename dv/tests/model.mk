# Reference model self-tests

MODEL_DIR := $(BUILD)/model
MODEL_LIB := $(MODEL_DIR)/liblm_model.so
MODEL_SOURCES := dv/model/lm_model.cpp
MODEL_HEADERS := $(wildcard dv/model/*.h)
MODEL_CXXFLAGS := -O2 -std=c++17 -ffp-contract=off -Wall -Wextra

# Shared library for the Python checks
$(MODEL_LIB): $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(CXX) $(MODEL_CXXFLAGS) -fPIC -shared -o $@ $(MODEL_SOURCES)

MODEL_PY_TESTS := model_fma model_sfu model_decomp model_zf_residual model_precoder model_accuracy model_store
$(addprefix test-,$(MODEL_PY_TESTS)): $(MODEL_LIB)

TESTS += model_fma
model_fma_KIND := py
model_fma_TOP := dv/scripts/model_check.py
model_fma_ARGS := fma --name model_fma --seed 1 --count 200000 --lib $(MODEL_LIB)

TESTS += model_sfu
model_sfu_KIND := py
model_sfu_TOP := dv/scripts/model_check.py
model_sfu_ARGS := sfu --name model_sfu --seed 1 --count 50000 --lib $(MODEL_LIB)

TESTS += model_decomp
model_decomp_KIND := py
model_decomp_TOP := dv/scripts/model_check.py
model_decomp_ARGS := decomp --name model_decomp --seed 1 --count 500 --lib $(MODEL_LIB)

TESTS += model_zf_residual
model_zf_residual_KIND := py
model_zf_residual_TOP := dv/scripts/model_check.py
model_zf_residual_ARGS := zf --name model_zf_residual --seed 1 --count 500 --lib $(MODEL_LIB)

TESTS += model_precoder
model_precoder_KIND := py
model_precoder_TOP := dv/scripts/model_check.py
model_precoder_ARGS := precoder --name model_precoder --seed 1 --count 500 --lib $(MODEL_LIB)

TESTS += model_store
model_store_KIND := py
model_store_TOP := dv/scripts/model_check.py
model_store_ARGS := store --name model_store --seed 1 --count 400 --lib $(MODEL_LIB)

TESTS += model_accuracy
model_accuracy_KIND := py
model_accuracy_TOP := dv/scripts/accuracy.py
model_accuracy_ARGS := --name model_accuracy --seed 1 --channels 16 --res 256 --lib $(MODEL_LIB)

# Job model against the unit routines, a plain C++ program
MODEL_SELFTEST := $(MODEL_DIR)/model_selftest
MODEL_SELFTEST_SOURCES := dv/tb/model_selftest.cpp dv/model/lm_job_model.cpp $(MODEL_SOURCES)

$(MODEL_SELFTEST): $(MODEL_SELFTEST_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(CXX) $(MODEL_CXXFLAGS) -Idv/model -o $@ $(MODEL_SELFTEST_SOURCES)

test-model_job: $(MODEL_SELFTEST)

TESTS += model_job
model_job_KIND := cxxrun
model_job_HARNESS := $(MODEL_SELFTEST)
model_job_ARGS := --name model_job
