# REGISTER FILE
REGS_BUILD := $(BUILD)/regs
REGS_FILES := -f rtl/common.f -f rtl/regs/regs.f dv/units/regs/tb_regs.sv
REGS_CASES := reset access errors counters irq ber random

REGS_GEN = python3 rtl/regs/gen_regs.py rtl/regs/bfec_regs.csv

# Regenerate the header, the RTL package and the document tables from the table.
.PHONY: regs-gen
regs-gen:
	$(REGS_GEN) --header include/bfec_regs.h --package rtl/regs/bfec_regs_map_pkg.sv \
	  --doc-in doc/regs.rst --doc-out doc/regs.rst

# $(call regs_test,CASE,SEED)
define regs_test
.PHONY: test-regs-$(1)
test-regs-$(1):
	@$(RUN) regs-$(1) $(call sim_run,tb_regs,$(2),$(REGS_FILES) +CASE=$(1) \
	  $(call sim_random_state,$(2),bfec_regs))
TEST_TARGETS += test-regs-$(1)
endef

$(eval $(call regs_test,reset,21))
$(eval $(call regs_test,access,22))
$(eval $(call regs_test,errors,23))
$(eval $(call regs_test,counters,24))
$(eval $(call regs_test,irq,25))
$(eval $(call regs_test,ber,26))
$(eval $(call regs_test,random,27))

# The generated files must match the table, and the header must agree with the
# document's tables, which the check reads back from the text.
$(REGS_BUILD)/map_check: dv/units/regs/map_check.c dv/units/regs/doc_tables.py doc/regs.rst \
  include/bfec_regs.h rtl/regs/bfec_regs.csv rtl/regs/gen_regs.py
	@mkdir -p $(REGS_BUILD)/gen
	$(REGS_GEN) --header $(REGS_BUILD)/gen/bfec_regs.h --package $(REGS_BUILD)/gen/bfec_regs_map_pkg.sv \
	  --doc-in doc/regs.rst --doc-out $(REGS_BUILD)/gen/regs.rst
	python3 dv/units/regs/doc_tables.py doc/regs.rst $(REGS_BUILD)/doc_tables.inc
	gcc -O2 -Wall -Wextra -Werror -std=c11 -Iinclude -I$(REGS_BUILD) \
	  -DHEADER_MACROS=$$(grep -c '^#define BFEC_.*_\(OFFSET\|RESET\|SHIFT\|WIDTH\|MASK\) ' include/bfec_regs.h) \
	  -o $@ dv/units/regs/map_check.c

.PHONY: test-regs-header
test-regs-header: $(REGS_BUILD)/map_check
	@$(RUN) regs-header bash -c 'set -e; \
	  diff -u include/bfec_regs.h $(REGS_BUILD)/gen/bfec_regs.h; \
	  diff -u rtl/regs/bfec_regs_map_pkg.sv $(REGS_BUILD)/gen/bfec_regs_map_pkg.sv; \
	  diff -u doc/regs.rst $(REGS_BUILD)/gen/regs.rst; \
	  echo "generated files match the table"; \
	  $(REGS_BUILD)/map_check'
TEST_TARGETS += test-regs-header
