# Checks of what a user of the block relies on: the register header against the interface chapter

TESTS += regs_header
regs_header_KIND := py
regs_header_TOP := dv/scripts/regs_header.py
regs_header_ARGS := --name regs_header --doc doc/interface.rst --header sw/include/lm_regs.h \
  --work $(TEST_DIR)/regs_header
