# Synthesis and layout with the OpenROAD flow scripts (platform asap7), included by the
# top Makefile (make synth, make pnr). Outputs stay in build/syn/<configuration>/.
# The flow runs on at most SYN_MAX_CORES cores (fewer where the machine has fewer).
#   make synth [CONFIG=chiplet-io|link-bringup] [UNIT=module] [PARAMS="NAME VALUE ..."]
#       synthesis, then the report of cells, area and setup timing at the slow corner
#       (syn/report.tcl): build/syn/<configuration>/reports/asap7/<top>/base/syn_synth.rpt
#   make pnr [UNIT=module]
#       link-bringup through floorplan, placement, clock tree, routing and the final
#       extraction, then setup and hold at both corners, router DRC and unrouted nets:
#       build/syn/link-bringup/reports/asap7/<top>/base/syn_route.rpt. Fails on any
#       violation.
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

# $(call syn_flow,CONFIG,TARGET...): one run of the flow's Makefile for a configuration.
syn_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_HOME)/$(1)/config.mk WORK_HOME=$(abspath $(BUILD)/syn/$(1)) \
  SYN_TOP=$(UNIT) SYN_PARAMS="$(PARAMS)" $(2)

.PHONY: synth pnr syn-check
syn-check:
	@test -f $(FLOW_HOME)/Makefile || { echo "syn: no flow in FLOW_HOME=$(FLOW_HOME)"; exit 1; }
	@test -f $(SYN_HOME)/$(CONFIG)/config.mk || { echo "syn: no configuration $(CONFIG)"; exit 1; }

synth: syn-check
	@echo "synth: $(CONFIG) $(UNIT) $(PARAMS) on $(NUM_CORES) cores"
	$(call syn_flow,$(CONFIG),synth)
	SYN_STAGE=synth $(call syn_flow,$(CONFIG),run RUN_SCRIPT=$(SYN_HOME)/report.tcl \
	  RUN_LOG_NAME_STEM=syn_synth)

pnr: syn-check
	@echo "pnr: link-bringup $(UNIT) on $(NUM_CORES) cores"
	$(call syn_flow,link-bringup,finish)
	SYN_STAGE=route $(call syn_flow,link-bringup,run RUN_SCRIPT=$(SYN_HOME)/report.tcl \
	  RUN_LOG_NAME_STEM=syn_route)
