# Cluster testbench with two and eight tiles

TB_DIR := dv/tb
TB_FILES := $(addprefix $(TB_DIR)/,wren_tb_pkg.sv wren_tb_ptb_pkg.sv wren_tb_ref_pkg.sv \
  wren_tb_core.sv wren_tb_axi_mem.sv wren_tb_cluster.sv wren_tb_apb.sv wren_tb_tests.sv tb_top.sv)
TB_RTL := $(shell find $(RTL) -name '*.sv' 2>/dev/null)
TB_INCLUDES := $(TB_DIR)/wren_tb_corner.svh $(TB_DIR)/wren_tb_xcheck.svh $(TB_DIR)/wren_tb_hold.svh $(TB_DIR)/wren_tb_reach.svh
TB_KNOWN_FAILURES ?= $(TB_DIR)/known_failures.txt

# Each entry is a test name with an optional seed
TB_TESTS ?= \
  model_selftest sv39_basic sv48_basic page_sizes faults ad_update ad_exclusive bus_errors \
  random_sv39:1 random_sv39:2 random_sv48:3 backpressure:4 backpressure:6 fences \
  tile_reset:5 sequencer_reset:6 reset_first_cycle \
  latency walk_rate shootdown_time nested_sv39x4 nested_sv48x4 registers inject:11 \
  dr_clean_race:7 dr_walk_race:8 dr_store_dirty dr_crossing dr_mtq_full \
  dr_fence_after_reset dr_epoch_reset:9 dr_credit_reset:10 dr_stale_read \
  latency_hops walk_rate_slices shootdown_load corner_nested_hold corner_ad_ppn \
  corner_l2_double corner_misaligned corner_inv_drop corner_l1_overlap corner_global_scheme \
  reset_walks_seq:12 reset_walks_tile:13 reset_sdn_seq:14 reset_sdn_tile:15 reset_ad_seq:16 reset_ad_tile:17 \
  sdn_silent_tile sdn_no_sequencer sdn_query_silent:18 sdn_fabric_fail hold_race hold_merged \
  reach_fences reach_ad_errors nested_sv39_sv48x4 nested_sv48_sv39x4 \
  reach_retry_l1i reach_retry_l1d reach_l2_double_sdn reach_l1_parity_block

# Build jobs of each cluster testbench, whose builds are the longest in the
# test run and peak at about 2.5 GB a compiler process
TB_BUILD_JOBS ?= 4

TESTS += test-top2 test-top8

.PHONY: test-top2 test-top8

$(RTL)/tile.f:
	@echo "tb: $@ is missing, so the testbench cannot be built"
	@exit 1

$(BUILD)/tb2/Vtb_top: $(TB_FILES) $(TB_INCLUDES) $(RTL)/tile.f $(TB_RTL)
	@echo "tb: building the two-tile testbench in $(BUILD)/tb2"
	@mkdir -p $(BUILD)/tb2
	$(VERILATOR) $(VSIM_FLAGS) --build-jobs $(TB_BUILD_JOBS) --top-module tb_top +incdir+$(TB_DIR) -F $(RTL)/tile.f $(TB_FILES) \
	  -GNumTiles=2 --Mdir $(BUILD)/tb2 -o Vtb_top > $(BUILD)/tb2/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/tb2/build.log; exit 1; }

$(BUILD)/tb8/Vtb_top: $(TB_FILES) $(TB_INCLUDES) $(RTL)/tile.f $(TB_RTL)
	@echo "tb: building the eight-tile testbench in $(BUILD)/tb8"
	@mkdir -p $(BUILD)/tb8
	$(VERILATOR) $(VSIM_FLAGS) --build-jobs $(TB_BUILD_JOBS) --top-module tb_top +incdir+$(TB_DIR) -F $(RTL)/tile.f $(TB_FILES) \
	  -GNumTiles=8 --Mdir $(BUILD)/tb8 -o Vtb_top > $(BUILD)/tb8/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/tb8/build.log; exit 1; }

test-top2: $(BUILD)/tb2/Vtb_top
	@echo "tb: running $(words $(TB_TESTS)) tests on two tiles"
	bash $(TB_DIR)/run_tests.sh $(BUILD)/tb2 tb2 "$(SIM_PLUSARGS)" $(TB_KNOWN_FAILURES) $(TB_TESTS)

test-top8: $(BUILD)/tb8/Vtb_top
	@echo "tb: running $(words $(TB_TESTS)) tests on eight tiles"
	bash $(TB_DIR)/run_tests.sh $(BUILD)/tb8 tb8 "$(SIM_PLUSARGS)" $(TB_KNOWN_FAILURES) $(TB_TESTS)
