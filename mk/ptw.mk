# Walker unit test

PTW_TB := dv/ptw/tb_ptw.sv
PTW_SEEDS := 1 2 3 4 5

.PHONY: test-ptw
TESTS += test-ptw

test-ptw:
	@echo "test-ptw: building in $(BUILD)/ptw"
	@mkdir -p $(BUILD)/ptw
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_ptw -F $(RTL)/common.f -F $(RTL)/ptw.f \
	  $(PTW_TB) -Mdir $(BUILD)/ptw -o tb_ptw > $(BUILD)/ptw/build.log
	@for seed in $(PTW_SEEDS); do \
	  echo "test-ptw: seed $$seed"; \
	  $(BUILD)/ptw/tb_ptw $(SIM_PLUSARGS) +verilator+seed+$$seed \
	    | tee $(BUILD)/ptw/seed$$seed.log; \
	  grep -q "^[0-9]* passed, 0 failed$$" $(BUILD)/ptw/seed$$seed.log; \
	done
	@echo "test-ptw: passed"
