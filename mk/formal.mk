# Formal proofs with SymbiYosys, and their properties as concurrent SVA under Verilator

FORMAL_BUILD = $(BUILD)/formal
FORMAL_DIR := dv/formal
SBY ?= sby
PROOF_TIMEOUT ?= 900
FORMAL_TWIN_CYCLES := 20000

# Each proof is a harness and a task of its .sby file, which states the mode and depth. Each
# twin is a harness and the file list of the unit that it checks.
FORMAL_PROOFS := sdn:safety sdn:answer sdn:recovery sdn:cover rni:safety rni:cover \
  mtq:answers mtq:epochs mtq:entries mtq:ports mtq:progress mtq:cover
FORMAL_TWINS := sdn:sdn rni:rni mtq:l2

.PHONY: formal
formal:
	@command -v $(SBY) > /dev/null || (echo "formal: $(SBY) is not on PATH"; exit 1)
	@mkdir -p $(FORMAL_BUILD)
	@failed=0; passed=0; total_start=$$(date +%s); \
	for proof in $(FORMAL_PROOFS); do \
	  harness=$${proof%%:*}; task=$${proof#*:}; dir=$(FORMAL_BUILD)/$$harness-$$task; \
	  mode=$$(sed -n "s/^$$task: mode //p" $(FORMAL_DIR)/$$harness.sby); \
	  depth=$$(sed -n "s/^$$task: depth //p" $(FORMAL_DIR)/$$harness.sby); \
	  if [ "$$mode" = prove ]; then \
	    echo "formal: $$harness $$task, unbounded proof"; \
	  else \
	    echo "formal: $$harness $$task, $$mode to depth $$depth"; \
	  fi; \
	  start=$$(date +%s); \
	  status=0; \
	  timeout $(PROOF_TIMEOUT) $(SBY) -f -d $$dir $(FORMAL_DIR)/$$harness.sby $$task \
	    > $(FORMAL_BUILD)/$$harness-$$task.log 2>&1 || status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$status -eq 124 ]; then \
	    result="TIMEOUT after $(PROOF_TIMEOUT) s"; \
	  elif [ -f $$dir/status ]; then \
	    result=$$(cut -d ' ' -f 1 $$dir/status); \
	  else \
	    result=ERROR; \
	  fi; \
	  echo "formal: $$harness $$task: $$result in $$seconds s"; \
	  if [ "$$result" = PASS ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    grep -h "Assert failed\|Unreached cover\|ERROR" $(FORMAL_BUILD)/$$harness-$$task.log \
	      | sed 's/^SBY [0-9:]* /formal:   /' | head -5 || true; \
	  fi; \
	done; \
	for pair in $(FORMAL_TWINS); do \
	  twin=$${pair%%:*}; list=$${pair#*:}; \
	  dir=$(FORMAL_BUILD)/$$twin-tb; mkdir -p $$dir; \
	  echo "formal: building the $$twin properties as concurrent SVA in $$dir"; \
	  start=$$(date +%s); \
	  if ! $(VERILATOR) $(VSIM_FLAGS) --top-module wren_formal_$${twin}_tb \
	      -GCycles=$(FORMAL_TWIN_CYCLES) -F $(RTL)/common.f -F $(RTL)/$$list.f \
	      $(FORMAL_DIR)/wren_formal_$${twin}_bench.sv $(FORMAL_DIR)/wren_formal_$${twin}_tb.sv \
	      -Mdir $$dir -o wren_formal_$${twin}_tb > $$dir/build.log 2>&1; then \
	    tail -n 20 $$dir/build.log; echo "formal: $$twin twin: build failed"; \
	    failed=$$((failed + 1)); continue; \
	  fi; \
	  $$dir/wren_formal_$${twin}_tb $(SIM_PLUSARGS) +verilator+seed+1 2>&1 | tee $$dir/run.log || true; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if grep -q "held for $(FORMAL_TWIN_CYCLES) cycles" $$dir/run.log && \
	     ! grep -q "failed [1-9]" $$dir/run.log && ! grep -qi "assertion failed\|%Error" $$dir/run.log; then \
	    echo "formal: $$twin twin: PASS in $$seconds s"; passed=$$((passed + 1)); \
	  else \
	    echo "formal: $$twin twin: FAIL in $$seconds s"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "formal: $$(( $$(date +%s) - total_start )) s in all"; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
