# Formal proofs with SymbiYosys, and their properties as concurrent SVA under Verilator

FORMAL_BUILD = $(BUILD)/formal
FORMAL_DIR := dv/formal
SBY ?= sby
PROOF_TIMEOUT ?= 900
FORMAL_JOBS ?= 2
FORMAL_TWIN_CYCLES := 20000

# Each proof is a harness and a task of its .sby file, which states the mode and depth. The
# longest proofs come first, so that two jobs finish close together. Each twin is a harness and
# the file list of the unit that it checks.
FORMAL_PROOFS := sdn:remote sdn:safety sdn:remote_cover rni:safety sdn:answer mtq:progress \
  sdn:silent sdn:recovery sdn:silent_cover sdn:cover mtq:outstanding mtq:entries mtq:answers \
  mtq:epochs mtq:cover rni:cover mtq:ports
FORMAL_TWINS := sdn:sdn rni:rni mtq:l2

FORMAL_PROOF_RUNS := $(addprefix formal-proof-,$(subst :,.,$(FORMAL_PROOFS)))
FORMAL_TWIN_RUNS := $(addprefix formal-twin-,$(subst :,.,$(FORMAL_TWINS)))

.PHONY: formal formal-runs $(FORMAL_PROOF_RUNS) $(FORMAL_TWIN_RUNS)

# Run every proof and twin, then pass only if each one left a PASS result. A proof that runs out
# of time, ends undecided or leaves no result fails the target.
formal:
	@command -v $(SBY) > /dev/null || (echo "formal: $(SBY) is not on PATH"; exit 1)
	@command -v $(VERILATOR) > /dev/null || (echo "formal: $(VERILATOR) is not on PATH"; exit 1)
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.result
	@start=$$(date +%s); \
	echo "formal: $(words $(FORMAL_PROOFS)) proofs and $(words $(FORMAL_TWINS)) twins, $(FORMAL_JOBS) at a time"; \
	$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) formal-runs || true; \
	passed=0; failed=0; \
	for run in $(subst :,-,$(FORMAL_PROOFS)) $(addsuffix -twin,$(foreach pair,$(FORMAL_TWINS),$(firstword $(subst :, ,$(pair))))); do \
	  if [ -f $(FORMAL_BUILD)/$$run.result ]; then \
	    line=$$(cat $(FORMAL_BUILD)/$$run.result); \
	  else \
	    line="$$run: NO RESULT"; \
	  fi; \
	  echo "formal: $$line"; \
	  case "$$line" in *": PASS "*) passed=$$((passed + 1));; *) failed=$$((failed + 1));; esac; \
	done; \
	echo "formal: $$(( $$(date +%s) - start )) s in all"; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

formal-runs: $(FORMAL_PROOF_RUNS) $(FORMAL_TWIN_RUNS)

# Copy the .sby file with the time limit added, so that SymbiYosys stops its own solvers and
# reports TIMEOUT. The outer limit only catches a hung front end. SymbiYosys runs without the
# make jobserver, because it would otherwise wait for job slots that the other proof holds.
$(FORMAL_PROOF_RUNS): formal-proof-%:
	@harness=$(firstword $(subst ., ,$*)); task=$(lastword $(subst ., ,$*)); \
	name=$$harness-$$task; dir=$(FORMAL_BUILD)/$$name; \
	mode=$$(sed -n "s/^$$task: mode //p" $(FORMAL_DIR)/$$harness.sby); \
	depth=$$(sed -n "s/^$$task: depth //p" $(FORMAL_DIR)/$$harness.sby); \
	if [ "$$mode" = prove ]; then \
	  what="unbounded proof"; [ -n "$$depth" ] && what="unbounded proof, induction depth $$depth"; \
	else \
	  what="$$mode to depth $$depth"; \
	fi; \
	echo "formal: $$harness $$task, $$what, started"; \
	sed "/^\[options\]/a timeout $(PROOF_TIMEOUT)" $(FORMAL_DIR)/$$harness.sby \
	  > $(FORMAL_BUILD)/$$name.sby; \
	start=$$(date +%s); status=0; \
	timeout --kill-after=30 $$(( $(PROOF_TIMEOUT) + 120 )) \
	  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(SBY) -j 1 -f -d $$dir $(FORMAL_BUILD)/$$name.sby $$task \
	  > $(FORMAL_BUILD)/$$name.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	result=$$(sed -n 's/.*\] DONE (\([A-Z]*\).*/\1/p' $(FORMAL_BUILD)/$$name.log | tail -n 1); \
	if [ $$status -eq 124 ] || [ $$status -eq 137 ] || \
	   grep -q "Reached TIMEOUT" $(FORMAL_BUILD)/$$name.log; then \
	  result="TIMEOUT"; \
	elif [ -z "$$result" ]; then \
	  result=ERROR; \
	fi; \
	echo "$$harness $$task ($$what): $$result in $$seconds s" > $(FORMAL_BUILD)/$$name.result; \
	echo "formal: $$harness $$task: $$result in $$seconds s"; \
	if [ "$$result" != PASS ]; then \
	  grep -h -e "Assert failed" -e "failed assertion" -e "Unreached cover" -e "unreached cover" \
	    -e ERROR -e TIMEOUT -e UNKNOWN $(FORMAL_BUILD)/$$name.log \
	    | sed 's/^SBY [0-9:]* /formal:   /' | head -5 || true; \
	fi

# Build each twin with Verilator and run it with random choices and resets
$(FORMAL_TWIN_RUNS): formal-twin-%:
	@twin=$(firstword $(subst ., ,$*)); list=$(lastword $(subst ., ,$*)); \
	dir=$(FORMAL_BUILD)/$$twin-tb; mkdir -p $$dir; \
	echo "formal: building the $$twin properties as concurrent SVA in $$dir"; \
	start=$$(date +%s); result=FAIL; \
	if $(VERILATOR) $(VSIM_FLAGS) --top-module wren_formal_$${twin}_tb \
	    -GCycles=$(FORMAL_TWIN_CYCLES) -F $(RTL)/common.f -F $(RTL)/$$list.f \
	    $(FORMAL_DIR)/wren_formal_$${twin}_bench.sv $(FORMAL_DIR)/wren_formal_$${twin}_tb.sv \
	    -Mdir $$dir -o wren_formal_$${twin}_tb > $$dir/build.log 2>&1; then \
	  $$dir/wren_formal_$${twin}_tb $(SIM_PLUSARGS) +verilator+seed+1 > $$dir/run.log 2>&1 || true; \
	  sed 's/^/formal:   /' $$dir/run.log | grep "wren_formal_$${twin}_tb:" || true; \
	  unexpected=0; \
	  for property in $$(sed -n 's/.*: \([A-Za-z]*\) failed [1-9][0-9]* times/\1/p' $$dir/run.log); do \
	    if grep -q "^$$twin $$property " $(FORMAL_DIR)/known_failures.txt; then \
	      echo "formal:   $$twin twin: $$property is a known failure"; \
	    else \
	      unexpected=1; \
	    fi; \
	  done; \
	  if grep -q "held for $(FORMAL_TWIN_CYCLES) cycles" $$dir/run.log && [ $$unexpected -eq 0 ] && \
	     ! grep -qi "assertion failed\|%Error" $$dir/run.log; then \
	    result=PASS; \
	  fi; \
	else \
	  tail -n 20 $$dir/build.log; echo "formal: $$twin twin: build failed"; \
	fi; \
	seconds=$$(( $$(date +%s) - start )); \
	echo "$$twin twin ($(FORMAL_TWIN_CYCLES) cycles): $$result in $$seconds s" \
	  > $(FORMAL_BUILD)/$$twin-twin.result; \
	echo "formal: $$twin twin: $$result in $$seconds s"
