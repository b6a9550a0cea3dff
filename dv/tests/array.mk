# MAC array and weight store

ARRAY_RTL := rtl/lm_pkg.sv rtl/lm_array_cell.sv rtl/lm_array_row.sv rtl/lm_array_group.sv \
  rtl/lm_array.sv
WSTORE_RTL := rtl/lm_pkg.sv rtl/lm_ram_sp.sv rtl/lm_wstore.sv

# $(call array_test,name,seed,mix) registers array_<name>, with +mix=<mix> when mix is given
define array_test
TESTS += array_$(1)
array_$(1)_KIND := sv
array_$(1)_TOP := tb_lm_array
array_$(1)_FILES := $(ARRAY_RTL) dv/tb/tb_lm_array.sv
array_$(1)_CSRC := dv/tb/tb_lm_array_dpi.cpp dv/model/lm_model.cpp
array_$(1)_CFLAGS := -Idv/model
array_$(1)_ARGS := +seed=$(2) +name=array_$(1)$(if $(3), +mix=$(3))
array_$(1)_TIMEOUT := 1200
endef

$(eval $(call array_test,random,1))
$(eval $(call array_test,narrow,2,narrow))
$(eval $(call array_test,tight,3,tight))
$(eval $(call array_test,order,4,order))
$(eval $(call array_test,reset,5,reset))

# $(call wstore_test,name) registers wstore_<name>, which runs the testbench's case of that name
define wstore_test
TESTS += wstore_$(1)
wstore_$(1)_KIND := sv
wstore_$(1)_TOP := tb_lm_wstore
wstore_$(1)_FILES := $(WSTORE_RTL) dv/tb/tb_lm_wstore.sv
wstore_$(1)_ARGS := +test=wstore_$(1)
endef

$(eval $(call wstore_test,normal))
$(eval $(call wstore_test,rules))
