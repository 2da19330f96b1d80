# Synthesis and timing on ASAP7

SYN_BUILD := $(BUILD)/syn
SYN_CONFIG := $(abspath syn/config.mk)
SYN_STA := $(abspath syn/sta.tcl)
SYN_NICE ?= nice -n 10
UNIT ?=

.PHONY: synth synth-unit pnr pnr-unit pnr-gate gate-synth gate-test

# Find the file list of a unit
SYN_UNIT_LIST = $(notdir $(shell grep -l '/$(UNIT)\.sv$$' $(RTL)/*.f))

# Expand a file list, following -F and -f to nested lists
define syn_expand
expand() { \
  local list=$$1; \
  local dir; \
  dir=$$(dirname "$$list"); \
  while read -r first second rest || [ -n "$$first" ]; do \
    case "$$first" in \
      "" | //* | \#*) ;; \
      -F | -f) expand "$$dir/$$second" ;; \
      -* | +*) echo "synth: cannot read '$$first' in $$list" >&2; return 1 ;; \
      *) realpath -e "$$dir/$$first" ;; \
    esac; \
  done < "$$list"; \
}
endef

# Snapshot the RTL into a run folder and list its files
# $(1) run folder, $(2) file lists in rtl/, $(3) message prefix
define syn_snapshot
	@echo "$(3): copying $(RTL) to $(1)/rtl"
	@rm -rf $(1)/rtl
	@mkdir -p $(1)
	@cp -r $(RTL) $(1)/rtl
	@echo "$(3): expanding $(2)"
	@$(syn_expand); \
	  for list in $(2); do expand $(1)/rtl/$$list; done \
	  > $(1)/files.txt
	@echo "$(3): $$(wc -l < $(1)/files.txt) files, log in $(1)/flow.log"
endef

# Snapshot the RTL, synthesize one top and time it
# $(1) top module, $(2) file lists in rtl/
define syn_run
	$(call syn_snapshot,$(SYN_BUILD)/$(1),$(2),synth)
	@echo "synth: running the flow's synth step on $(1)"
	@env -u MAKEFLAGS -u MFLAGS $(SYN_NICE) $(MAKE) -f $$FLOW_HOME/Makefile \
	  DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(abspath $(SYN_BUILD)/$(1)) \
	  SYN_TOP=$(1) SYN_FILE_LIST=$(abspath $(SYN_BUILD)/$(1)/files.txt) \
	  synth > $(SYN_BUILD)/$(1)/flow.log 2>&1 \
	  || { tail -n 30 $(SYN_BUILD)/$(1)/flow.log; echo "synth: $(1) failed"; exit 1; }
	@echo "synth: timing $(1) at the WC corner"
	@env -u MAKEFLAGS -u MFLAGS $(SYN_NICE) $(MAKE) -f $$FLOW_HOME/Makefile \
	  DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(abspath $(SYN_BUILD)/$(1)) \
	  SYN_TOP=$(1) SYN_FILE_LIST=$(abspath $(SYN_BUILD)/$(1)/files.txt) \
	  SYN_REPORT_DIR=$(abspath $(SYN_BUILD)/$(1)) \
	  RUN_SCRIPT=$(SYN_STA) RUN_LOG_NAME_STEM=sta \
	  run > $(SYN_BUILD)/$(1)/sta.log 2>&1 \
	  || { tail -n 30 $(SYN_BUILD)/$(1)/sta.log; echo "synth: timing $(1) failed"; exit 1; }
	@cp $(SYN_BUILD)/$(1)/reports/asap7/$(1)/base/synth_stat.txt $(SYN_BUILD)/$(1)/
	@cat $(SYN_BUILD)/$(1)/summary.txt
	@echo "synth: $(1) done, reports in $(SYN_BUILD)/$(1)"
endef

synth:
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(call syn_run,wren_tile,tile.f)
	@grep -q '^unit_check PASS' $(SYN_BUILD)/wren_tile/summary.txt \
	  || { echo "synth: FAIL paths between units, see $(SYN_BUILD)/wren_tile/units.rpt"; exit 1; }

synth-unit:
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT=<module>"; exit 1; }
	@test -n "$(SYN_UNIT_LIST)" || { echo "synth-unit: no file list in $(RTL) names $(UNIT).sv"; exit 1; }
	$(call syn_run,$(UNIT),common.f $(filter-out common.f,$(SYN_UNIT_LIST)))

# Place and route at the layout build

# The tile at the layout build maps to about 231,000 cells, past the router's
# budget of 40,000, so each unit is laid out as its own top, smallest first.
PNR_BUILD := $(BUILD)/pnr
PNR_PARAMS := Cfg WrenCfgLayout
PNR_UNITS := wren_axi wren_ras wren_pwc wren_csr wren_mtq wren_ptw wren_sdn \
  wren_rni wren_l1i wren_l2s wren_l1d
PNR_STAGES := synth floorplan place cts route
PNR_CORES ?= 3
PNR_CHECK := $(abspath syn/pnr_check.tcl)
PNR_CELLS = $$FLOW_HOME/platforms/asap7/verilog/stdcell
GATE_DIR := dv/gate
GATE_RAMS := $(GATE_DIR)/fakeram7_64x256.v $(GATE_DIR)/fakeram7_256x256.v
GATE_FILES := $(GATE_RAMS) $(GATE_DIR)/wren_gate_tb.sv
GATE_NETLIST := $(PNR_BUILD)/wren_tile/results/asap7/wren_tile/base/1_2_yosys.v
IVERILOG ?= iverilog
VVP ?= vvp

# Ring test of the netlist beside RTL tiles, built like the cluster testbench
GATE_RING_BUILD := $(BUILD)/gate
GATE_RING_FILES := $(addprefix dv/tb/,wren_tb_pkg.sv wren_tb_ptb_pkg.sv wren_tb_ref_pkg.sv wren_tb_core.sv \
  wren_tb_axi_mem.sv wren_tb_cluster.sv wren_tb_apb.sv) $(GATE_RAMS) $(GATE_DIR)/wren_gate_tile.sv \
  $(GATE_DIR)/wren_gate_ring_tb.sv
GATE_CELLS = $(PNR_CELLS)/asap7sc7p5t_AO_RVT_TT_201020.v $(PNR_CELLS)/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  $(PNR_CELLS)/asap7sc7p5t_OA_RVT_TT_201020.v $(PNR_CELLS)/asap7sc7p5t_SIMPLE_RVT_TT_201020.v $(PNR_CELLS)/empty.v \
  $(GATE_DIR)/wren_gate_flops.v
GATE_BUILD_JOBS ?= 2
GATE_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
GATE_SEED ?= 1
GATE_VERILATE_FLAGS = $(filter-out --binary,$(VSIM_FLAGS)) --cc --exe --main --output-groups 0 \
  --timescale 1ns/10ps -Wno-SPECIFYIGN --prefix Vgate

# Run one target of the flow at the layout build
# $(1) top module
define pnr_flow
env -u MAKEFLAGS -u MFLAGS $(SYN_NICE) $(MAKE) -f $$FLOW_HOME/Makefile \
  DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(abspath $(PNR_BUILD)/$(1)) \
  SYN_TOP=$(1) SYN_FILE_LIST=$(abspath $(PNR_BUILD)/$(1)/files.txt) \
  "SYN_PARAMS=$(PNR_PARAMS)" NUM_CORES=$(PNR_CORES)
endef

pnr:
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@failed=""; \
	  $(MAKE) --no-print-directory pnr-gate || failed="$$failed wren_tile(gate)"; \
	  $(MAKE) --no-print-directory gate-test || failed="$$failed wren_tile(ring)"; \
	  for unit in $(PNR_UNITS); do \
	    $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || failed="$$failed $$unit"; \
	  done; \
	  echo "pnr: figures of each unit"; \
	  for unit in $(PNR_UNITS); do \
	    echo "pnr: $$unit $$(tr '\n' ' ' < $(PNR_BUILD)/$$unit/figures.txt 2>/dev/null)"; \
	  done; \
	  if [ -n "$$failed" ]; then echo "pnr: FAIL$$failed"; exit 1; fi; \
	  echo "pnr: every unit and both gate-level tests passed"

# Lay out one unit to detailed route and check it
pnr-unit:
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(UNIT)" || { echo "pnr-unit: give UNIT=<module>"; exit 1; }
	@test -n "$(SYN_UNIT_LIST)" || { echo "pnr-unit: no file list in $(RTL) names $(UNIT).sv"; exit 1; }
	@echo "pnr: $(UNIT) with $(PNR_PARAMS), fresh run in $(PNR_BUILD)/$(UNIT)"
	@rm -rf $(PNR_BUILD)/$(UNIT)
	$(call syn_snapshot,$(PNR_BUILD)/$(UNIT),common.f $(filter-out common.f,$(SYN_UNIT_LIST)),pnr)
	@start=$$(date +%s); \
	  for stage in $(PNR_STAGES); do \
	    echo "pnr: $(UNIT) $$stage started at $$(date -u +%H:%M:%S)"; \
	    $(call pnr_flow,$(UNIT)) $$stage >> $(PNR_BUILD)/$(UNIT)/flow.log 2>&1 \
	      || { tail -n 30 $(PNR_BUILD)/$(UNIT)/flow.log; echo "pnr: FAIL $(UNIT) $$stage"; exit 1; }; \
	    echo "pnr: $(UNIT) $$stage done, $$(( $$(date +%s) - start )) s so far"; \
	  done; \
	  echo $$(( $$(date +%s) - start )) > $(PNR_BUILD)/$(UNIT)/run_seconds.txt
	@echo "pnr: $(UNIT) extracting parasitics and timing at WC and BC"
	@$(call pnr_flow,$(UNIT)) PNR_REPORT_DIR=$(abspath $(PNR_BUILD)/$(UNIT)) RUN_SCRIPT=$(PNR_CHECK) \
	  RUN_LOG_NAME_STEM=pnr_check run > $(PNR_BUILD)/$(UNIT)/check.log 2>&1 \
	  || { tail -n 30 $(PNR_BUILD)/$(UNIT)/check.log; echo "pnr: FAIL $(UNIT) check did not run"; exit 1; }
	@bash syn/pnr_check.sh $(PNR_BUILD)/$(UNIT) $(UNIT)

# Synthesize the tile at the layout build
gate-synth:
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@echo "pnr: wren_tile with $(PNR_PARAMS), fresh synthesis in $(PNR_BUILD)/wren_tile"
	@rm -rf $(PNR_BUILD)/wren_tile
	$(call syn_snapshot,$(PNR_BUILD)/wren_tile,tile.f,pnr)
	@echo "pnr: wren_tile synth started at $$(date -u +%H:%M:%S)"
	@$(call pnr_flow,wren_tile) synth >> $(PNR_BUILD)/wren_tile/flow.log 2>&1 \
	  || { tail -n 30 $(PNR_BUILD)/wren_tile/flow.log; echo "pnr: FAIL wren_tile synth"; exit 1; }
	@awk '/design hierarchy/ { tree = 1 } tree && / cells$$/ { print "pnr: wren_tile maps to " $$1 " cells"; \
	  found = 1; exit } END { if (!found) exit 1 }' $(PNR_BUILD)/wren_tile/reports/asap7/wren_tile/base/synth_stat.txt \
	  || { echo "pnr: FAIL no cell count for wren_tile"; exit 1; }
	@test -s $(GATE_NETLIST) || { echo "pnr: FAIL no netlist for wren_tile"; exit 1; }

# Run the synthesized tile alone from unknown state
pnr-gate: gate-synth
	@command -v $(IVERILOG) > /dev/null || { echo "pnr: $(IVERILOG) is not installed"; exit 1; }
	@echo "pnr: building the gate-level test"
	@$(IVERILOG) -g2012 -o $(PNR_BUILD)/wren_tile/gate.vvp -s wren_gate_tb $(PNR_CELLS)/*RVT*.v \
	  $(PNR_CELLS)/empty.v $(GATE_FILES) $(GATE_NETLIST) \
	  > $(PNR_BUILD)/wren_tile/gate_build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(PNR_BUILD)/wren_tile/gate_build.log | tail -n 30; \
	       echo "pnr: FAIL gate-level build"; exit 1; }
	@! grep -v 'sorry: ifnone' $(PNR_BUILD)/wren_tile/gate_build.log | grep -i -E 'warning|error' \
	  || { echo "pnr: FAIL gate-level build warnings above"; exit 1; }
	@echo "pnr: running the gate-level test from unknown state"
	@$(VVP) -n $(PNR_BUILD)/wren_tile/gate.vvp | tee $(PNR_BUILD)/wren_tile/gate.log
	@grep -q '^gate: PASS$$' $(PNR_BUILD)/wren_tile/gate.log || { echo "pnr: FAIL gate-level test"; exit 1; }

# Run the synthesized tile on a ring with seven RTL tiles. The netlist of
# make pnr-gate is reused when it was synthesized from the RTL as it is now.
# Its top is renamed, because the RTL tiles' module has the same name.
# The library's flop cells are built from primitive tables, and with them
# Verilator passed 6.6 GB on the netlist's 33,000 flops, so dv/gate models
# the two flop cells that the netlist uses. Every other cell is read from
# the library.
gate-test:
	@test -n "$$FLOW_HOME" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@command -v $(VERILATOR) > /dev/null || { echo "gate: $(VERILATOR) is not installed"; exit 1; }
	@if [ -s $(GATE_NETLIST) ] && diff -rq $(RTL) $(PNR_BUILD)/wren_tile/rtl > /dev/null 2>&1; then \
	  echo "gate: reusing the netlist in $(PNR_BUILD)/wren_tile, synthesized from the same RTL"; \
	else \
	  echo "gate: no netlist of the current RTL, synthesizing"; \
	  $(MAKE) --no-print-directory gate-synth; \
	fi
	@mkdir -p $(GATE_RING_BUILD)
	@echo "gate: renaming the netlist's top to wren_gate_netlist"
	@sed -E 's/^module wren_tile\(/module wren_gate_netlist(/' $(GATE_NETLIST) > $(GATE_RING_BUILD)/wren_gate_netlist.v.new
	@test "$$(grep -c '^module wren_gate_netlist(' $(GATE_RING_BUILD)/wren_gate_netlist.v.new)" = 1 \
	  || { echo "gate: FAIL the netlist has no single top module wren_tile"; exit 1; }
	@cmp -s $(GATE_RING_BUILD)/wren_gate_netlist.v.new $(GATE_RING_BUILD)/wren_gate_netlist.v \
	  || mv $(GATE_RING_BUILD)/wren_gate_netlist.v.new $(GATE_RING_BUILD)/wren_gate_netlist.v
	@rm -f $(GATE_RING_BUILD)/wren_gate_netlist.v.new
	@if [ -f $(GATE_RING_BUILD)/Vgate.mk ] && [ -z "$$(find $(RTL) dv/tb $(GATE_DIR) $(GATE_CELLS) \
	  $(GATE_RING_BUILD)/wren_gate_netlist.v -type f -newer $(GATE_RING_BUILD)/Vgate.mk | head -n 1)" ]; then \
	  echo "gate: the verilated model in $(GATE_RING_BUILD) is newer than every source, not verilating again"; \
	else \
	  echo "gate: verilating the netlist, seven RTL tiles and the cluster models in $(GATE_RING_BUILD)"; \
	  rm -f $(GATE_RING_BUILD)/Vgate.mk; \
	  $(TIME) -v -o $(GATE_RING_BUILD)/verilate.time \
	    $(VERILATOR) $(GATE_VERILATE_FLAGS) --top-module wren_gate_ring_tb +incdir+dv/tb -F $(RTL)/tile.f \
	    $(GATE_RING_FILES) $(GATE_CELLS) $(GATE_RING_BUILD)/wren_gate_netlist.v \
	    --Mdir $(GATE_RING_BUILD) -o Vgate > $(GATE_RING_BUILD)/build.log 2>&1 \
	    || { grep -E '^%Error' $(GATE_RING_BUILD)/build.log | head -n 30; echo "gate: FAIL verilating"; exit 1; }; \
	fi
	@! grep -A 3 -E '^%Warning.*($(GATE_DIR)/|wren_gate_netlist)' $(GATE_RING_BUILD)/build.log \
	  || { echo "gate: FAIL warnings above on the netlist or its wrapper"; exit 1; }
	@echo "gate: compiling $$(ls $(GATE_RING_BUILD)/*.cpp | wc -l) files, $(GATE_BUILD_JOBS) at a time"
	@$(TIME) -v -o $(GATE_RING_BUILD)/compile.time \
	  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C $(GATE_RING_BUILD) -f Vgate.mk -j $(GATE_BUILD_JOBS) $(GATE_OPT) \
	  > $(GATE_RING_BUILD)/compile.log 2>&1 || { tail -n 30 $(GATE_RING_BUILD)/compile.log; echo "gate: FAIL compiling"; exit 1; }
	@for step in verilate compile; do \
	  echo "gate: last $$step step took" \
	    "$$(awk '/Elapsed \(wall/ {print $$NF}' $(GATE_RING_BUILD)/$$step.time)," \
	    "largest process $$(awk '/Maximum resident/ {printf "%.2f GB", $$NF / 1048576}' $(GATE_RING_BUILD)/$$step.time)"; \
	done
	@echo "gate: running the ring test, seed $(GATE_SEED)"
	@$(GATE_RING_BUILD)/Vgate $(SIM_PLUSARGS) +seed=$(GATE_SEED) | tee $(GATE_RING_BUILD)/run.log
	@grep -q '^TEST gate_ring tiles 8 seed $(GATE_SEED): PASS$$' $(GATE_RING_BUILD)/run.log \
	  || { echo "gate: FAIL ring test"; exit 1; }
	@echo "gate: ring test passed"
