# Wrentham-TLB build and test

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD ?= build
RTL ?= rtl
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
TIME ?= /usr/bin/time

# Simulation options shared by every testbench, two build jobs each because
# make runs several testbench builds at once
VSIM_FLAGS := --binary --timing --assert -j 2 -O2 \
  --x-assign unique --x-initial unique -Wno-fatal
SIM_PLUSARGS := +verilator+rand+reset+2

TESTS :=
MUTANT_UNITS :=

.PHONY: all lint test elab model mutants clean
all: lint test elab

include $(sort $(wildcard mk/*.mk))

# Start the cluster testbenches first, because their builds and runs take longest
test: $(filter test-top%,$(TESTS)) $(filter-out test-top%,$(TESTS))
	@echo "test: $(words $(TESTS)) test groups passed"

# The unit testbenches of make test alone, which CI runs beside the cluster testbenches
.PHONY: test-units
test-units: $(filter-out test-top%,$(TESTS))
	@echo "test-units: $(words $(filter-out test-top%,$(TESTS))) test groups passed"

clean:
	rm -rf $(BUILD)
