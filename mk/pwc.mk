# Walk cache unit test, at the shipped size and with small arrays

PWC_TB := dv/pwc/wren_pwc_tb.sv
PWC_SEEDS := 1 2 3

.PHONY: test-pwc
TESTS += test-pwc

test-pwc:
	@echo "test-pwc: building in $(BUILD)/pwc"
	@mkdir -p $(BUILD)/pwc/full $(BUILD)/pwc/small
	$(VERILATOR) $(VSIM_FLAGS) --top-module wren_pwc_tb -F $(RTL)/common.f -F $(RTL)/pwc.f \
	  $(PWC_TB) -Mdir $(BUILD)/pwc/full -o wren_pwc_tb > $(BUILD)/pwc/full/build.log
	$(VERILATOR) $(VSIM_FLAGS) --top-module wren_pwc_tb -F $(RTL)/common.f -F $(RTL)/pwc.f \
	  +define+WREN_PWC_SMALL $(PWC_TB) -Mdir $(BUILD)/pwc/small -o wren_pwc_tb \
	  > $(BUILD)/pwc/small/build.log
	@for size in full small; do \
	  for seed in $(PWC_SEEDS); do \
	    echo "test-pwc: $$size arrays, seed $$seed"; \
	    $(BUILD)/pwc/$$size/wren_pwc_tb $(SIM_PLUSARGS) +verilator+seed+$$seed \
	      | tee $(BUILD)/pwc/$$size/seed$$seed.log; \
	    grep -q "^[0-9]* passed, 0 failed$$" $(BUILD)/pwc/$$size/seed$$seed.log; \
	  done; \
	done
	@echo "test-pwc: passed"
