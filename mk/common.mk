# Shared primitives unit test

COMMON_TB := dv/common/wren_fifo_check.sv dv/common/wren_common_tb.sv
COMMON_SEEDS := 1 2 3

.PHONY: test-common
TESTS += test-common

test-common:
	@echo "test-common: building in $(BUILD)/common"
	@mkdir -p $(BUILD)/common
	$(VERILATOR) $(VSIM_FLAGS) --top-module wren_common_tb -F $(RTL)/common.f \
	  $(COMMON_TB) -Mdir $(BUILD)/common -o wren_common_tb > $(BUILD)/common/build.log
	@for seed in $(COMMON_SEEDS); do \
	  echo "test-common: seed $$seed"; \
	  $(BUILD)/common/wren_common_tb $(SIM_PLUSARGS) +verilator+seed+$$seed \
	    | tee $(BUILD)/common/seed$$seed.log; \
	  grep -q "^[0-9]* passed, 0 failed$$" $(BUILD)/common/seed$$seed.log; \
	done
	@echo "test-common: passed"
