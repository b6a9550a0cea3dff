# MAC array and weight store

ARRAY_RTL := rtl/lm_pkg.sv rtl/lm_array_cell.sv rtl/lm_array_row.sv rtl/lm_array_group.sv \
  rtl/lm_array.sv
WSTORE_RTL := rtl/lm_pkg.sv rtl/lm_ram_sp.sv rtl/lm_wstore.sv

TESTS += array_random
array_random_KIND := sv
array_random_TOP := tb_lm_array
array_random_FILES := $(ARRAY_RTL) dv/tb/tb_lm_array.sv
array_random_CSRC := dv/tb/tb_lm_array_dpi.cpp dv/model/lm_model.cpp
array_random_CFLAGS := -Idv/model
array_random_ARGS := +seed=1 +name=array_random
array_random_TIMEOUT := 1200

TESTS += array_narrow
array_narrow_KIND := sv
array_narrow_TOP := tb_lm_array
array_narrow_FILES := $(ARRAY_RTL) dv/tb/tb_lm_array.sv
array_narrow_CSRC := dv/tb/tb_lm_array_dpi.cpp dv/model/lm_model.cpp
array_narrow_CFLAGS := -Idv/model
array_narrow_ARGS := +seed=2 +name=array_narrow +mix=narrow
array_narrow_TIMEOUT := 1200

TESTS += array_tight
array_tight_KIND := sv
array_tight_TOP := tb_lm_array
array_tight_FILES := $(ARRAY_RTL) dv/tb/tb_lm_array.sv
array_tight_CSRC := dv/tb/tb_lm_array_dpi.cpp dv/model/lm_model.cpp
array_tight_CFLAGS := -Idv/model
array_tight_ARGS := +seed=3 +name=array_tight +mix=tight
array_tight_TIMEOUT := 1200

TESTS += array_order
array_order_KIND := sv
array_order_TOP := tb_lm_array
array_order_FILES := $(ARRAY_RTL) dv/tb/tb_lm_array.sv
array_order_CSRC := dv/tb/tb_lm_array_dpi.cpp dv/model/lm_model.cpp
array_order_CFLAGS := -Idv/model
array_order_ARGS := +seed=4 +name=array_order +mix=order
array_order_TIMEOUT := 1200

TESTS += wstore_normal
wstore_normal_KIND := sv
wstore_normal_TOP := tb_lm_wstore
wstore_normal_FILES := $(WSTORE_RTL) dv/tb/tb_lm_wstore.sv
wstore_normal_ARGS := +test=wstore_normal

TESTS += wstore_rules
wstore_rules_KIND := sv
wstore_rules_TOP := tb_lm_wstore
wstore_rules_FILES := $(WSTORE_RTL) dv/tb/tb_lm_wstore.sv
wstore_rules_ARGS := +test=wstore_rules
