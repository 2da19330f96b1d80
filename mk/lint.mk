# Lint and elaboration of the whole tile

TOP ?= wren_tile
TILE_F := $(RTL)/tile.f
YOSYS_STACK_KB ?= 262144

.PHONY: lint-verilator lint-slang lint-format
lint: lint-verilator lint-slang lint-format
	@echo "lint: passed"

lint-verilator:
	@echo "lint: verilator -Wall on $(TOP)"
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -F $(TILE_F)

lint-slang:
	@echo "lint: slang on $(TOP)"
	$(SLANG) --top $(TOP) -F $(TILE_F) --error-limit=50

# Check every shipped source against Verible's default style
VERIBLE_FORMAT ?= verible-verilog-format
lint-format:
	@echo "lint: $(VERIBLE_FORMAT) --verify on the sources of $(TILE_F)"
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "lint: FAIL, $(VERIBLE_FORMAT) not found"; exit 1; }
	@cd $(RTL) && files=$$(awk '/^-F/ { system("cat " $$2); next } { print }' $(notdir $(TILE_F)) | grep -v '^-' | sort -u); \
	  [ -n "$$files" ] || { echo "lint: FAIL, no sources listed in $(TILE_F)"; exit 1; }; \
	  bad=0; count=0; \
	  for f in $$files; do \
	    count=$$((count + 1)); \
	    $(VERIBLE_FORMAT) --verify "$$f" > /dev/null 2>&1 || { echo "lint: $(RTL)/$$f is not formatted"; bad=1; }; \
	  done; \
	  [ $$bad -eq 0 ] || exit 1; \
	  echo "lint: $$count sources formatted"

elab:
	@echo "elab: yosys read_slang on $(TOP)"
	@mkdir -p $(BUILD)/elab
	@# Assertions are checked by Verilator and slang, the netlist checks here need only the logic
	@# Yosys's worker threads size their stacks from the stack limit, and the loop check on
	@# the flat tile overflowed one, so the limit is raised as far as the hard limit allows.
	ulimit -s $(YOSYS_STACK_KB) 2>/dev/null || ulimit -s $$(ulimit -H -s); \
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -p "\
	  read_slang --ignore-assertions --top $(TOP) -F $(TILE_F); \
	  hierarchy -check -top $(TOP); \
	  proc; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  flatten; \
	  opt_clean; \
	  check -assert -initdrv"
	@echo "elab: no latch, loop, undriven or multiply driven net in $(TOP)"
