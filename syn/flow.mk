# Synthesis and layout with the OpenROAD flow (ASAP7), included by the top Makefile.
#
#   make synth                       storage-server top: synthesis, then OpenSTA at WC and BC
#   make synth SYNTH_TOP=fa_axi_arb  one unit, same configuration and SDC
#   make synth-proxy                 storage-server timing proxy: one fa_port, fa_regs, fa_axi_arb
#   make syn-units                   every unit of SYN_UNITS in turn, then a summary
#   make pnr                         boot-drive layout through routing, OpenSTA at WC and BC:
#                                    unit by unit (PNR_TOPS), then a summary
#   make pnr PNR_TOPS=fa_cmd         one unit (or PNR_TOPS=fa_ahci_boot_drive: the whole top)
#
# Everything goes to build/syn: the flow's work area in build/syn/orfs, and per configuration
# and top build/syn/<cfg>/<top>/ with sta_<corner>_summary.rpt (worst setup and hold slack per
# clock, the 20 worst paths with start and end points), sta_<corner>_setup.rpt and
# sta_<corner>_hold.rpt (those paths in full), sta_<corner>_checks.rpt (unconstrained points),
# cells.rpt (area by cell type) and, after make pnr, route.rpt (DRC and unrouted nets).
FLOW_HOME ?= /opt/orfs/flow
SYN_OUT ?= $(CURDIR)/build/syn
SYN_WORK ?= $(SYN_OUT)/orfs
SYNTH_TOP ?= fa_ahci_storage_server
SYNTH_CFG ?= storage_server
PNR_TOP ?= fa_ahci_boot_drive
PNR_CFG ?= boot_drive
NUM_CORES ?= $(shell nproc)

# Units that are synthesized on their own (fa_axi_arb and fa_regs through their wrappers) and,
# for the layout past 40,000 cells, placed and routed on their own (one port's units once).
SYN_UNITS ?= fa_axi_arb fa_regs fa_cmd fa_xport fa_fbs fa_dma fa_rfis fa_err fa_port_mem_mux \
  fa_port_cdc fa_link fa_oob
PNR_UNITS ?= $(SYN_UNITS)
# The boot-drive top maps to about 151,000 cells, past the 40,000 above which the layout is
# done unit by unit.
PNR_TOPS ?= $(PNR_UNITS)

SYN_CORNERS := WC BC
SYN_PLATFORM := $(FLOW_HOME)/platforms/asap7

# The flow's make, for configuration $(1) and top $(2).
syn_orfs = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config_$(1).mk WORK_HOME=$(SYN_WORK) FLOW_VARIANT=$(1) \
  FA_TOP=$(2) NUM_CORES=$(NUM_CORES)
syn_results = $(SYN_WORK)/results/asap7/$(2)/$(1)
syn_reports = $(SYN_WORK)/reports/asap7/$(2)/$(1)
SYN_SYNTH_NETLIST = $(call syn_results,$(SYNTH_CFG),$(SYNTH_TOP))/1_2_yosys.v
SYN_PNR_FINAL = $(call syn_results,$(PNR_CFG),$(PNR_TOP))/6_final
# The design name the flow uses for top $(1) (wrapped units carry the suffix _syn).
syn_design = $(if $(filter fa_axi_arb fa_regs,$(1)),$(1)_syn,$(1))

# On a failed synthesis: slang's own diagnostics for configuration $(1) and top $(2), with the
# defines and top parameters of the flow (the flow's log shows only that elaboration failed).
define syn_slang
	@v() { $(call syn_orfs,$(1),$(2)) -s print-$$1 | sed -n "s/^$$1: //p"; }; \
	  par=$$(v VERILOG_TOP_PARAMS | awk 'NF == 2 {print "-G " $$1 "=" $$2}'); \
	  slang -q $$(v VERILOG_DEFINES) -I$(CURDIR)/rtl/pkg $$(v VERILOG_FILES) \
	    --top $(call syn_design,$(2)) $$par 2>&1 | grep -A3 "error" | head -n 40
endef

# OpenSTA at both corners in parallel: $(1) cfg, $(2) top, $(3) netlist, $(4) SDC, $(5) SPEF.
define syn_sta
	@set -e; out=$(SYN_OUT)/$(1)/$(2); mkdir -p $$out; pids=""; \
	for c in $(SYN_CORNERS); do \
	  libs=$$($(call syn_orfs,$(1),$(2)) -s print-$${c}_LIB_FILES \
	    | sed -n "s/^$${c}_LIB_FILES: //p"); \
	  FA_STA_TOP=$(call syn_design,$(2)) FA_STA_NETLIST=$(3) FA_STA_SDC=$(4) FA_STA_SPEF=$(5) \
	    FA_STA_LIBS="$$libs" FA_STA_CORNER=$$c FA_STA_OUT=$$out/sta_$$c \
	    sta -no_init -exit $(CURDIR)/syn/sta.tcl > $$out/sta_$$c.log 2>&1 & pids="$$pids $$!"; \
	done; \
	for p in $$pids; do wait $$p || { echo "sta failed: see $$out/sta_*.log"; exit 1; }; done; \
	for c in $(SYN_CORNERS); do \
	  grep -q "^design " $$out/sta_$${c}_summary.rpt || { echo "sta $$c: no report"; exit 1; }; \
	done
endef

# Timing proxy of the storage-server top (doc/syn.rst, "Timing proxy"): one complete fa_port
# with fa_regs and fa_axi_arb, synthesized flat and timed like make synth.
# Then the worst WC setup path between the units' flops (syn/sta_paths.tcl) into
# sta_WC_paths.rpt.
SYN_PROXY_PAIRS := cmd_to_xport u_port.u_core.u_cmd.* u_port.u_core.u_xport.* \
  axil_in_to_regs s_axil_req_i* u_regs.* regs_to_axil_out u_regs.* s_axil_rsp_o* \
  regs_to_port u_regs.* u_port.* dma_to_arb u_port.u_core.u_dma.* u_arb.* \
  mux_to_arb u_port.u_core.u_mux.* u_arb.* rfis_to_arb u_port.u_core.u_rfis.* u_arb.* \
  cmd_to_arb u_port.u_core.u_cmd.* u_arb.* arb_to_port u_arb.* u_port.* \
  regs_to_arb u_regs.* u_arb.* ext_ports_to_arb ext_* u_arb.*
synth-proxy:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth \
	  SYNTH_TOP=fa_port_proxy_syn SYNTH_CFG=storage_server
	@out=$(SYN_OUT)/storage_server/fa_port_proxy_syn; \
	  libs=$$($(call syn_orfs,storage_server,fa_port_proxy_syn) -s print-WC_LIB_FILES \
	    | sed -n "s/^WC_LIB_FILES: //p"); \
	  FA_STA_TOP=fa_port_proxy_syn FA_STA_LIBS="$$libs" FA_STA_OUT=$$out/sta_WC \
	  FA_STA_NETLIST=$(call syn_results,storage_server,fa_port_proxy_syn)/1_2_yosys.v \
	  FA_STA_SDC=$(CURDIR)/syn/fa_ahci.sdc FA_STA_PAIRS="$(SYN_PROXY_PAIRS)" \
	  sta -no_init -exit $(CURDIR)/syn/sta_paths.tcl > $$out/sta_WC_paths.log 2>&1 && \
	  cat $$out/sta_WC_paths.rpt || { echo "sta paths failed: see $$out/sta_WC_paths.log"; \
	  exit 1; }

.PHONY: synth-proxy synth pnr syn-units syn-pnr-one syn-slang syn-check-flow syn-clean

syn-check-flow:
	@test -f $(FLOW_HOME)/Makefile || { echo "OpenROAD flow not found in FLOW_HOME=$(FLOW_HOME)"; \
	  exit 1; }
	@for t in yosys openroad sta; do command -v $$t > /dev/null || \
	  { echo "missing tool: $$t"; exit 1; }; done

# Synthesis and timing. The flow's 1_synth.odb step also reads the SDC in OpenROAD, so a
# constraint that does not resolve there stops here.
synth: syn-check-flow
	@mkdir -p $(SYN_OUT)
	@echo "synth: $(SYNTH_TOP) ($(SYNTH_CFG))"
	@$(call syn_orfs,$(SYNTH_CFG),$(SYNTH_TOP)) synth \
	  > $(SYN_OUT)/synth_$(SYNTH_CFG)_$(SYNTH_TOP).log 2>&1 \
	  || { echo "synthesis failed: see $(SYN_OUT)/synth_$(SYNTH_CFG)_$(SYNTH_TOP).log"; \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) syn-slang \
	    SYN_CFG=$(SYNTH_CFG) SYN_TOP=$(SYNTH_TOP); exit 1; }
	$(call syn_sta,$(SYNTH_CFG),$(SYNTH_TOP),$(SYN_SYNTH_NETLIST),$(CURDIR)/syn/fa_ahci.sdc,)
	@cp $(call syn_reports,$(SYNTH_CFG),$(SYNTH_TOP))/synth_stat.txt \
	  $(SYN_OUT)/$(SYNTH_CFG)/$(SYNTH_TOP)/cells.rpt
	@m=$(call syn_reports,$(SYNTH_CFG),$(SYNTH_TOP))/synth_mocked_memories.txt; \
	  r=$(SYN_OUT)/$(SYNTH_CFG)/$(SYNTH_TOP)/mocked_memories.rpt; \
	  if [ -f $$m ]; then cp $$m $$r; else echo "no mocked memory" > $$r; fi
	@sed -n '1,/^setup:/p' $(SYN_OUT)/$(SYNTH_CFG)/$(SYNTH_TOP)/sta_WC_summary.rpt
	@grep "^hold:" $(SYN_OUT)/$(SYNTH_CFG)/$(SYNTH_TOP)/sta_BC_summary.rpt | sed 's/^/BC /'

# One row per unit: cells, worst setup slack at WC, worst hold slack at BC and the worst setup
# path at WC (logic depth in cells, start point -> end point). A unit that fails synthesis or
# timing leaves its row as failed and fails the target once every unit has run.
syn-units:
	@mkdir -p $(SYN_OUT)
	@rpt=$(SYN_OUT)/units_$(SYNTH_CFG).rpt; bad=0; \
	printf "%-16s %7s %9s %9s %5s  %s\n" unit cells "WC setup" "BC hold" depth \
	  "worst WC setup path" | tee $$rpt; \
	for u in $(SYN_UNITS); do \
	  d=$(SYN_OUT)/$(SYNTH_CFG)/$$u; \
	  if $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth SYNTH_TOP=$$u \
	      SYNTH_CFG=$(SYNTH_CFG) > $(SYN_OUT)/syn_units_$(SYNTH_CFG)_$$u.out 2>&1; then \
	    cells=$$(sed -n 's/^cells \([0-9]*\),.*/\1/p' $$d/sta_WC_summary.rpt); \
	    setup=$$(sed -n 's/^setup: WNS \([-0-9.]*\) ps.*/\1/p' $$d/sta_WC_summary.rpt); \
	    hold=$$(sed -n 's/^hold: *WNS \([-0-9.]*\) ps.*/\1/p' $$d/sta_BC_summary.rpt); \
	    path=$$(sed -n '/worst setup paths/{n;p;q}' $$d/sta_WC_summary.rpt); \
	    printf "%-16s %7s %9s %9s %5s  %s\n" $$u "$$cells" "$$setup" "$$hold" \
	      "$$(echo $$path | cut -d ' ' -f 3)" "$$(echo $$path | cut -d ' ' -f 4-)" | tee -a $$rpt; \
	  else \
	    bad=1; \
	    printf "%-16s failed: see %s\n" $$u $(SYN_OUT)/syn_units_$(SYNTH_CFG)_$$u.out \
	      | tee -a $$rpt; \
	  fi; \
	done; exit $$bad

# Layout of every top of PNR_TOPS; a top that fails does not stop the others, but fails pnr.
# An array the flow cannot take (FA_RAM_MACROS) stops that top at elaboration.
pnr: syn-check-flow
	@mkdir -p $(SYN_OUT)
	@rm -f $(SYN_OUT)/pnr_$(PNR_CFG).rpt; bad=0; for t in $(PNR_TOPS); do \
	  o=$(SYN_OUT)/pnr_$(PNR_CFG)_$$t.out; \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) syn-pnr-one \
	    PNR_TOP=$$t > $$o 2>&1 && s="" || { bad=1; s="FAILED (see $$o) "; }; \
	  s="$$s$$(grep -h -o 'no macro mapping for a [0-9x ]* array' $$o | sort | uniq -c \
	    | tr -s ' \n' ' ;')"; \
	  s="$$s$$(sed -n 's/^router DRC violations: \(.*\)/DRC \1; /p' $$o)"; \
	  s="$$s$$(sed -n 's/^\(WC\|BC\) \(setup\|hold\): *WNS \([-0-9.]*\) ps.*/\1 \2 \3/p' $$o \
	    | paste -s -d ',')"; \
	  printf "%-20s %s\n" $$t "$$s" | tee -a $(SYN_OUT)/pnr_$(PNR_CFG).rpt; \
	done; exit $$bad

# Layout of one top through routing and the final report, then both corners on the extracted
# parasitics. Routing results: DRC markers left by the detailed router and nets with antenna
# violations, from the router's metrics; the flow's route step stops on any unrouted net. The
# top fails on a router DRC marker or on negative setup or hold slack at either corner.
syn-pnr-one: syn-check-flow
	@mkdir -p $(SYN_OUT)/$(PNR_CFG)/$(PNR_TOP)
	@echo "pnr: $(PNR_TOP) ($(PNR_CFG))"
	@$(call syn_orfs,$(PNR_CFG),$(PNR_TOP)) finish > $(SYN_OUT)/pnr_$(PNR_CFG)_$(PNR_TOP).log \
	  2>&1 || { echo "layout failed: see $(SYN_OUT)/pnr_$(PNR_CFG)_$(PNR_TOP).log"; \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) syn-slang \
	    SYN_CFG=$(PNR_CFG) SYN_TOP=$(PNR_TOP); exit 1; }
	$(call syn_sta,$(PNR_CFG),$(PNR_TOP),$(SYN_PNR_FINAL).v,$(SYN_PNR_FINAL).sdc,$(SYN_PNR_FINAL).spef)
	@set -e; m=$(SYN_WORK)/logs/asap7/$(PNR_TOP)/$(PNR_CFG)/5_2_route.json; \
	  metric() { sed -n "s/.*\"$$1\": *\([-0-9.]*\).*/\1/p" $$m | tail -n 1; }; \
	  drc=$$(metric detailedroute__route__drc_errors); \
	  ant=$$(metric detailedroute__antenna__violating__nets); \
	  { echo "router DRC violations: $${drc:-not reported}"; \
	    echo "antenna violating nets: $${ant:-not reported}"; \
	    echo "unrouted nets: 0 (the flow's route step stops on any)"; \
	  } | tee $(SYN_OUT)/$(PNR_CFG)/$(PNR_TOP)/route.rpt
	@out=$(SYN_OUT)/$(PNR_CFG)/$(PNR_TOP); bad=0; \
	  for c in $(SYN_CORNERS); do \
	    grep "^setup:\|^hold:" $$out/sta_$${c}_summary.rpt | sed "s/^/$$c /"; \
	    if grep -q "^\(setup\|hold\): *WNS -" $$out/sta_$${c}_summary.rpt; then bad=1; fi; \
	  done; \
	  grep -q "^router DRC violations: 0$$" $$out/route.rpt || bad=1; \
	  exit $$bad

syn-slang:
	$(call syn_slang,$(SYN_CFG),$(SYN_TOP))

syn-clean:
	rm -rf $(SYN_OUT)
