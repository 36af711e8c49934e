# OpenROAD flow settings shared by every configuration (included by syn/config_<cfg>.mk).
#
# Set by the including file: FA_CFG_PARAM, the fa_pkg configuration constant. Set on the
# command line by syn/flow.mk: FA_TOP, the module to build (a shipped top or any unit).
FA_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
FA_ROOT := $(abspath $(FA_SYN_DIR)/..)

# The RTL: every file of rtl/fa_rtl.f (nested -f lists expanded) plus the synthesis wrappers.
FA_RTL_FILES := $(shell cd $(FA_ROOT) && sh -c 'rd() { while read -r a b; do case "$$a" in \
  (-f) rd "$$b";; (+incdir*|""|//*) ;; (*) echo "$(FA_ROOT)/$$a";; esac; done < "$$1"; }; \
  rd rtl/fa_rtl.f')

# Units with type parameters are built through a wrapper that binds the types from CFG.
FA_WRAPPED_UNITS := fa_axi_arb fa_regs
FA_TOP ?= fa_ahci_storage_server

export PLATFORM = asap7
export DESIGN_NAME = $(if $(filter $(FA_TOP),$(FA_WRAPPED_UNITS)),$(FA_TOP)_syn,$(FA_TOP))
export DESIGN_NICKNAME = $(FA_TOP)
export VERILOG_FILES = $(FA_RTL_FILES) $(FA_SYN_DIR)/fa_axi_arb_syn.sv $(FA_SYN_DIR)/fa_regs_syn.sv \
  $(FA_SYN_DIR)/fa_port_proxy_syn.sv
export VERILOG_INCLUDE_DIRS = $(FA_ROOT)/rtl/pkg
export VERILOG_DEFINES = -DSYNTHESIS
# The shipped tops bind their own configuration; a unit takes the one of this file.
ifeq ($(filter fa_ahci_%,$(FA_TOP)),)
export VERILOG_TOP_PARAMS = CFG $(FA_CFG_PARAM)
endif
export SDC_FILE = $(FA_SYN_DIR)/fa_ahci.sdc

# Synthesis: the slang frontend reads the SystemVerilog; Yosys's own abc pass inside synth is
# skipped (the flow maps with abc afterwards) and the adders are left to that mapping.
# -nofsm: Yosys's fsm_extract crashes (unbounded recursion) on the link layer's primitive
# decoder state once the link layer sits in fa_port; the states are explicit enums already, so
# FSM re-encoding is only an optimization.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc -nofsm
export ADDER_MAP_FILE =

# RAM macros: under FA_RAM_MACROS the RAM wrappers map arrays over 4,096 bits onto the
# platform's register files (one write port, one read port, separate clocks). Their Liberty
# views have one corner and serve both; they have no GDS, which the final merge must accept.
FA_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(FA_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(FA_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake(ram|regfile).*

# Corners: the slow corner maps and times setup, both are timed.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Layout
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
# A unit laid out on its own has a pin on the die edge for every port bit, and the small
# control units have many port bits for their area (fa_err: 542 bits on 255 cells). The pins
# sit one routing track apart on M4/M5 instead of the flow's two, and a 4 um margin around the
# core lengthens the die edge, so that the pins fit; the margin costs little on the large units.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_MARGIN = 4

# Yosys's abc can hang with a long TMPDIR.
export TMPDIR = /tmp
