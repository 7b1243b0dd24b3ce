# Module layout on ASAP7

MSL_REPO := $(abspath $(dir $(DESIGN_CONFIG))/../..)
MSL_BUILD ?= large
comma := ,

export PLATFORM = asap7
export DESIGN_NAME = $(MSL_MODULE)

# Expand the file list of the build
export VERILOG_FILES := $(shell cd $(MSL_REPO) && \
  read_list() { while read -r line; do case "$$line" in \
    ("-f "*) set -- $$line; read_list < "$$2" ;; \
    (+incdir+*|//*|"") ;; \
    (*) echo "$(MSL_REPO)/$$line" ;; \
  esac; done; }; read_list < rtl/msl_$(MSL_BUILD).f)
# Add a layout wrapper of syn/pnr named after the module, if there is one
export VERILOG_FILES += $(wildcard $(MSL_REPO)/syn/pnr/$(MSL_MODULE).v)
export VERILOG_INCLUDE_DIRS = $(MSL_REPO)/rtl/include $(MSL_REPO)/rtl/include/$(MSL_BUILD)
export VERILOG_DEFINES = -D MSL_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(subst =, ,$(subst $(comma), ,$(MSL_PARAMS)))
export SDC_FILE = $(MSL_REPO)/syn/pnr/msl.sdc

# Take the shell netlist that layout.sh wrote for a line with MSL_SHELL=1, and skip synthesis
ifeq ($(MSL_SHELL),1)
export SYNTH_NETLIST_FILES = $(WORK_HOME)/shells/$(FLOW_VARIANT).v
endif

# Read with slang and map general multipliers as Booth arrays, as make synth does
# Set MSL_BOOTH=0 where a multiplier has a tied operand, because make synth
# found plain shifted adds shallower than a Booth array for a constant
MSL_BOOTH ?= 1
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_OPERATIONS_ARGS = $(if $(filter 1,$(MSL_BOOTH)),-booth) -extra-map $(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
export ADDER_MAP_FILE =

# Map the large delay lines to the register-file macros
MSL_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MSL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MSL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Time the slow and the fast corner, and build at the slow one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Raise the hold buffer limit where MSL_HOLD_BUFFERS gives a percentage
ifneq ($(MSL_HOLD_BUFFERS),)
export MSL_HOLD_BUFFERS
export PRE_CTS_TCL = $(MSL_REPO)/syn/pnr/hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(MSL_REPO)/syn/pnr/hold.tcl
endif
