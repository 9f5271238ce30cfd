# Synthesis and layout with the OpenROAD flow scripts (platform asap7), included by the
# top Makefile (make synth, make pnr). Outputs stay in build/syn/<run>/, where <run> is the
# configuration for the top level and <configuration>-<unit> for a unit as its own top.
# The flow runs on at most SYN_MAX_CORES cores (fewer where the machine has fewer); NUM_CORES
# on the command line overrides it.
#   make synth [CONFIG=chiplet-io|link-bringup] [UNIT=module] [PARAMS="NAME VALUE ..."]
#       synthesis, then the report of cells, area, setup, recovery and removal timing at the
#       slow corner and the constraint checks (syn/report.tcl; fails on a failed check):
#       build/syn/<run>/reports/asap7/<top>/base/syn_synth.rpt
#   make pnr [UNIT=module]
#       link-bringup through floorplan, placement, clock tree, routing and the final
#       extraction, then setup, hold, recovery and removal at both corners, the constraint
#       checks, router DRC and unrouted nets:
#       build/syn/<run>/reports/asap7/<top>/base/syn_route.rpt. Fails on any violation.
#       Past 40,000 cells the top level is laid out unit by unit (SYN_UNITS below, all of
#       them without UNIT). The SDC constrains a unit's ports as the top's.
FLOW_HOME     ?= /opt/orfs/flow
BUILD         ?= build
CONFIG        ?= chiplet-io
UNIT          ?= ut_dma_top
PARAMS        ?=
SYN_MAX_CORES ?= 3
SYN_HOME      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# Flow environment: Yosys's abc needs a short TMPDIR and a usable TERM.
SYN_NPROC     := $(shell nproc)
export NUM_CORES ?= $(if $(filter 1,$(shell test $(SYN_NPROC) -gt $(SYN_MAX_CORES) \
                    && echo 1)),$(SYN_MAX_CORES),$(SYN_NPROC))
export TMPDIR := /tmp
export TERM   := $(if $(filter-out dumb,$(TERM)),$(TERM),xterm)

# Layout units of ut_dma_top (link-bringup is past 40,000 cells, so it is laid out unit by
# unit): <unit>:<instance path under ut_dma_top>, small ones first. A unit's module is its
# name unless syn_module_<unit> names one, with the parameters syn_params_<unit>; its name
# is the flow's DESIGN_NICKNAME (module and parameters) and its key in the port budget
# table. ut_pack is laid out twice, once per parameterization (the egress packer and the
# copy packer, COPY 1). The descriptor fetcher (past 40,000 cells) is laid out as its four
# blocks, the landing buffer as its three (see the synthesis page); ut_wr_eng is laid out
# whole. make pnr without UNIT lays out each unit; make pnr UNIT=<unit> one of them.
SYN_LAYOUT := ut_chan_ctl:u_ctl ut_sched:u_sched ut_desc_fetch_ctx:u_fetch/u_ctx \
  ut_ingress:u_ingress ut_egress:u_egress ut_lbuf_pkt:u_lbuf/u_pkt ut_rd_eng:u_rd \
  ut_desc_fetch_walk:u_fetch/u_walk ut_pack:u_pack_egr ut_pack_COPY_1:u_pack_cp \
  ut_lbuf_slots:u_lbuf/u_slots ut_regs:u_regs ut_desc_fetch_store:u_fetch/u_store \
  ut_xfer_seq:u_seq ut_cpl:u_cpl ut_lbuf_banks:u_lbuf/u_banks \
  ut_desc_fetch_asm:u_fetch/u_asm ut_wr_eng:u_wr ut_pack_COPY_1:u_pack_cl
syn_module_ut_pack_COPY_1 := ut_pack
syn_params_ut_pack_COPY_1 := COPY 1
# A unit of two instances (the two copy packers) is laid out once, against the tighter
# budget of each port over its instances (scripts/pnr_budget.py).
syn_uniq   = $(if $(1),$(firstword $(1)) $(call syn_uniq,$(filter-out $(firstword $(1)),$(1))))
SYN_UNITS  := $(call syn_uniq,$(foreach u,$(SYN_LAYOUT),$(firstword $(subst :, ,$(u)))))
PNR_UNITS  := $(if $(filter command line environment,$(origin UNIT)),$(UNIT),$(SYN_UNITS))

syn_empty :=
syn_space := $(syn_empty) $(syn_empty)
# $(call syn_nick,MODULE,PARAMS): the run's name, as config.mk sets DESIGN_NICKNAME.
syn_nick = $(1)$(subst $(syn_space),,$(addprefix _,$(2)))
# $(call syn_work,CONFIG,NAME): run folder, build/syn/<configuration> for the top level and
# build/syn/<configuration>-<name> for a unit synthesized or laid out as its own top.
syn_work = $(abspath $(BUILD)/syn/$(1)$(if $(filter-out ut_dma_top,$(2)),-$(2)))
# $(call syn_flow,CONFIG,MODULE,PARAMS,TARGET...): one run of the flow's Makefile.
syn_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_HOME)/$(1)/config.mk \
  WORK_HOME=$(call syn_work,$(1),$(call syn_nick,$(2),$(3))) \
  SYN_TOP=$(2) SYN_PARAMS="$(3)" $(4)

.PHONY: synth pnr syn-check $(addprefix pnr-,$(PNR_UNITS))
syn-check:
	@test -f $(FLOW_HOME)/Makefile || { echo "syn: no flow in FLOW_HOME=$(FLOW_HOME)"; exit 1; }
	@test -f $(SYN_HOME)/$(CONFIG)/config.mk || { echo "syn: no configuration $(CONFIG)"; exit 1; }

synth: syn-check
	@echo "synth: $(CONFIG) $(UNIT) $(PARAMS) on $(NUM_CORES) cores"
	$(call syn_flow,$(CONFIG),$(UNIT),$(PARAMS),synth)
	SYN_STAGE=synth $(call syn_flow,$(CONFIG),$(UNIT),$(PARAMS),run \
	  RUN_SCRIPT=$(SYN_HOME)/report.tcl RUN_LOG_NAME_STEM=syn_synth)

# One layout after the other (make -k pnr goes on past a failing unit). Each run folder
# gets revision.txt: the commit laid out, with "+" when rtl/ or syn/ differ from it.
pnr: $(addprefix pnr-,$(PNR_UNITS))

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: syn-check
	@test -n "$(filter $*,$(SYN_UNITS))" || { echo "pnr: $* is not a layout unit"; exit 1; }
	@echo "pnr: link-bringup $* on $(NUM_CORES) cores"
	@mkdir -p $(call syn_work,link-bringup,$*)
	@echo "$$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- rtl syn || echo +)" \
	  > $(call syn_work,link-bringup,$*)/revision.txt
	$(call syn_flow,link-bringup,$(or $(syn_module_$*),$*),$(syn_params_$*),finish)
	SYN_STAGE=route $(call syn_flow,link-bringup,$(or $(syn_module_$*),$*),$(syn_params_$*),\
	  run RUN_SCRIPT=$(SYN_HOME)/report.tcl RUN_LOG_NAME_STEM=syn_route)

# ---------------------------------------------------------------- port budgets
# The unit layouts' port delays come from one synthesis of the link-bringup top level that
# keeps the layout units (and their parents) as hierarchy (the flow reads the design with
# its hierarchy and flattens all but these), sized by the flow's resizer with its
# hierarchy (syn/budget_size.tcl) and timed as a whole at the slow corner by syn/budget.tcl
# (OpenSTA): each unit pin's arrival and required time, with a reserve of SYN_WIRE_PS on
# every arc between units (the input and output buffers that the flow puts on a unit's
# ports, and the pin's wire). SYN_CLOCK_LATENCY_PS is the rule's clock latency allowance:
# the insertion delay of a unit's clock tree, taken the same in every unit.
SYN_WIRE_PS := 40
SYN_CLOCK_LATENCY_PS := 0
# Setup margin (ps) that the sizing of the budget synthesis aims at (where the resizer
# reaches it): it sizes the paths between units up before they are budgeted.
SYN_SIZE_MARGIN_PS := 100
# Parents kept as hierarchy too (their own logic is in no layout unit).
SYN_PARENTS := ut_desc_fetch:u_fetch ut_lbuf:u_lbuf
# Kept modules: <module>$ut_dma_top.<path with dots>, as the slang frontend names an
# instance that keeps its hierarchy. The flow passes a command-line variable to its
# sub-make through `$(shell echo "...")` inside `bash -c '...'`, and the sub-make exports it:
# the $ is escaped for each of those (two shells, one make), so the shell of this recipe
# sees \\\$$\\\$$ and the flow's Yosys step sees one $.
syn_dollar  := \\\$$$$\\\$$$$
SYN_KEEP    := $(foreach u,$(SYN_LAYOUT) $(SYN_PARENTS),$(or \
  $(syn_module_$(firstword $(subst :, ,$(u)))),$(firstword $(subst :, ,$(u))))$(syn_dollar)ut_dma_top.$(subst /,.,$(lastword $(subst :, ,$(u)))))
SYN_BUDGET_WORK := $(abspath $(BUILD)/syn/link-bringup-budgets)
SYN_BUDGET_RES  := $(SYN_BUDGET_WORK)/results/asap7/ut_dma_top_blocks/base
syn_budget_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_HOME)/link-bringup/config.mk WORK_HOME=$(SYN_BUDGET_WORK) \
  SYN_TOP=ut_dma_top SYN_PARAMS= DESIGN_NICKNAME=ut_dma_top_blocks

.PHONY: pnr-budgets
pnr-budgets: syn-check
	@echo "pnr-budgets: link-bringup, hierarchical synthesis on $(NUM_CORES) cores"
	$(syn_budget_flow) SYNTH_KEEP_MODULES='$(SYN_KEEP)' $(SYN_BUDGET_RES)/1_2_yosys.v
	BUDGET_NETLIST=$(SYN_BUDGET_RES)/1_2_yosys.v BUDGET_SIZED=$(SYN_BUDGET_WORK)/sized.v \
	  BUDGET_LIBS="$$($(syn_budget_flow) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  BUDGET_LEFS="$$($(syn_budget_flow) print-TECH_LEF | sed -n 's/^TECH_LEF: //p') \
	    $$($(syn_budget_flow) print-SC_LEF | sed -n 's/^SC_LEF: //p')" \
	  BUDGET_SET_RC="$$($(syn_budget_flow) print-SET_RC_TCL | sed -n 's/^SET_RC_TCL: //p')" \
	  BUDGET_SDC=$(SYN_HOME)/ut_dma_top.sdc BUDGET_SETUP_MARGIN=$(SYN_SIZE_MARGIN_PS) \
	  openroad -no_init -threads $(NUM_CORES) -exit $(SYN_HOME)/budget_size.tcl \
	  > $(SYN_BUDGET_WORK)/budget_size.log
	BUDGET_NETLIST=$(SYN_BUDGET_WORK)/sized.v \
	  BUDGET_LIBS="$$($(syn_budget_flow) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  BUDGET_SDC=$(SYN_HOME)/ut_dma_top.sdc BUDGET_WIRE_PS=$(SYN_WIRE_PS) \
	  BUDGET_BLOCKS="$(foreach u,$(SYN_LAYOUT),$(lastword $(subst :, ,$(u))))" \
	  BUDGET_OUT=$(SYN_BUDGET_WORK)/boundary_times.txt \
	  sta -no_splash -exit $(SYN_HOME)/budget.tcl > $(SYN_BUDGET_WORK)/budget_sta.log
	python3 scripts/pnr_budget.py $(SYN_BUDGET_WORK)/boundary_times.txt \
	  --revision "$$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- rtl || echo +)" \
	  --latency $(SYN_CLOCK_LATENCY_PS) \
	  $(foreach u,$(SYN_LAYOUT),--block $(lastword $(subst :, ,$(u)))=$(firstword $(subst :, ,$(u)))) \
	  --out $(SYN_HOME)/link-bringup/port_budgets.tcl \
	  --comb-out $(SYN_BUDGET_WORK)/comb_outputs.txt
