# Shootdown engine unit test

SDN_BUILD = $(BUILD)/sdn
SDN_TB := dv/sdn/wren_sdn_tb.sv
SDN_CASES := $(sort $(wildcard dv/tests/cases/sdn/*.case))
SDN_TILES := 4 8
SDN_RUNS := 4:1 4:2 4:3 4:4 4:5 4:6 8:1 8:2

.PHONY: test-sdn
TESTS += test-sdn

test-sdn:
	@test -n "$(SDN_CASES)" || (echo "test-sdn: no case files in dv/tests/cases/sdn"; exit 1)
	@mkdir -p $(SDN_BUILD)
	@printf '%s\n' $(SDN_CASES) > $(SDN_BUILD)/cases.txt
	@for tiles in $(SDN_TILES); do \
	  echo "test-sdn: building with $$tiles tiles in $(SDN_BUILD)/tiles$$tiles"; \
	  $(VERILATOR) $(VSIM_FLAGS) --top-module wren_sdn_tb -GNumTiles=$$tiles \
	    -F $(RTL)/common.f -F $(RTL)/sdn.f $(SDN_TB) -Mdir $(SDN_BUILD)/tiles$$tiles \
	    -o wren_sdn_tb > $(SDN_BUILD)/build$$tiles.log 2>&1 \
	    || { cat $(SDN_BUILD)/build$$tiles.log; exit 1; }; \
	done
	@for run in $(SDN_RUNS); do \
	  tiles=$${run%%:*}; seed=$${run#*:}; \
	  echo "test-sdn: $$tiles tiles, seed $$seed, $(words $(SDN_CASES)) cases"; \
	  $(SDN_BUILD)/tiles$$tiles/wren_sdn_tb $(SIM_PLUSARGS) +verilator+seed+$$seed +seed=$$seed \
	    +cases=$(SDN_BUILD)/cases.txt | tee $(SDN_BUILD)/tiles$$tiles-seed$$seed.log; \
	  grep -q "^[0-9]* passed, 0 failed$$" $(SDN_BUILD)/tiles$$tiles-seed$$seed.log; \
	done
	@echo "test-sdn: passed"
