# Translation cross-check with QEMU's virt machine

XCHECK_DIR := sw/xcheck
XCHECK_BUILD := $(BUILD)/xcheck
XCHECK_CC := riscv64-unknown-elf-gcc
XCHECK_QEMU := qemu-system-riscv64
XCHECK_PACKAGES := qemu-system-riscv gcc-riscv64-unknown-elf
XCHECK_TIMEOUT := 60
XCHECK_CFLAGS := -march=rv64imac_zicsr_zifencei -mabi=lp64 -mcmodel=medany -O2 -Wall -Wextra -Werror \
  -ffreestanding -fno-builtin -nostdlib -nostartfiles -Wl,--no-warn-rwx-segments
XCHECK_SOURCES := $(XCHECK_DIR)/xcheck_start.S $(XCHECK_DIR)/xcheck_main.c $(XCHECK_DIR)/xcheck_tables.c
XCHECK_HEADERS := $(XCHECK_DIR)/xcheck_tables.h

.PHONY: xcheck xcheck-tools

# The cluster testbench includes the cross-check test
$(BUILD)/tb2/Vtb_top $(BUILD)/tb8/Vtb_top: $(TB_DIR)/wren_tb_xcheck.svh

xcheck-tools:
	@if command -v $(XCHECK_QEMU) > /dev/null && command -v $(XCHECK_CC) > /dev/null; then \
	  echo "xcheck: $(XCHECK_QEMU) and $(XCHECK_CC) found"; \
	else \
	  echo "xcheck: installing $(XCHECK_PACKAGES)"; \
	  export DEBIAN_FRONTEND=noninteractive; \
	  apt-get update -qq && apt-get install -y -qq --no-install-recommends $(XCHECK_PACKAGES) > /dev/null; \
	  command -v $(XCHECK_QEMU) > /dev/null && command -v $(XCHECK_CC) > /dev/null || \
	    { echo "xcheck: FAIL, the tools could not be installed"; exit 1; }; \
	fi

$(XCHECK_BUILD)/xcheck.elf: $(XCHECK_SOURCES) $(XCHECK_HEADERS) $(XCHECK_DIR)/xcheck.ld | xcheck-tools
	@echo "xcheck: building the bare-metal program"
	@mkdir -p $(XCHECK_BUILD)
	$(XCHECK_CC) $(XCHECK_CFLAGS) -T $(XCHECK_DIR)/xcheck.ld -o $@ $(XCHECK_SOURCES)

$(XCHECK_BUILD)/xcheck_tables.txt: $(XCHECK_DIR)/xcheck_image.c $(XCHECK_DIR)/xcheck_tables.c $(XCHECK_HEADERS)
	@echo "xcheck: writing the table image"
	@mkdir -p $(XCHECK_BUILD)
	$(CC) -O2 -Wall -Wextra -Werror -o $(XCHECK_BUILD)/xcheck_image $(XCHECK_DIR)/xcheck_image.c $(XCHECK_DIR)/xcheck_tables.c
	$(XCHECK_BUILD)/xcheck_image $@

# The two-tile testbench is built with coverage, so its data file is named to keep
# it out of the working folder
xcheck: $(XCHECK_BUILD)/xcheck.elf $(XCHECK_BUILD)/xcheck_tables.txt
	@echo "xcheck: running the program on the virt machine, $(XCHECK_TIMEOUT) s limit"
	@rm -f $(XCHECK_BUILD)/uart.log $(XCHECK_BUILD)/xcheck_loads.txt
	@timeout $(XCHECK_TIMEOUT) $(XCHECK_QEMU) -machine virt -cpu rv64,svnapot=on -m 256M -bios none \
	  -kernel $(XCHECK_BUILD)/xcheck.elf -display none -monitor none -serial file:$(XCHECK_BUILD)/uart.log \
	  || { echo "xcheck: FAIL, $(XCHECK_QEMU) exited with $$? (124 is the time limit)"; \
	       cat $(XCHECK_BUILD)/uart.log 2> /dev/null | tail -n 5; exit 1; }
	@echo "xcheck: parsing the UART log"
	@python3 $(XCHECK_DIR)/xcheck_log.py $(XCHECK_BUILD)/uart.log $(XCHECK_BUILD)/xcheck_tables.txt \
	  $(XCHECK_BUILD)/xcheck_loads.txt || { echo "xcheck: FAIL, the UART log did not check out"; exit 1; }
	@$(MAKE) --no-print-directory $(BUILD)/tb2/Vtb_top
	@echo "xcheck: running the cluster test xcheck on two tiles"
	@$(BUILD)/tb2/Vtb_top +test=xcheck +seed=1 +verilator+seed+1 $(SIM_PLUSARGS) \
	  +xcheck_image=$(XCHECK_BUILD)/xcheck_tables.txt +xcheck_loads=$(XCHECK_BUILD)/xcheck_loads.txt \
	  +verilator+coverage+file+$(XCHECK_BUILD)/coverage.dat \
	  > $(XCHECK_BUILD)/tb2.log 2>&1 || true
	@grep "xcheck:" $(XCHECK_BUILD)/tb2.log || true
	@if grep -q '^1 passed, 0 failed$$' $(XCHECK_BUILD)/tb2.log; then \
	  echo "xcheck: PASS, tile, reference model and QEMU agree on every load"; \
	else \
	  tail -n 20 $(XCHECK_BUILD)/tb2.log; \
	  echo "xcheck: FAIL, see $(XCHECK_BUILD)/tb2.log"; exit 1; \
	fi
