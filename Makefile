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

flist     = rtl/$(subst -,_,$(1)).f
defines   = $(if $(filter link-bringup,$(1)),-DUT_CFG_LINK_BRINGUP,)
SV_FILES  = $(shell git ls-files '*.sv' '*.svh')

.PHONY: all lint lint-verilator lint-slang lint-format format test elab clean
all: lint test elab

# ------------------------------------------------------------------ lint
lint: lint-verilator lint-slang lint-format

lint-verilator:
	@set -e; for c in $(CONFIGS); do \
	  echo "lint: verilator -Wall $$c"; \
	  $(VERILATOR) --lint-only -Wall --top-module ut_dma_top lint/verilator.vlt \
	    -f $(call flist,$$c) -f rtl/ut_dma_chk.f; \
	done

lint-slang:
	@set -e; for c in $(CONFIGS); do \
	  echo "lint: slang $$c"; \
	  $(SLANG) --quiet --top ut_dma_top -f $(call flist,$$c) -f rtl/ut_dma_chk.f; \
	done

lint-format:
	@echo "lint: verible format check"
	@$(VERIBLE_FORMAT) --flagfile=lint/verible.flags --verify $(SV_FILES)

format:
	$(VERIBLE_FORMAT) --flagfile=lint/verible.flags --inplace $(SV_FILES)

# ------------------------------------------------------------------ test
test:
	@python3 scripts/run_tests.py --jobs $(JOBS) --build $(BUILD)/test

# ------------------------------------------------------------------ elab
elab:
	@set -e; for c in $(CONFIGS); do \
	  echo "elab: yosys read_slang $$c"; \
	  mkdir -p $(BUILD)/elab; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$c.log -p "read_slang $(call defines,$$c) \
	    -f rtl/ut_dma.f --top ut_dma_top; hierarchy -check -top ut_dma_top; proc; \
	    flatten; opt_clean; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; \
	    check -assert"; \
	done

clean:
	rm -rf $(BUILD)
