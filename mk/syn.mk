# Synthesis and timing on ASAP7

SYN_BUILD := $(BUILD)/syn
SYN_CONFIG := $(abspath syn/config.mk)
SYN_STA := $(abspath syn/sta.tcl)
SYN_NICE ?= nice -n 10
UNIT ?=

.PHONY: synth synth-unit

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

# Snapshot the RTL, synthesize one top and time it
# $(1) top module, $(2) file lists in rtl/
define syn_run
	@echo "synth: copying $(RTL) to $(SYN_BUILD)/$(1)/rtl"
	@rm -rf $(SYN_BUILD)/$(1)/rtl
	@mkdir -p $(SYN_BUILD)/$(1)
	@cp -r $(RTL) $(SYN_BUILD)/$(1)/rtl
	@echo "synth: expanding $(2)"
	@$(syn_expand); \
	  for list in $(2); do expand $(SYN_BUILD)/$(1)/rtl/$$list; done \
	  > $(SYN_BUILD)/$(1)/files.txt
	@echo "synth: $$(wc -l < $(SYN_BUILD)/$(1)/files.txt) files, log in $(SYN_BUILD)/$(1)/flow.log"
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

synth-unit:
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT=<module>"; exit 1; }
	@test -n "$(SYN_UNIT_LIST)" || { echo "synth-unit: no file list in $(RTL) names $(UNIT).sv"; exit 1; }
	$(call syn_run,$(UNIT),common.f $(filter-out common.f,$(SYN_UNIT_LIST)))
