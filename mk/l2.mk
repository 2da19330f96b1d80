# L2 slice and miss tracker unit test

L2S_TB := dv/l2s/wren_l2s_tb.sv
L2S_SEEDS := 1 2 3 4
L2S_LAYOUT_SEEDS := 1 2

.PHONY: test-l2s
TESTS += test-l2s

test-l2s:
	@echo "test-l2s: building the shipped build in $(BUILD)/l2s"
	@mkdir -p $(BUILD)/l2s $(BUILD)/l2s/layout
	$(VERILATOR) $(VSIM_FLAGS) --top-module wren_l2s_tb -F $(RTL)/common.f -F $(RTL)/l2.f \
	  $(L2S_TB) -Mdir $(BUILD)/l2s -o wren_l2s_tb > $(BUILD)/l2s/build.log
	@for seed in $(L2S_SEEDS); do \
	  echo "test-l2s: shipped build, seed $$seed"; \
	  $(BUILD)/l2s/wren_l2s_tb $(SIM_PLUSARGS) +verilator+seed+$$seed \
	    | tee $(BUILD)/l2s/seed$$seed.log; \
	  grep -q "^[0-9]* passed, 0 failed$$" $(BUILD)/l2s/seed$$seed.log; \
	done
	@echo "test-l2s: building the layout build in $(BUILD)/l2s/layout"
	$(VERILATOR) $(VSIM_FLAGS) +define+WREN_L2S_CFG=WrenCfgLayout --top-module wren_l2s_tb \
	  -F $(RTL)/common.f -F $(RTL)/l2.f $(L2S_TB) -Mdir $(BUILD)/l2s/layout -o wren_l2s_tb \
	  > $(BUILD)/l2s/layout/build.log
	@for seed in $(L2S_LAYOUT_SEEDS); do \
	  echo "test-l2s: layout build, seed $$seed"; \
	  $(BUILD)/l2s/layout/wren_l2s_tb $(SIM_PLUSARGS) +verilator+seed+$$seed \
	    | tee $(BUILD)/l2s/layout/seed$$seed.log; \
	  grep -q "^[0-9]* passed, 0 failed$$" $(BUILD)/l2s/layout/seed$$seed.log; \
	done
	@echo "test-l2s: passed"
