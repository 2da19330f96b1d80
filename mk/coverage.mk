# Line, branch and cover point coverage

COV_BUILD = $(BUILD)/coverage
COV_DIR := dv/coverage
COV_VLT := $(COV_DIR)/testbench.vlt
COV_EXCLUSIONS := $(COV_DIR)/exclusions.txt
COV_FLAGS := --coverage-line --coverage-user $(COV_VLT)
VERILATOR_COVERAGE ?= verilator_coverage
COV_UNIT_JOBS ?= 2
COV_MIN ?= 90

.PHONY: coverage coverage-tb2 coverage-units coverage-unit-data coverage-report

coverage:
	@echo "coverage: start at $$(date -u +%H:%M:%S)"
	@start=$$(date +%s); \
	status=0; \
	$(MAKE) --no-print-directory coverage-tb2 || status=1; \
	$(MAKE) --no-print-directory $(COV_UNIT_STAMP) || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	echo "coverage: wall time $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then echo "coverage: FAILED"; exit 1; fi; \
	echo "coverage: passed"

# Cluster tests on two tiles, whose data test-top2 leaves with the list of tests it ran.
# Run them here only when that list is missing or older than the two-tile build.
$(COV_BUILD)/data/tb2/tests.txt: $(BUILD)/tb2/Vtb_top
	@echo "coverage: no cluster test run on the current two-tile build, so test-top2 runs first"
	@$(MAKE) --no-print-directory test-top2 || true
	@test -f $@ || { echo "coverage: FAIL test-top2 left no list of tests"; exit 1; }

# Check each test's data, where a known failure that stopped on its check may have left none
coverage-tb2: $(COV_BUILD)/data/tb2/tests.txt
	@echo "coverage: checking the data of $(words $(TB_TESTS)) cluster tests on two tiles"
	@status=0; \
	if [ "$$(cat $<)" != "$$(printf '%s\n' $(TB_TESTS))" ]; then \
	  echo "coverage: FAIL the two-tile run in $(dir $<) ran another test list"; status=1; \
	fi; \
	for entry in $(TB_TESTS); do \
	  name=$${entry%%:*}; seed=1; [[ $$entry == *:* ]] && seed=$${entry#*:}; \
	  verdict=$$(cat $(BUILD)/tb2/$$name.$$seed.log.verdict 2>/dev/null || echo "no verdict"); \
	  if [ "$$verdict" != pass ] && [ "$$verdict" != "known failure" ]; then \
	    echo "coverage: FAIL $$entry did not pass on two tiles ($$verdict)"; status=1; \
	  fi; \
	  if [ ! -s $(COV_BUILD)/data/tb2/$$name.$$seed.dat ]; then \
	    if [ "$$verdict" = "known failure" ]; then \
	      echo "coverage: no data from $$entry, a known failure that stopped on its check"; \
	    else \
	      echo "coverage: FAIL no coverage data from $$entry ($$verdict)"; status=1; \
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

# Collect the unit data once for the current sources, so that CI can collect it beside the
# cluster tests and make coverage then only reads it
COV_UNIT_STAMP = $(COV_BUILD)/units.stamp
COV_UNIT_SOURCES := $(shell find $(RTL) dv -name '*.sv' -o -name '*.svh' -o -name '*.case' -o -name '*.vlt' 2>/dev/null)

coverage-unit-data: $(COV_UNIT_STAMP)

$(COV_UNIT_STAMP): $(COV_UNIT_SOURCES) mk/coverage.mk
	@rm -f $@
	@$(MAKE) --no-print-directory coverage-units
	@touch $@

# Build and run the units a few at a time, and go on past a failure to report every unit
coverage-units:
	@echo "coverage: $(words $(COV_UNITS)) unit testbenches, $(COV_UNIT_JOBS) at a time"
	@$(MAKE) --no-print-directory -k -j $(COV_UNIT_JOBS) --output-sync=target \
	  $(addprefix coverage-unit-,$(COV_UNITS))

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
	$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $$dats > $(COV_BUILD)/merge.log 2>&1 || \
	  { tail -n 20 $(COV_BUILD)/merge.log; echo "coverage: FAIL verilator_coverage could not merge the data"; exit 1; }
	@python3 $(COV_DIR)/report.py --dat $(COV_BUILD)/merged.dat \
	  --exclusions $(COV_EXCLUSIONS) --rtl $(RTL) --min $(COV_MIN) --holes $(COV_BUILD)/uncovered.txt \
	  --tests $(COV_BUILD)/data/tb2/tests.txt | tee $(COV_BUILD)/report.txt
