# Ring interface unit test

RNI_TB := dv/rni/wren_rni_tb.sv
RNI_TB_INCLUDES := $(wildcard dv/rni/*.svh)
RNI_TILES := 8 2
RNI_SEEDS := 1 2 3

.PHONY: test-rni
TESTS += test-rni

test-rni:
	@for tiles in $(RNI_TILES); do \
	  dir=$(BUILD)/rni/tiles$$tiles; \
	  echo "test-rni: building the $$tiles-tile ring in $$dir"; \
	  mkdir -p $$dir; \
	  $(VERILATOR) $(VSIM_FLAGS) --top-module wren_rni_tb -GTiles=$$tiles \
	    -F $(RTL)/common.f -F $(RTL)/rni.f -Idv/rni $(RNI_TB) \
	    -Mdir $$dir -o wren_rni_tb > $$dir/build.log 2>&1 \
	    || { tail -n 30 $$dir/build.log; echo "test-rni: build failed"; exit 1; }; \
	  for seed in $(RNI_SEEDS); do \
	    echo "test-rni: $$tiles tiles, seed $$seed"; \
	    $$dir/wren_rni_tb $(SIM_PLUSARGS) +verilator+seed+$$seed \
	      | tee $$dir/seed$$seed.log; \
	    grep -q "^[0-9]* passed, 0 failed$$" $$dir/seed$$seed.log; \
	  done; \
	done
	@echo "test-rni: passed"
