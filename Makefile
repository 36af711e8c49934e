# Fife-AHCI: lint, test and elaboration. Run from the repository root.
SHELL  := /bin/bash
CFGS   := storage_server boot_drive
RTL_F  := rtl/fa_rtl.f
SV_SRC  = $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)
ELAB    = build/elab

# The independent jobs of lint, elab and formal (each configuration's lint and elaboration,
# each proof) run in parallel, one per CPU this make may use (nproc honours taskset), unless
# -j is given. Other goals (test has its own scheduler; the flow targets) are left alone.
NPROC  := $(shell nproc 2>/dev/null || echo 1)
ifeq ($(filter -j%,$(MAKEFLAGS)),)
ifneq ($(MAKECMDGOALS),)
ifeq ($(filter-out lint% elab% formal%,$(MAKECMDGOALS)),)
MAKEFLAGS += -j$(NPROC) --output-sync=target
endif
endif
endif

LINT_SVA := $(addprefix lint-verilator-sva-,$(CFGS))
LINT_SYN := $(addprefix lint-verilator-syn-,$(CFGS))
LINT_SLANG := $(addprefix lint-slang-,$(CFGS))
ELAB_CFGS := $(addprefix elab-,$(CFGS))

.PHONY: all lint lint-verilator lint-slang lint-format lint-sw test elab formal clean \
  $(LINT_SVA) $(LINT_SYN) $(LINT_SLANG) $(ELAB_CFGS)

all: lint test elab

lint: lint-verilator lint-slang lint-format lint-sw

# Verilator -Wall on each shipped configuration, with assertions (lint/verilator.vlt waives
# only the reset-sampling rule that SVA trips) and without them (no waiver at all).
lint-verilator: $(LINT_SVA) $(LINT_SYN)

$(LINT_SVA): lint-verilator-sva-%:
	@echo "verilator -Wall: fa_ahci_$*"
	@verilator --lint-only -Wall -Irtl/pkg lint/verilator.vlt -f $(RTL_F) --top-module fa_ahci_$*

$(LINT_SYN): lint-verilator-syn-%:
	@echo "verilator -Wall -DSYNTHESIS: fa_ahci_$*"
	@verilator --lint-only -Wall -DSYNTHESIS -Irtl/pkg -f $(RTL_F) --top-module fa_ahci_$*

lint-slang: $(LINT_SLANG)

$(LINT_SLANG): lint-slang-%:
	@echo "slang: fa_ahci_$*"
	@slang -q --error-limit=20 -Irtl/pkg -f $(RTL_F) --top fa_ahci_$*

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
elab: $(ELAB_CFGS)

$(ELAB_CFGS): elab-%:
	@mkdir -p $(ELAB)
	@echo "yosys elab: fa_ahci_$*"
	@sed "s/@TOP@/fa_ahci_$*/g" syn/elab.ys > $(ELAB)/$*.ys
	@TMPDIR=/tmp yosys -q -l $(ELAB)/$*.log -s $(ELAB)/$*.ys > /dev/null || \
	  { echo "elab failed: see $(ELAB)/$*.log"; exit 1; }
	@grep -q "Found and reported 0 problems" $(ELAB)/$*.log || \
	  { echo "elab: check report missing in $(ELAB)/$*.log"; exit 1; }
	@if grep -i "warning" $(ELAB)/$*.log | grep -v "Build succeeded: 0 errors, 0 warnings"; then \
	  echo "elab: unexpected warnings in $(ELAB)/$*.log"; exit 1; fi

# SymbiYosys proofs of the small control blocks, as <folder under dv/formal>/<job>; each job
# runs from its folder and every task must end in PASS. The jobs run in parallel, and sby
# runs a job's tasks in parallel.
FORMAL_JOBS := common/rr_arb common/sync_fifo common/async_fifo axi/axi_idpool axi/axi_outst
FORMAL_RUNS := $(addprefix formal-,$(FORMAL_JOBS))
.PHONY: $(FORMAL_RUNS)

formal: $(FORMAL_RUNS)

$(FORMAL_RUNS): formal-%:
	@fj=$*; d=$${fj%/*}; j=$${fj#*/}; \
	mkdir -p build/formal; rm -rf build/formal/$$j build/formal/$${j}_*; \
	echo "sby: $$fj"; \
	(cd dv/formal/$$d && sby -f --prefix $(CURDIR)/build/formal/$$j $$j.sby > /dev/null) || \
	  { echo "formal $$fj failed: see build/formal/$$j*"; exit 1; }; \
	n=0; for st in build/formal/$${j}_*/status; do \
	  head -n 1 $$st | grep -q '^PASS' || { echo "formal: $$st is not PASS"; exit 1; }; \
	  n=$$((n + 1)); \
	done; [ $$n -gt 0 ] || { echo "formal $$fj: no task ran"; exit 1; }; \
	echo "  $$fj: $$n tasks PASS"

clean:
	rm -rf build

include syn/flow.mk
