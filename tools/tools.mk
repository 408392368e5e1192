# the team simulator runs the tests unless SIM names another
SIM ?= poppy

GATESYN ?= gatesyn
export POPPY ?= poppy

ASAP7_LIB = $(FLOW_HOME)/platforms/asap7/lib/NLDM

# slow corner cells, macros last because the first file sets the units
SYNTH_LIBS = \
  $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/fakeram_256x128.lib \
  $(ASAP7_LIB)/fakeregfile_64x64.lib

# elab: gatesyn lint with the chip rules, at the shipped sizes and at REDUCED_PARAMS of the Makefile.
# The clock gate is read with its latch model, because a black box there makes every register behind
# it look like a race (SV-258). Latches then go through the waiver list, as --no-latches refuses that one too.
ELAB_WAIVERS = tools/elab_waivers.txt
ELAB_RECORD = $(BUILD)/elab/run.json
ELAB_REDUCED_RECORD = $(BUILD)/elab/reduced.json

define ELAB_RUN
rm -f $(1) $(BUILD)/elab/$(4)-latch.txt; \
status=0; \
$(GATESYN) --run-record $(1) lint --top $(TOP) $(addprefix -G ,$(3)) --rules chip \
  --lists $(BUILD)/elab/$(4)- -f $(RTL_FILES) 2>&1 | tee $(2) || status=$$?; \
$(PYTHON) tools/verdict.py $(4) $(1) $$status --log $(2) --latches $(BUILD)/elab/$(4)-latch.txt \
  --waivers $(ELAB_WAIVERS) || failed="$$failed $(4)"
endef

define ELAB_CMD
@failed=""; \
$(call ELAB_RUN,$(ELAB_RECORD),$(BUILD)/elab/elab.log,,elab); \
$(call ELAB_RUN,$(ELAB_REDUCED_RECORD),$(BUILD)/elab/reduced.log,$(REDUCED_PARAMS),elab-reduced); \
test -z "$$failed"
endef

# synth: full size at the slow corner; SYNTH_SEED draws another gate order of the same RTL
SYNTH_SEED ?= 0
define SYNTH_CMD
@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "synth: FLOW_HOME does not hold the asap7 platform" >&2; exit 1; }
@rm -rf $(BUILD)/synth/stages $(BUILD)/synth/run.json
@status=0; \
SYNTH_SEED=$(SYNTH_SEED) $(GATESYN) --run-record $(BUILD)/synth/run.json tools/synth.tcl $(TOP) $(RTL_FILES) \
  syn/lgn_iommu.sdc $(BUILD)/synth $(JOBS) $(SYNTH_LIBS) 2>&1 | tee $(BUILD)/synth/synth.log || status=$$?; \
$(PYTHON) tools/verdict.py synth $(BUILD)/synth/run.json $$status $(BUILD)/synth/results.txt
endef

# pnr: unit by unit, each synthesized alone, laid out by the stock flow on laypnr, then equivalence
PNR_UNITS ?= lgn_pwr_ctrl lgn_regs lgn_mem_if lgn_xreq_arb lgn_fltq lgn_cmdq lgn_prq lgn_walk_cache \
  lgn_ctx_cache lgn_ptw lgn_tbu lgn_main_tlb
PNR_UNIT ?= $(PNR_UNITS)

define PNR_CMD
@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "pnr: FLOW_HOME does not hold the asap7 platform" >&2; exit 1; }
PNR_PARAMS="$(PNR_PARAMS)" bash tools/pnr.sh $(BUILD) $(RTL_FILES) $(JOBS) "$(PNR_UNIT)" $(SYNTH_LIBS)
endef

# gatesim: the netlist of synth on the simulator with the kit's cell models, from unknown state
ASAP7_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATESIM_DIR = $(BUILD)/gatesim
GATESIM_NETLIST = $(BUILD)/synth/$(TOP).v
GATESIM_TEST ?= BypassAndFaultAll
GATESIM_TIMEOUT ?= 7200

define GATESIM_CMD
@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "gatesim: FLOW_HOME does not hold the asap7 platform" >&2; exit 1; }
@test -f $(GATESIM_NETLIST) || { echo "gatesim: $(GATESIM_NETLIST) is missing, run make synth first" >&2; exit 1; }
@{ echo "-nospecify"; \
  for model in $(ASAP7_CELL_MODELS); do echo "-v $$model"; done; \
  echo "dv/gatesim/fakeram_256x128.sv"; \
  echo "dv/gatesim/fakeregfile_64x64.sv"; \
  echo "$(GATESIM_NETLIST)"; } > $(GATESIM_DIR)/netlist.f
@{ printf '%s\n' "[gate_top_basic]" "kind = cocotb" "toplevel = $(TOP)" \
    "filelist = $(GATESIM_DIR)/netlist.f" "module = test_top_basic" \
    "pythonpath = dv/tests:dv/tb:dv/model" "seed = 1" "timeout = $(GATESIM_TIMEOUT)" ""; \
  printf '%s\n' "[gate_reset]" "kind = cocotb" "toplevel = $(TOP)" \
    "filelist = $(GATESIM_DIR)/netlist.f" "module = test_gate_reset" \
    "pythonpath = dv/gatesim" "seed = 1" "timeout = $(GATESIM_TIMEOUT)"; } > $(GATESIM_DIR)/suites.ini
COCOTB_TEST_FILTER='$(GATESIM_TEST)|reset_from_unknown' $(PYTHON) tools/run_tests.py \
  --manifest $(GATESIM_DIR)/suites.ini --sim poppy --jobs 2 --build $(GATESIM_DIR)
endef
