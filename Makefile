# Utica-DMA build: lint, test, elab (see README.md). CONFIG selects one configuration for the
# single-configuration targets; lint, test and elab cover both shipped configurations.
CONFIG   ?= chiplet-io
CONFIGS  := chiplet-io link-bringup
JOBS     ?= $(shell nproc)
BUILD    := build
VERILATOR ?= verilator
SLANG    ?= slang
YOSYS    ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
FLOW_HOME ?= /opt/orfs/flow
# Liberty views of the asap7 macros and cells that the RAM and clock-gate wrappers
# instance when SYNTHESIS is defined (read_slang defines it): black boxes for elab.
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ELAB_LIBS := $(ASAP7_LIB)/fakeram7_64x256.lib $(ASAP7_LIB)/fakeregfile_64x64.lib \
             $(ASAP7_LIB)/fakeregfile_128x64.lib $(ASAP7_LIB)/fakeregfile_32x46.lib \
             $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

flist     = rtl/$(subst -,_,$(1)).f
defines   = $(if $(filter link-bringup,$(1)),-DUT_CFG_LINK_BRINGUP,)
SV_FILES  = $(shell git ls-files '*.sv' '*.svh')

.PHONY: all lint lint-verilator lint-slang lint-format lint-sw format test elab formal coverage mutants mutants-eqv clean
all: lint test elab

# ------------------------------------------------------------------ lint
lint: lint-verilator lint-slang lint-format lint-sw

lint-verilator:
	@set -e; $(foreach c,$(CONFIGS), \
	  echo "lint: verilator -Wall $(c)"; \
	  $(VERILATOR) --lint-only -Wall --top-module ut_dma_top lint/verilator.vlt \
	    -f $(call flist,$(c)) -f rtl/ut_dma_chk.f;)

lint-slang:
	@set -e; $(foreach c,$(CONFIGS), \
	  echo "lint: slang $(c)"; \
	  $(SLANG) --quiet --top ut_dma_top -f $(call flist,$(c)) -f rtl/ut_dma_chk.f;)

# The software header and driver compile clean as C99.
lint-sw:
	@echo "lint: cc sw/"
	@$(CC) -std=c99 -Wall -Wextra -Werror -pedantic -fsyntax-only -Isw sw/ut_dma.c

lint-format:
	@echo "lint: verible format check"
	@bad=0; for f in $(SV_FILES); do \
	  $(VERIBLE_FORMAT) --flagfile=lint/verible.flags --verify $$f >/dev/null 2>&1 || \
	    { echo "lint: $$f is not in Verible format (make format)"; bad=1; }; \
	done; test $$bad = 0

format:
	$(VERIBLE_FORMAT) --flagfile=lint/verible.flags --inplace $(SV_FILES)

# ------------------------------------------------------------------ test
test:
	@python3 scripts/run_tests.py --jobs $(JOBS) --build $(BUILD)/test

# ------------------------------------------------------------------ coverage
# Line, branch and covergroup coverage of the top-level tests against the 90 % target.
coverage:
	@python3 scripts/coverage.py

# ------------------------------------------------------------------ mutants
# One-line RTL faults on copies (dv/mutants/mutants.list), each run against the tests.
mutants:
	@python3 scripts/mutants.py

# Equivalence proofs of mutants (harnesses in dv/mutants/eqy/<id>/), each with its control.
mutants-eqv:
	@python3 scripts/mutants_eqv.py

# ------------------------------------------------------------------ formal
# SymbiYosys proofs of dv/formal/*/ (and each proof shown to fail on a broken copy).
# FORMAL_ARGS selects blocks, e.g. FORMAL_ARGS=ut_sched.
formal:
	@python3 scripts/formal.py $(FORMAL_ARGS)

# ------------------------------------------------------------------ elab
elab:
	@set -e; mkdir -p $(BUILD)/elab; \
	for l in $(ELAB_LIBS); do test -f $$l || { echo "elab: missing $$l"; exit 1; }; done; \
	$(foreach c,$(CONFIGS), \
	  echo "elab: yosys read_slang $(c)"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$(c).log -p "$(foreach l,$(ELAB_LIBS),read_liberty -lib $(l);) \
	    read_slang $(call defines,$(c)) -f rtl/ut_dma.f --top ut_dma_top; \
	    hierarchy -check -top ut_dma_top; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; check -assert";)

clean:
	rm -rf $(BUILD)

# ------------------------------------------------------------------ gate, xstart
# Gate-level sign-off checks of the synthesized link-bringup netlist (scripts/gate.py).
# The netlist is the Yosys step's output of make synth CONFIG=link-bringup, made here in
# $(BUILD)/gate/syn/link-bringup whenever a file of rtl/, the flow settings or the SDC is
# newer than it (a few minutes, a few GiB); netlist.rev beside it holds the revision.
#   make gate    the top-level tests GATE_TEST (default mixed3_random: MM2S, S2MM and
#                copies; one name or several in quotes, one build for all, e.g.
#                GATE_TEST="mixed3_random lat_class_both"; lat_class_both and
#                perf_copy_stall take their figures from the ports and run too) on seed
#                GATE_SEED (1) on the netlist in Verilator (tb_top and its port checkers,
#                define UT_GATE_NETLIST; dv/gate/ut_dma_top.sv stands in for the RTL top
#                level), with the flow's combinational cell models and dv/gate/cells for the
#                flops. Fails unless every test prints its PASS line. The build takes about
#                25 minutes (nearly all of it Verilator on the 155,000 cells), mixed3_random
#                about 15 s.
#   make xstart  the netlist from X in Icarus Verilog with every cell model of the flow
#                (dv/gate/tb_xstart.sv): every valid, ready, irq and PSLVERR output 0 or 1
#                from the reset on. About 1 to 3 minutes.
# Either fails on a missing tool, cell model or netlist. Builds (synthesis too) run on
# GATE_JOBS cores.
GATE_DIR     := $(BUILD)/gate
GATE_NETLIST := $(GATE_DIR)/syn/link-bringup/results/asap7/ut_dma_top/base/1_2_yosys.v
GATE_TEST    ?= mixed3_random
GATE_SEED    ?= 1
GATE_JOBS    ?= 2
GATE_DEPS     = $(shell git ls-files rtl) syn/link-bringup/config.mk syn/ut_dma_top.sdc

.PHONY: gate xstart
gate: $(GATE_NETLIST)
	python3 scripts/gate.py sim --netlist $(GATE_NETLIST) --build $(GATE_DIR)/sim \
	  --test "$(GATE_TEST)" --seed $(GATE_SEED) --jobs $(GATE_JOBS)

xstart: $(GATE_NETLIST)
	python3 scripts/gate.py xstart --netlist $(GATE_NETLIST) --build $(GATE_DIR)/xstart

$(GATE_NETLIST): $(GATE_DEPS)
	@rev=$$(git rev-parse --short HEAD); \
	  test -z "$$(git status --porcelain -- rtl syn)" || rev="$$rev with changes in rtl/ or syn/"; \
	  $(MAKE) --no-print-directory synth CONFIG=link-bringup UNIT=ut_dma_top PARAMS= \
	    NUM_CORES=$(GATE_JOBS) \
	    BUILD=$(GATE_DIR) && test -f $@ && echo "$$rev" > $(dir $@)netlist.rev && touch $@

# ------------------------------------------------------------------ synth, pnr
include syn/syn.mk
