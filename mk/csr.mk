# Register and RAS unit test

CSR_BUILD = $(BUILD)/csr
CSR_TB := dv/csr/wren_csr_tb_pkg.sv dv/csr/wren_csr_model.sv dv/csr/wren_csr_tb.sv
CSR_HEADER := sw/include/wren_regs.h
CSR_SEEDS := 1 2 3 4

.PHONY: test-csr lint-csr
TESTS += test-csr

test-csr:
	@echo "test-csr: compiling $(CSR_HEADER) as C"
	@mkdir -p $(CSR_BUILD)
	printf '#include "wren_regs.h"\nint main(void) { return (int)(WREN_ID & 0u); }\n' \
	  | gcc -std=c99 -Wall -Wextra -Werror -pedantic -I $(dir $(CSR_HEADER)) -x c - \
	  -o $(CSR_BUILD)/header_check
	@echo "test-csr: building in $(CSR_BUILD)"
	$(VERILATOR) $(VSIM_FLAGS) --top-module wren_csr_tb -F $(RTL)/common.f -F $(RTL)/ras.f \
	  $(CSR_TB) -Mdir $(CSR_BUILD) -o wren_csr_tb > $(CSR_BUILD)/build.log 2>&1 \
	  || (cat $(CSR_BUILD)/build.log; exit 1)
	@for seed in $(CSR_SEEDS); do \
	  echo "test-csr: seed $$seed"; \
	  $(CSR_BUILD)/wren_csr_tb $(SIM_PLUSARGS) +verilator+seed+$$seed \
	    +regs_header=$(CSR_HEADER) | tee $(CSR_BUILD)/seed$$seed.log; \
	  grep -q "^[0-9]* passed, 0 failed$$" $(CSR_BUILD)/seed$$seed.log; \
	done
	@echo "test-csr: passed"

lint-csr:
	@echo "lint-csr: verilator, slang and yosys on wren_csr and wren_ras"
	@mkdir -p $(CSR_BUILD)
	for top in wren_csr wren_ras; do \
	  $(VERILATOR) --lint-only -Wall -F $(RTL)/common.f -F $(RTL)/ras.f --top-module $$top; \
	  $(SLANG) -F $(RTL)/common.f -F $(RTL)/ras.f --top $$top; \
	  $(YOSYS) -q -l $(CSR_BUILD)/yosys_$$top.log -p "read_slang -F $(RTL)/common.f \
	    -F $(RTL)/ras.f --top $$top; proc; opt_clean; check -assert"; \
	done
	@echo "lint-csr: passed"
