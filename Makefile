SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

TOP ?= lgn_iommu
RTL_FILES ?= rtl/lgn_iommu.f
SIM_FILES ?= rtl/lgn_iommu_sim.f
LINT_WAIVERS ?= rtl/lint/verilator.vlt
SUITES ?= dv/tests/suites.ini
BUILD ?= build
JOBS ?= $(shell nproc)
SUITE ?=

PYTHON ?= $(if $(wildcard venv/bin/python),venv/bin/python,python3)
VERILATOR ?= verilator
SLANG ?= slang

# small values of every unit size, read by lint and elab besides the shipped defaults,
# so that a size parameter that does not reach its user fails the build
REDUCED_PARAMS ?= UTLB_ENTRIES=8 MB_DEPTH=4 DS_OUTSTANDING=8 CTX_ENTRIES=4 CTX_MB_DEPTH=18 \
  TLB_SETS=64 SP_ENTRIES=4 TLB_FILLQ_DEPTH=4 WC_ENTRIES=4 WALK_SLOTS=2

include tools/tools.mk

.PHONY: help lint test elab model synth pnr gatesim coverage formal mutants clean

help:
	@echo "make lint        Verilator -Wall and slang on $(RTL_FILES) and $(SIM_FILES)"
	@echo "make test        every suite of $(SUITES) on the simulator (SUITE=name for one, SIM=verilator)"
	@echo "make elab        whole design read by synthesis: no latch, loop, undriven or multiply driven net"
	@echo "make model       protocol models"
	@echo "make synth       full-size synthesis and timing at the slow corner"
	@echo "make pnr         place and route unit by unit (PNR_UNIT=name for one), outside CI"
	@echo "make gatesim     synthesized netlist: one top-level test and the reset from unknown state, outside CI"
	@echo "make coverage    line and branch coverage"
	@echo "make formal      formal proofs"
	@echo "make mutants     mutation runs"
	@echo "make clean       remove $(BUILD)/"

# lint

lint: $(RTL_FILES) $(SIM_FILES) $(LINT_WAIVERS)
	@mkdir -p $(BUILD)/lint
	@failed=""; \
	for files in $(RTL_FILES) $(SIM_FILES); do \
	  echo "lint: verilator -Wall on $$files"; \
	  $(VERILATOR) --lint-only --quiet -Wall --assert --top-module $(TOP) \
	    --Mdir $(BUILD)/lint/obj $(LINT_WAIVERS) -f $$files || failed="$$failed verilator:$$files"; \
	  echo "lint: slang on $$files"; \
	  $(SLANG) --quiet -Werror --error-limit=0 --top $(TOP) -f $$files || failed="$$failed slang:$$files"; \
	  echo "lint: verilator -Wall on $$files, reduced sizes"; \
	  $(VERILATOR) --lint-only --quiet -Wall --assert --top-module $(TOP) $(addprefix -G,$(REDUCED_PARAMS)) \
	    --Mdir $(BUILD)/lint/obj $(LINT_WAIVERS) -f $$files || failed="$$failed verilator-reduced:$$files"; \
	  echo "lint: slang on $$files, reduced sizes"; \
	  $(SLANG) --quiet -Werror --error-limit=0 --top $(TOP) $(addprefix -G,$(REDUCED_PARAMS)) \
	    -f $$files || failed="$$failed slang-reduced:$$files"; \
	done; \
	if [ -n "$$failed" ]; then echo "lint: fail ($${failed# })"; exit 1; fi; \
	echo "lint: pass"

# tests

test:
	$(PYTHON) tools/run_tests.py --manifest $(SUITES) --sim $(SIM) --jobs $(JOBS) \
	  --build $(BUILD)/test $(if $(SUITE),--suite $(SUITE))

# elaboration

elab: $(RTL_FILES)
	@mkdir -p $(BUILD)/elab
	$(ELAB_CMD)

# protocol models

ifneq ($(wildcard model/model.mk),)
include model/model.mk
else
model:
	@echo "model: model/model.mk is missing" >&2
	@exit 1
endif

# synthesis and layout

synth: $(RTL_FILES) syn/lgn_iommu.sdc
	@mkdir -p $(BUILD)/synth
	$(SYNTH_CMD)

pnr: syn/config.mk syn/lgn_iommu.sdc
	@mkdir -p $(BUILD)/pnr
	$(PNR_CMD)

gatesim:
	@mkdir -p $(BUILD)/gatesim
	$(GATESIM_CMD)

# sign-off checks

coverage:
	$(PYTHON) dv/coverage/coverage.py --manifest $(SUITES) --build $(BUILD)/coverage --jobs $(JOBS)

formal:
	bash formal/run.sh $(BUILD)/formal $(JOBS)

mutants:
	$(PYTHON) dv/mutants/run.py --ci --jobs $(JOBS) --build $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
