# Lint and elaboration of the whole tile

TOP ?= wren_tile
TILE_F := $(RTL)/tile.f
YOSYS_STACK_KB ?= 262144

.PHONY: lint-verilator lint-slang
lint: lint-verilator lint-slang
	@echo "lint: passed"

lint-verilator:
	@echo "lint: verilator -Wall on $(TOP)"
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -F $(TILE_F)

lint-slang:
	@echo "lint: slang on $(TOP)"
	$(SLANG) --top $(TOP) -F $(TILE_F) --error-limit=50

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
