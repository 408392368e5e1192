SYN_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# the block laid out, the whole design or one unit
PNR_UNIT ?= lgn_iommu
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export PLATFORM = asap7

# source files of the file list, nested lists expanded
LIST_FILES = expand() { while read -r word rest; do case "$$word" in ''|//*) ;; -f) expand <"$$rest" ;; *) echo "$$word" ;; esac; done; }; expand <rtl/lgn_iommu.f
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell cd $(REPO_DIR) && $(LIST_FILES)))
export VERILOG_DEFINES = -D LGN_ASAP7_MACROS
export SDC_FILE = $(REPO_DIR)/syn/lgn_iommu.sdc

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# main TLB and walker queue macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan
# wrappers with more ports than a core at 40 % has pin sites on its edge; the arbiter's
# page-request port needs a slightly larger edge still
PIN_BOUND_UNITS = lgn_mem_if_flat
export CORE_UTILIZATION = $(if $(filter $(PNR_UNIT),lgn_xreq_arb_flat),6,$(if $(filter $(PNR_UNIT),$(PIN_BOUND_UNITS)),8,40))
export PLACE_DENSITY = 0.60

# hold is repaired with a margin, because the fast corner lost a few picoseconds after routing
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL = $(SYN_DIR)/hold_repair.tcl

# per-corner slacks after the final report
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/corner_slack.tcl
