# Synthesis and layout with the OpenROAD flow scripts (platform asap7), included by the
# top Makefile (make synth, make pnr). Outputs stay in build/syn/<run>/, where <run> is the
# configuration for the top level and <configuration>-<unit> for a unit as its own top.
# The flow runs on at most SYN_MAX_CORES cores (fewer where the machine has fewer); NUM_CORES
# on the command line overrides it.
#   make synth [CONFIG=chiplet-io|link-bringup] [UNIT=module] [PARAMS="NAME VALUE ..."]
#       synthesis, then the report of cells, area and setup timing at the slow corner
#       (syn/report.tcl): build/syn/<run>/reports/asap7/<top>/base/syn_synth.rpt
#   make pnr [UNIT=module]
#       link-bringup through floorplan, placement, clock tree, routing and the final
#       extraction, then setup and hold at both corners, router DRC and unrouted nets:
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

# Units of ut_dma_top laid out one by one (link-bringup is past 40,000 cells), smallest
# first; a repeated unit once (ut_pack, the egress packer now, the copy packer too once the
# write path is in the top level). The descriptor fetcher alone is past 40,000
# cells as well, so its three blocks (ring walkers, assembly and checks, prefetch store)
# are laid out in its place. make pnr without UNIT lays out each of them.
SYN_UNITS     := ut_chan_ctl ut_sched ut_egress ut_rd_eng ut_desc_fetch_walk ut_pack \
                 ut_xfer_seq ut_regs ut_desc_fetch_store ut_cpl ut_desc_fetch_asm ut_lbuf
PNR_UNITS     := $(if $(filter command line environment,$(origin UNIT)),$(UNIT),$(SYN_UNITS))

# $(call syn_work,CONFIG,TOP): run folder, build/syn/<configuration> for the top level and
# build/syn/<configuration>-<unit> for a unit synthesized or laid out as its own top.
syn_work = $(abspath $(BUILD)/syn/$(1)$(if $(filter-out ut_dma_top,$(2)),-$(2)))
# $(call syn_flow,CONFIG,TOP,TARGET...): one run of the flow's Makefile.
syn_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_HOME)/$(1)/config.mk WORK_HOME=$(call syn_work,$(1),$(2)) \
  SYN_TOP=$(2) SYN_PARAMS="$(PARAMS)" $(3)

.PHONY: synth pnr syn-check $(addprefix pnr-,$(PNR_UNITS))
syn-check:
	@test -f $(FLOW_HOME)/Makefile || { echo "syn: no flow in FLOW_HOME=$(FLOW_HOME)"; exit 1; }
	@test -f $(SYN_HOME)/$(CONFIG)/config.mk || { echo "syn: no configuration $(CONFIG)"; exit 1; }

synth: syn-check
	@echo "synth: $(CONFIG) $(UNIT) $(PARAMS) on $(NUM_CORES) cores"
	$(call syn_flow,$(CONFIG),$(UNIT),synth)
	SYN_STAGE=synth $(call syn_flow,$(CONFIG),$(UNIT),run RUN_SCRIPT=$(SYN_HOME)/report.tcl \
	  RUN_LOG_NAME_STEM=syn_synth)

# One layout after the other (make -k pnr goes on past a failing unit).
pnr: $(addprefix pnr-,$(PNR_UNITS))

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: syn-check
	@echo "pnr: link-bringup $* on $(NUM_CORES) cores"
	$(call syn_flow,link-bringup,$*,finish)
	SYN_STAGE=route $(call syn_flow,link-bringup,$*,run RUN_SCRIPT=$(SYN_HOME)/report.tcl \
	  RUN_LOG_NAME_STEM=syn_route)
