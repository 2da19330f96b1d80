# Line, branch and cover point coverage

COV_BUILD = $(BUILD)/coverage
COV_DIR := dv/coverage
COV_VLT := $(COV_DIR)/testbench.vlt
COV_EXCLUSIONS := $(COV_DIR)/exclusions.txt
COV_FLAGS := --coverage-line --coverage-user $(COV_VLT)
VERILATOR_COVERAGE ?= verilator_coverage
COV_BUILD_JOBS ?= 2
COV_JOBS ?= 4
COV_MIN ?= 90
TIME ?= /usr/bin/time

.PHONY: coverage coverage-tb2 coverage-units coverage-report

coverage:
	@echo "coverage: start at $$(date -u +%H:%M:%S)"
	@start=$$(date +%s); \
	status=0; \
	$(MAKE) --no-print-directory coverage-tb2 || status=1; \
	$(MAKE) --no-print-directory coverage-units || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	echo "coverage: wall time $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then echo "coverage: FAILED"; exit 1; fi; \
	echo "coverage: passed"

# Two-tile cluster testbench, built with coverage and timed
# The testbench lists come from mk/tb.mk, which is read after this file
.SECONDEXPANSION:
$(COV_BUILD)/tb2/Vtb_top: $$(TB_FILES) $$(TB_INCLUDES) $$(TB_DIR)/wren_tb_cover.svh $(RTL)/tile.f $$(TB_RTL) $(COV_VLT)
	@echo "coverage: building the two-tile testbench in $(COV_BUILD)/tb2"
	@mkdir -p $(COV_BUILD)/tb2
	$(TIME) -v -o $(COV_BUILD)/tb2/build.time \
	  $(VERILATOR) $(VSIM_FLAGS) $(COV_FLAGS) +define+WREN_COVER --build-jobs $(COV_BUILD_JOBS) --top-module tb_top \
	  +incdir+$(TB_DIR) -F $(RTL)/tile.f $(TB_FILES) -GNumTiles=2 --Mdir $(COV_BUILD)/tb2 -o Vtb_top \
	  > $(COV_BUILD)/tb2/build.log 2>&1 || { tail -n 40 $(COV_BUILD)/tb2/build.log; exit 1; }
	@echo "coverage: two-tile build took $$(grep 'Elapsed (wall' $(COV_BUILD)/tb2/build.time | awk '{print $$NF}')," \
	  "largest process $$(awk '/Maximum resident/ {printf "%.2f GB", $$NF / 1048576}' $(COV_BUILD)/tb2/build.time)"

coverage-tb2: $(COV_BUILD)/tb2/Vtb_top
	@rm -rf $(COV_BUILD)/data/tb2 && mkdir -p $(COV_BUILD)/data/tb2
	@echo "coverage: running $(words $(TB_TESTS)) cluster tests on two tiles"
	@status=0; \
	TB_JOBS=$(COV_JOBS) TB_COVERAGE_DIR=$(COV_BUILD)/data/tb2 bash $(TB_DIR)/run_tests.sh \
	  $(COV_BUILD)/tb2 tb2 "$(SIM_PLUSARGS)" $(TB_KNOWN_FAILURES) $(TB_TESTS) || status=1; \
	for entry in $(TB_TESTS); do \
	  name=$${entry%%:*}; seed=1; [[ $$entry == *:* ]] && seed=$${entry#*:}; \
	  if [ ! -s $(COV_BUILD)/data/tb2/$$name.$$seed.dat ]; then \
	    if awk -v e="$$entry" -v n="$$name" '($$1 == e || $$1 == n) && ($$2 == "tb2" || $$2 !~ /^tb/) { f = 1 } END { exit !f }' \
	      $(TB_KNOWN_FAILURES); then \
	      echo "coverage: no coverage data from $$entry, a known failure that stops on its failed check"; \
	    else \
	      echo "coverage: FAIL no coverage data from $$entry"; status=1; \
	    fi; \
	  fi; \
	done; \
	exit $$status

# Unit testbenches on their own seeds, each built with coverage in turn
COV_UNITS := common l1d l1i rni8 rni2 l2s ptw pwc axi sdn4 sdn8 csr

COV_ARGS_common = --top-module wren_common_tb -F $(RTL)/common.f $(COMMON_TB)
COV_SEEDS_common = $(COMMON_SEEDS)
COV_ARGS_l1d = --top-module wren_l1d_tb -F $(RTL)/common.f -F $(RTL)/l1.f $(L1_BENCH) dv/l1d/wren_l1d_tb.sv
COV_SEEDS_l1d = $(L1D_SEEDS)
COV_ARGS_l1i = --top-module wren_l1i_tb -F $(RTL)/common.f -F $(RTL)/l1.f $(L1_BENCH) dv/l1i/wren_l1i_tb.sv
COV_SEEDS_l1i = $(L1I_SEEDS)
COV_ARGS_rni8 = --top-module wren_rni_tb -GTiles=8 -F $(RTL)/common.f -F $(RTL)/rni.f -Idv/rni $(RNI_TB)
COV_SEEDS_rni8 = $(RNI_SEEDS)
COV_ARGS_rni2 = --top-module wren_rni_tb -GTiles=2 -F $(RTL)/common.f -F $(RTL)/rni.f -Idv/rni $(RNI_TB)
COV_SEEDS_rni2 = $(RNI_SEEDS)
COV_ARGS_l2s = --top-module wren_l2s_tb -F $(RTL)/common.f -F $(RTL)/l2.f $(L2S_TB)
COV_SEEDS_l2s = $(L2S_SEEDS)
COV_ARGS_ptw = --top-module tb_ptw -F $(RTL)/common.f -F $(RTL)/ptw.f $(PTW_TB)
COV_SEEDS_ptw = $(PTW_SEEDS)
COV_ARGS_pwc = --top-module wren_pwc_tb -F $(RTL)/common.f -F $(RTL)/pwc.f $(PWC_TB)
COV_SEEDS_pwc = $(PWC_SEEDS)
COV_ARGS_axi = --top-module wren_axi_tb -F $(RTL)/common.f -F $(RTL)/axi.f $(AXI_TB)
COV_SEEDS_axi = $(AXI_SEEDS)
COV_ARGS_sdn4 = --top-module wren_sdn_tb -GNumTiles=4 -F $(RTL)/common.f -F $(RTL)/sdn.f $(SDN_TB)
COV_SEEDS_sdn4 = $(patsubst 4:%,%,$(filter 4:%,$(SDN_RUNS)))
COV_PLUS_sdn4 = +seed=SEED +cases=$(COV_BUILD)/sdn4/cases.txt
COV_ARGS_sdn8 = --top-module wren_sdn_tb -GNumTiles=8 -F $(RTL)/common.f -F $(RTL)/sdn.f $(SDN_TB)
COV_SEEDS_sdn8 = $(patsubst 8:%,%,$(filter 8:%,$(SDN_RUNS)))
COV_PLUS_sdn8 = +seed=SEED +cases=$(COV_BUILD)/sdn8/cases.txt
COV_ARGS_csr = --top-module wren_csr_tb -F $(RTL)/common.f -F $(RTL)/ras.f $(CSR_TB)
COV_SEEDS_csr = $(CSR_SEEDS)
COV_PLUS_csr = +regs_header=$(CSR_HEADER)

coverage-units:
	@status=0; \
	for unit in $(COV_UNITS); do \
	  $(MAKE) --no-print-directory coverage-unit-$$unit || status=1; \
	done; \
	exit $$status

coverage-unit-%:
	@echo "coverage: building the $* testbench in $(COV_BUILD)/$*"
	@rm -rf $(COV_BUILD)/data/$* && mkdir -p $(COV_BUILD)/$* $(COV_BUILD)/data/$*
	@printf '%s\n' $(SDN_CASES) > $(COV_BUILD)/$*/cases.txt
	@$(VERILATOR) $(VSIM_FLAGS) $(COV_FLAGS) $(COV_ARGS_$*) -Mdir $(COV_BUILD)/$* -o Vtb \
	  > $(COV_BUILD)/$*/build.log 2>&1 || { tail -n 30 $(COV_BUILD)/$*/build.log; exit 1; }
	@test -n "$(COV_SEEDS_$*)" || { echo "coverage: FAIL no seeds for $*"; exit 1; }
	@status=0; \
	for seed in $(COV_SEEDS_$*); do \
	  echo "coverage: $* seed $$seed"; \
	  $(COV_BUILD)/$*/Vtb $(SIM_PLUSARGS) +verilator+seed+$$seed $(subst SEED,$$seed,$(COV_PLUS_$*)) \
	    +verilator+coverage+file+$(COV_BUILD)/data/$*/seed$$seed.dat > $(COV_BUILD)/$*/seed$$seed.log 2>&1; \
	  if ! grep -q "^[0-9]* passed, 0 failed$$" $(COV_BUILD)/$*/seed$$seed.log || \
	     [ ! -s $(COV_BUILD)/data/$*/seed$$seed.dat ]; then \
	    echo "coverage: FAIL $* seed $$seed, see $(COV_BUILD)/$*/seed$$seed.log"; status=1; \
	  fi; \
	done; \
	exit $$status

# Merge every data file and report
coverage-report:
	@dats=$$(find $(COV_BUILD)/data -name '*.dat' 2>/dev/null | sort); \
	if [ -z "$$dats" ]; then echo "coverage: FAIL no coverage data in $(COV_BUILD)/data"; exit 1; fi; \
	echo "coverage: merging $$(echo $$dats | wc -w) data files"; \
	$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $$dats > $(COV_BUILD)/merge.log

	python3 $(COV_DIR)/report.py --dat $(COV_BUILD)/merged.dat \
	  --exclusions $(COV_EXCLUSIONS) --rtl $(RTL) --min $(COV_MIN) --holes $(COV_BUILD)/uncovered.txt \
	  | tee $(COV_BUILD)/report.txt
