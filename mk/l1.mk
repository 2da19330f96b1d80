# L1 TLB unit tests

L1_BENCH := dv/l1d/wren_l1_bench.sv
L1D_SEEDS := 1 2 3 4 10
L1I_SEEDS := 1 2

.PHONY: test-l1d test-l1i
TESTS += test-l1d test-l1i

test-l1d:
	@echo "test-l1d: building in $(BUILD)/l1d"
	@mkdir -p $(BUILD)/l1d
	$(VERILATOR) $(VSIM_FLAGS) --top-module wren_l1d_tb -F $(RTL)/common.f -F $(RTL)/l1.f \
	  $(L1_BENCH) dv/l1d/wren_l1d_tb.sv -Mdir $(BUILD)/l1d -o wren_l1d_tb > $(BUILD)/l1d/build.log
	@for seed in $(L1D_SEEDS); do \
	  echo "test-l1d: seed $$seed"; \
	  $(BUILD)/l1d/wren_l1d_tb $(SIM_PLUSARGS) +verilator+seed+$$seed \
	    | tee $(BUILD)/l1d/seed$$seed.log; \
	  grep -q "^[0-9]* passed, 0 failed$$" $(BUILD)/l1d/seed$$seed.log; \
	done
	@echo "test-l1d: passed"

test-l1i:
	@echo "test-l1i: building in $(BUILD)/l1i"
	@mkdir -p $(BUILD)/l1i
	$(VERILATOR) $(VSIM_FLAGS) --top-module wren_l1i_tb -F $(RTL)/common.f -F $(RTL)/l1.f \
	  $(L1_BENCH) dv/l1i/wren_l1i_tb.sv -Mdir $(BUILD)/l1i -o wren_l1i_tb > $(BUILD)/l1i/build.log
	@for seed in $(L1I_SEEDS); do \
	  echo "test-l1i: seed $$seed"; \
	  $(BUILD)/l1i/wren_l1i_tb $(SIM_PLUSARGS) +verilator+seed+$$seed \
	    | tee $(BUILD)/l1i/seed$$seed.log; \
	  grep -q "^[0-9]* passed, 0 failed$$" $(BUILD)/l1i/seed$$seed.log; \
	done
	@echo "test-l1i: passed"
