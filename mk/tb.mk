# Cluster testbench with two and eight tiles

TB_DIR := dv/tb
TB_FILES := $(addprefix $(TB_DIR)/,wren_tb_pkg.sv wren_tb_ptb_pkg.sv wren_tb_ref_pkg.sv \
  wren_tb_core.sv wren_tb_axi_mem.sv wren_tb_cluster.sv wren_tb_apb.sv wren_tb_tests.sv tb_top.sv)
TB_RTL := $(shell find $(RTL) -name '*.sv' 2>/dev/null)
TB_INCLUDES := $(TB_DIR)/wren_tb_corner.svh $(TB_DIR)/wren_tb_xcheck.svh $(TB_DIR)/wren_tb_hold.svh $(TB_DIR)/wren_tb_reach.svh \
  $(TB_DIR)/wren_tb_probe.svh $(TB_DIR)/wren_tb_reset.svh $(TB_DIR)/wren_tb_hold_queue.svh \
  $(TB_DIR)/wren_tb_hold_reset.svh $(TB_DIR)/wren_tb_hold_dead.svh $(TB_DIR)/wren_tb_power_on.svh $(TB_DIR)/wren_tb_audit.svh \
  $(TB_DIR)/wren_tb_ctrl.svh $(TB_DIR)/wren_tb_cluster_ack.svh $(TB_DIR)/wren_tb_port_defects.svh $(TB_DIR)/wren_tb_occupancy.svh \
  $(TB_DIR)/wren_tb_walk_defects.svh $(TB_DIR)/wren_tb_fetch_defects.svh $(TB_DIR)/wren_tb_miss_retry.svh \
  $(TB_DIR)/wren_tb_miss_window.svh $(TB_DIR)/wren_tb_miss_refused.svh
TB_KNOWN_FAILURES ?= $(TB_DIR)/known_failures.txt

# Each entry is a test name with an optional seed
TB_TESTS ?= \
  model_selftest sv39_basic sv48_basic page_sizes faults ad_update ad_exclusive bus_errors \
  random_sv39:1 random_sv39:2 random_sv48:3 fences \
  backpressure:1 backpressure:2 backpressure:3 backpressure:4 backpressure:5 backpressure:6 \
  backpressure:7 backpressure:8 backpressure:9 backpressure:10 backpressure:11 backpressure:12 \
  tile_reset:5 sequencer_reset:6 reset_first_cycle \
  latency walk_rate walk_rate:2 walk_rate:3 shootdown_time nested_sv39x4 nested_sv48x4 registers inject:11 \
  dr_clean_race:7 dr_walk_race:8 dr_store_dirty dr_crossing dr_mtq_full \
  dr_fence_after_reset dr_epoch_reset:9 dr_credit_reset:10 dr_stale_read \
  latency_hops walk_rate_slices walk_rate_slices:2 walk_rate_slices:3 shootdown_load corner_nested_hold corner_ad_ppn \
  corner_l2_double corner_misaligned corner_inv_drop:1 corner_inv_drop:2 corner_inv_drop:3 corner_l1_overlap corner_global_scheme \
  reset_walks_seq:12 reset_walks_tile:13 reset_sdn_seq:14 reset_sdn_tile:15 reset_ad_seq:16 reset_ad_tile:17 \
  sdn_silent_tile sdn_no_sequencer sdn_query_silent:18 sdn_fabric_fail hold_race hold_merged hold_slow_memory hold_release_lost:23 \
  hold_slow_queue:24 hold_two_contexts:25 \
  reach_fences reach_ad_errors nested_sv39_sv48x4 nested_sv48_sv39x4 \
  reach_retry_l1i reach_retry_l1d reach_l2_double_sdn reach_l1_parity_block \
  row45_reset_giveup:19 row46_carried_timing:20 reset_stale_responses:21 reset_first_accesses:22 \
  hold_tile_reset:26 hold_path_reset:27 hold_dead_tile_slice:28 hold_slow_nested:29 \
  power_on_tile0_first:30 power_on_last_first:31 \
  audit_ids:32 audit_nested_sizes:33 audit_cluster_port:34 audit_cluster_reset:35 audit_records:36 \
  ctrl_enable_traffic:37 ctrl_miss_walk_traffic:38 \
  cluster_ack_duplicate:39 cluster_ack_early:40 cluster_ack_missing:41 cluster_ack_reset:42 \
  axi_stray_read:43 axi_stray_write:44 miss_late_answer:45 vsatp_bare_switch:46 \
  walker_occupancy:57 \
  nonleaf_dau:50 mxr_implicit:51 l2_inject_once:52 l2_inject_once:55 inv_unused_fields:53 shootdown_count:54 \
  miss_late_answer_fetch:58 miss_probe_chain:59 miss_lost_free:60 miss_reissue_limit:61 miss_retry_count:62 \
  miss_refused_ring:63

# Compiler jobs of each cluster testbench build
TB_BUILD_JOBS ?= 4

# Cluster tests that ran longest, which run_tests.sh starts first
TB_FIRST ?= row45_reset_giveup hold_dead_tile_slice hold_tile_reset hold_two_contexts sdn_no_sequencer \
  hold_slow_queue backpressure hold_release_lost tile_reset sequencer_reset dr_credit_reset
export TB_FIRST

# Compile the testbench at low optimization. The generated files are large, and at
# Verilator's default of -Os the compile took longer than the tests it builds.
TB_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Verilate first and compile after, so that Verilator's own memory is freed before the
# compiler jobs start. Every generated file is compiled on its own, because Verilator
# otherwise joins its output into one compile unit per build job, and the eight-tile
# build then spent most of its time in one compiler process.
TB_VERILATE_FLAGS = $(filter-out --binary,$(VSIM_FLAGS)) --cc --exe --main --output-groups 0

# The two-tile testbench is also the coverage model, so the cluster tests of make test
# leave the data that make coverage reads
TB2_COVERAGE = $(COV_BUILD)/data/tb2
TB2_FLAGS = $(COV_FLAGS) +define+WREN_COVER

# Verilate and compile one cluster testbench, and report the time and largest process
# of each step. The compile step calls make by name rather than as a recursive make,
# so that make -n never starts it.
# $(1) tile count, $(2) further Verilator options
define tb_build
	@echo "tb: verilating the $(1)-tile testbench in $(BUILD)/tb$(1)"
	@mkdir -p $(BUILD)/tb$(1)
	@$(TIME) -v -o $(BUILD)/tb$(1)/verilate.time \
	  $(VERILATOR) $(TB_VERILATE_FLAGS) $(2) --top-module tb_top +incdir+$(TB_DIR) -F $(RTL)/tile.f \
	  $(TB_FILES) -GNumTiles=$(1) --Mdir $(BUILD)/tb$(1) -o Vtb_top > $(BUILD)/tb$(1)/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/tb$(1)/build.log; exit 1; }
	@echo "tb: compiling $$(ls $(BUILD)/tb$(1)/*.cpp | wc -l) files of the $(1)-tile testbench," \
	  "$(TB_BUILD_JOBS) at a time"
	@$(TIME) -v -o $(BUILD)/tb$(1)/compile.time \
	  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C $(BUILD)/tb$(1) -f Vtb_top.mk -j $(TB_BUILD_JOBS) $(TB_OPT) \
	  >> $(BUILD)/tb$(1)/build.log 2>&1 || { tail -n 40 $(BUILD)/tb$(1)/build.log; exit 1; }
	@for step in verilate compile; do \
	  echo "tb: $(1)-tile $$step step took" \
	    "$$(awk '/Elapsed \(wall/ {print $$NF}' $(BUILD)/tb$(1)/$$step.time)," \
	    "largest process $$(awk '/Maximum resident/ {printf "%.2f GB", $$NF / 1048576}' $(BUILD)/tb$(1)/$$step.time)"; \
	done
endef

TESTS += test-top2 test-top8

.PHONY: test-top2 test-top8

$(RTL)/tile.f:
	@echo "tb: $@ is missing, so the testbench cannot be built"
	@exit 1

$(BUILD)/tb2/Vtb_top: $(TB_FILES) $(TB_INCLUDES) $(TB_DIR)/wren_tb_cover.svh $(RTL)/tile.f $(TB_RTL) $(COV_VLT)
	$(call tb_build,2,$(TB2_FLAGS))

$(BUILD)/tb8/Vtb_top: $(TB_FILES) $(TB_INCLUDES) $(RTL)/tile.f $(TB_RTL)
	$(call tb_build,8,)

# Record the tests run beside their coverage data, whatever their results
test-top2: $(BUILD)/tb2/Vtb_top
	@echo "tb: running $(words $(TB_TESTS)) tests on two tiles, coverage data in $(TB2_COVERAGE)"
	@rm -rf $(TB2_COVERAGE) && mkdir -p $(TB2_COVERAGE)
	@status=0; \
	TB_COVERAGE_DIR=$(TB2_COVERAGE) bash $(TB_DIR)/run_tests.sh $(BUILD)/tb2 tb2 "$(SIM_PLUSARGS)" \
	  $(TB_KNOWN_FAILURES) $(TB_TESTS) || status=$$?; \
	printf '%s\n' $(TB_TESTS) > $(TB2_COVERAGE)/tests.txt; \
	exit $$status

test-top8: $(BUILD)/tb8/Vtb_top
	@echo "tb: running $(words $(TB_TESTS)) tests on eight tiles"
	bash $(TB_DIR)/run_tests.sh $(BUILD)/tb8 tb8 "$(SIM_PLUSARGS)" $(TB_KNOWN_FAILURES) $(TB_TESTS)
