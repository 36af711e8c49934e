# Fife-AHCI: lint, test and elaboration. Run from the repository root.
SHELL  := /bin/bash
CFGS   := storage_server boot_drive
RTL_F  := rtl/fa_rtl.f
SV_SRC  = $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)
ELAB    = build/elab

.PHONY: all lint lint-verilator lint-slang lint-format lint-sw test elab formal clean

all: lint test elab

lint: lint-verilator lint-slang lint-format lint-sw

# Verilator -Wall on each shipped configuration, with assertions (lint/verilator.vlt waives
# only the reset-sampling rule that SVA trips) and without them (no waiver at all).
lint-verilator:
	@set -e; for c in $(CFGS); do \
	  echo "verilator -Wall: fa_ahci_$$c"; \
	  verilator --lint-only -Wall -Irtl/pkg lint/verilator.vlt -f $(RTL_F) \
	    --top-module fa_ahci_$$c; \
	  verilator --lint-only -Wall -DSYNTHESIS -Irtl/pkg -f $(RTL_F) --top-module fa_ahci_$$c; \
	done

lint-slang:
	@set -e; for c in $(CFGS); do \
	  echo "slang: fa_ahci_$$c"; \
	  slang -q --error-limit=20 -Irtl/pkg -f $(RTL_F) --top fa_ahci_$$c; \
	done

lint-format:
	@echo "verible format check: $(words $(SV_SRC)) files"
	@bad=0; for f in $(SV_SRC); do \
	  verible-verilog-format --flagfile=lint/verible_format.flags --verify $$f \
	    >/dev/null 2>&1 || { echo "not formatted: $$f"; bad=1; }; \
	done; exit $$bad

# C driver (with the register header it includes) and its DPI-C glue: C99 as shipped, and
# C++ as the testbench compiles them (Verilator builds .c files with its C++ compiler);
# any warning fails.
SW_C     := sw/fa_ahci_drv.c dv/tests/sw_drv/fa_sw_drv_dpi.c
SW_FLAGS := -O2 -Wall -Wextra -Werror
lint-sw:
	@mkdir -p build/lint-sw
	@echo "gcc -std=c99 and g++ -std=c++17: sw/ and the DPI-C glue"
	@set -e; for f in $(SW_C); do \
	  o=build/lint-sw/$$(basename $$f .c); \
	  gcc -std=c99 -pedantic $(SW_FLAGS) -c $$f -o $$o.o; \
	  g++ -std=c++17 -x c++ $(SW_FLAGS) -c $$f -o $$o.cxx.o; \
	done

test:
	python3 dv/run_tests.py

# Yosys reads the whole design per configuration; `check -assert` fails on a combinational
# loop, an undriven or a multiply driven net; the latch select fails on any latch; any
# warning in the log fails the run.
elab:
	@mkdir -p $(ELAB)
	@set -e; for c in $(CFGS); do \
	  echo "yosys elab: fa_ahci_$$c"; \
	  sed "s/@TOP@/fa_ahci_$$c/g" syn/elab.ys > $(ELAB)/$$c.ys; \
	  TMPDIR=/tmp yosys -q -l $(ELAB)/$$c.log -s $(ELAB)/$$c.ys > /dev/null || \
	    { echo "elab failed: see $(ELAB)/$$c.log"; exit 1; }; \
	  grep -q "Found and reported 0 problems" $(ELAB)/$$c.log || \
	    { echo "elab: check report missing in $(ELAB)/$$c.log"; exit 1; }; \
	  if grep -i "warning" $(ELAB)/$$c.log | grep -v "Build succeeded: 0 errors, 0 warnings"; then \
	    echo "elab: unexpected warnings in $(ELAB)/$$c.log"; exit 1; fi; \
	done

# SymbiYosys proofs of the small control blocks, as <folder under dv/formal>/<job>; each job
# runs from its folder and every task must end in PASS.
FORMAL_JOBS := common/rr_arb common/sync_fifo common/async_fifo axi/axi_idpool axi/axi_outst
formal:
	@rm -rf build/formal; mkdir -p build/formal
	@set -e; for fj in $(FORMAL_JOBS); do \
	  d=$${fj%/*}; j=$${fj#*/}; \
	  echo "sby: $$fj"; \
	  (cd dv/formal/$$d && sby -f --prefix $(CURDIR)/build/formal/$$j $$j.sby > /dev/null) || \
	    { echo "formal $$fj failed: see build/formal/$$j*"; exit 1; }; \
	  n=0; for st in build/formal/$${j}_*/status; do \
	    head -n 1 $$st | grep -q '^PASS' || { echo "formal: $$st is not PASS"; exit 1; }; \
	    n=$$((n + 1)); \
	  done; [ $$n -gt 0 ] || { echo "formal $$fj: no task ran"; exit 1; }; \
	  echo "  $$n tasks PASS"; \
	done

clean:
	rm -rf build

include syn/flow.mk
