SMIE_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)
SMIE_UNIT ?= smie_top

export PLATFORM = asap7
export DESIGN_NICKNAME = smie
export DESIGN_NAME = $(SMIE_UNIT)

export VERILOG_FILES = $(addprefix $(SMIE_ROOT)/,$(shell grep -v '^ *$$' $(SMIE_ROOT)/rtl/smie.f))
export SDC_FILE = $(SMIE_ROOT)/syn/constraint.sdc
export VERILOG_DEFINES = -D SMIE_ASAP7_MACROS
ifeq ($(SMIE_UNIT),smie_top)
export VERILOG_TOP_PARAMS = SMIE_HAS_SEARCH 1 SMIE_HAS_SCRUB 1
endif
ifeq ($(SMIE_UNIT),smie_ingress)
export VERILOG_TOP_PARAMS = PORT $(or $(SMIE_PORT),0)
endif

# Parts of the large units are laid out on their own, with the parameters their parent gives them.
# The AES stage, MAC final stage and S-box harnesses in syn/parts put registers around the
# combinational rounds.
ifneq ($(SMIE_PARAMS),)
export VERILOG_TOP_PARAMS = $(SMIE_PARAMS)
endif
ifneq ($(wildcard $(SMIE_ROOT)/syn/parts/$(SMIE_UNIT).sv),)
export VERILOG_FILES += $(SMIE_ROOT)/syn/parts/$(SMIE_UNIT).sv
endif

# Layout runs of the op table and the arbiter at reduced sizes set the size defines of smie_pkg.
# The full-design run sets none.
ifneq ($(SMIE_DEFINES),)
export VERILOG_DEFINES += $(foreach define,$(SMIE_DEFINES),-D $(define))
endif

# Runs that leave out the S-boxes, which the S-box parts lay out, replace the modules named here
# with the files of the same name in syn/parts/standin.
ifneq ($(SMIE_STANDINS),)
export VERILOG_FILES := $(filter-out $(addprefix $(SMIE_ROOT)/rtl/,$(addsuffix .sv,$(SMIE_STANDINS))),\
  $(VERILOG_FILES)) $(addprefix $(SMIE_ROOT)/syn/parts/standin/,$(addsuffix .sv,$(SMIE_STANDINS)))
endif

# the full-design run synthesizes the top-level glue with every unit left as a black box
ifneq ($(SMIE_BLACKBOXES),)
export SYNTH_BLACKBOXES = $(SMIE_BLACKBOXES)
endif

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
# The op table's line CAM (256 x 34) compares every entry each cycle and stays flops. Every
# other array over 4,096 bits fails syn/check_memories.py unless syn/flop_arrays.txt names it.
export SYNTH_MEMORY_MAX_BITS = 8704
# The op table maps with ABC's area script, because the speed script had not finished its
# 411,000 cells after 57 minutes of CPU time. Its paths still keep over 1 ns of slack. Its parts
# map the same way, so that their layouts start from the gates of the op table's netlist.
ifneq ($(filter smie_optable smie_optable_%,$(SMIE_UNIT)),)
export ABC_AREA = 1
endif

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ram macros
SMIE_MACROS = fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(SMIE_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SMIE_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
