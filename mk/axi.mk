# AXI memory port unit test

AXI_TB := dv/axi/wren_axi_tb.sv
AXI_SEEDS := 1 2 3

.PHONY: test-axi
TESTS += test-axi

test-axi:
	@echo "test-axi: building in $(BUILD)/axi"
	@mkdir -p $(BUILD)/axi
	$(VERILATOR) $(VSIM_FLAGS) --top-module wren_axi_tb -F $(RTL)/common.f -F $(RTL)/axi.f \
	  $(AXI_TB) -Mdir $(BUILD)/axi -o wren_axi_tb > $(BUILD)/axi/build.log
	@for seed in $(AXI_SEEDS); do \
	  echo "test-axi: seed $$seed"; \
	  $(BUILD)/axi/wren_axi_tb $(SIM_PLUSARGS) +verilator+seed+$$seed \
	    | tee $(BUILD)/axi/seed$$seed.log; \
	  grep -q "^[0-9]* passed, 0 failed$$" $(BUILD)/axi/seed$$seed.log; \
	done
	@echo "test-axi: passed"
