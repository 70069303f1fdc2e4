# Place and route of one unit on ASAP7

# Pick the unit and its sizes
# Each unit is run on its own, because the whole block (about 975,000 cells as
# mapped in the small build) is far beyond what the flow routes on this
# machine. A unit runs with the small build's parameters where it maps to fewer
# than 40,000 cells, because a run of 60,000 cells takes 18 GB and the
# machine is shared. The framer, decision, egress and gate cancel queue have
# no size parameter. Every top-level unit has a run of its own, and one that
# maps to more than 40,000 cells at every size that keeps its structure stops
# there and fails: the audit and static units at the small build's sizes, and
# the kill unit, lookup, order table, execution lane and exposure unit at the
# reduced sizes below. Those five are also laid out by their submodules.
# The kill sweep at 16 accounts maps to 40,167 cells, so it runs with 8
# accounts and 1,024 handles, which keep its 16 banks of 32 handles and
# shorten the walk to two rows. Its gate-level tests take a netlist of the
# small build's sizes instead. The kill verdict runs at the small build's
# sizes. The ownership summary keeps 16 banks of 32 handles at any size and
# maps to 53,785 cells even at 2 accounts and 512 handles, so it has no run.
# The lookup, order table and exposure submodules run at the parameters that
# their parent gives them at 512 handles, 512 instruments and 256 accounts.
# From 512 instruments and 512 handles every table of the lookup and the
# order store maps to macros. At 256 instruments the eight slot RAMs of the
# instrument table have 64 rows and map to flops. The exposure unit's order
# and execution arithmetic map to about 128,000 and 77,000 cells, so they run
# only inside their parent, and so does the execution lane's release logic,
# which is combinational and gives the SDC no register to reference.
UNIT ?= szp_framer

SZP_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

UNIT_PARAMS_szp_framer     =
UNIT_PARAMS_szp_egress     =
UNIT_PARAMS_szp_egress_cancel =
UNIT_PARAMS_szp_decision   =
UNIT_PARAMS_szp_issue      = NUM_SESSIONS 1
UNIT_PARAMS_szp_kill       = NUM_SESSIONS 1 NUM_ACCOUNTS 16 NUM_HANDLES 1024
UNIT_PARAMS_szp_kill_sweep = NUM_SESSIONS 1 NUM_ACCOUNTS 8 NUM_HANDLES 1024
UNIT_PARAMS_szp_kill_verdict = NUM_SESSIONS 1 NUM_ACCOUNTS 256
UNIT_PARAMS_szp_rate       = NUM_SESSIONS 1 NUM_ACCOUNTS 256
UNIT_PARAMS_szp_static     = NUM_INSTRUMENTS 4096
UNIT_PARAMS_szp_audit      = NUM_ACCOUNTS 256
UNIT_PARAMS_szp_config     = NUM_SESSIONS 1 NUM_ACCOUNTS 256 NUM_INSTRUMENTS 4096 NUM_HANDLES 8192
UNIT_PARAMS_szp_lookup     = NUM_INSTRUMENTS 512 NUM_HANDLES 512
UNIT_PARAMS_szp_lookup_instr = NUM_INSTRUMENTS 512 INIT_W 10
UNIT_PARAMS_szp_lookup_coid = NUM_HANDLES 512
UNIT_PARAMS_szp_lookup_ai  = NUM_HANDLES 512
UNIT_PARAMS_szp_order_table = NUM_HANDLES 512
UNIT_PARAMS_szp_order_store = NUM_HANDLES 512
UNIT_PARAMS_szp_order_free_list = NUM_HANDLES 512
UNIT_PARAMS_szp_order_notional =
UNIT_PARAMS_szp_exec       = NUM_HANDLES 512
UNIT_PARAMS_szp_exposure   = NUM_ACCOUNTS 256 NUM_HANDLES 512
UNIT_PARAMS_szp_exposure_ledger = NUM_ACCOUNTS 256 NUM_HANDLES 512
UNIT_PARAMS_szp_exposure_view =
UNIT_PARAMS_szp_exposure_net =
UNIT_PARAMS_szp_exposure_fill =
UNIT_PARAMS_szp_exposure_readback =

GATE_PARAMS_szp_kill_sweep = NUM_SESSIONS 1 NUM_ACCOUNTS 256 NUM_HANDLES 8192
GATE_PARAMS_szp_lookup_instr = NUM_INSTRUMENTS 4096 INIT_W 14
GATE_PARAMS_szp_lookup_coid = NUM_HANDLES 8192
GATE_PARAMS_szp_lookup_ai  = NUM_HANDLES 8192
GATE_PARAMS_szp_order_store = NUM_HANDLES 8192
GATE_PARAMS_szp_order_free_list = NUM_HANDLES 8192
GATE_PARAMS_szp_exposure_ledger = NUM_ACCOUNTS 256 NUM_HANDLES 8192

export PLATFORM            = asap7
export DESIGN_NAME         = $(UNIT)
export DESIGN_NICKNAME     = $(UNIT)
export VERILOG_TOP_PARAMS  = $(UNIT_PARAMS_$(UNIT))

# Read the sources of the large build with the RAM macro view
SZP_SOURCES = $(shell grep -h -v -e '^//' -e '^-' -e '^+' \
  $(SZP_ROOT)/rtl/szp_large.f $(SZP_ROOT)/syn/szp_ram_macros.f)
export VERILOG_FILES       = $(addprefix $(SZP_ROOT)/,$(SZP_SOURCES))
export VERILOG_DEFINES     = -D SZP_SYNTH_MACROS
export SDC_FILE            = $(SZP_ROOT)/syn/szp_pnr.sdc

# Elaborate with slang
# A unit's interface ports become flat ports named after the modport signals.
# Only arrays marked as RAM become memories, as in make synth, because the flow
# stops on any other array past 4,096 bits (the rate unit's account state).
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_SLANG_ARGS    = --allow-toplevel-iface-ports --no-implicit-memories
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      =

# Add the RAM macros
SZP_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS     = $(foreach macro,$(SZP_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(SZP_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2

# Time the slow and fast corners
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Raise the hold repair budget after clock tree synthesis and global route
# Repair hold to 25 ps above zero, because no repair follows detailed route
# and the extracted wires took up to 5 ps more than the estimates of global
# route in the framer and decision runs. The port hold budget of the SDC is
# unchanged, only the repair target moves.
export PRE_CTS_TCL          = $(SZP_ROOT)/syn/szp_pnr_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SZP_ROOT)/syn/szp_pnr_hold.tcl
export HOLD_SLACK_MARGIN    = 25

# Size the floorplan
# The die edge holds about 10 pins per um on M4 and M5. The issue unit has
# more port bits than a die at 40 % utilization can place on its edge (2,128),
# so it gets a larger die, and so does the kill sweep (below). The kill
# verdict runs at 15 %, because its four macros take most of a die at 40 %.
# With its macros in a row in the middle of the core, detailed route found
# no path to some macro pins, so the flow's macro placer places them. The configuration
# unit's 66 macros left 6 cells that detailed placement could not legalize at
# 40 %, so it gets 30 %. The audit unit's hold repair after clock tree
# synthesis left 262 of its hold buffers unplaced at 40 %, so it gets 30 % too.
# The decision gained the slot interface's read-ahead ports, and at 40 % pin
# placement found 3,004 positions for its 3,072 pins, so it gets 35 %.
UNIT_UTILIZATION_szp_issue      = 25
UNIT_UTILIZATION_szp_decision   = 35
UNIT_UTILIZATION_szp_kill_sweep = 25
UNIT_UTILIZATION_szp_config     = 30
UNIT_UTILIZATION_szp_audit      = 30
UNIT_UTILIZATION_szp_order_store = 30
UNIT_UTILIZATION_szp_exposure_ledger = 30
UNIT_UTILIZATION_szp_exposure_view = 15
UNIT_UTILIZATION_szp_kill_verdict = 15
export CORE_UTILIZATION    ?= $(or $(UNIT_UTILIZATION_$(UNIT)),40)

# Place the configuration unit's macros in rows in the middle of the die
# The macro placer put its 60 tall RAM macros against the die edge, 4 um
# apart, and pin placement then put most pins in front of a macro or in a gap
# between two, where no row lies within reach. Detailed placement could not
# legalize some of their port buffers. In rows 10 um apart in the middle of
# the core, the macros leave free rows behind every pin.
UNIT_MACRO_ROWS_szp_config = 620
export MACRO_ROW_WIDTH     = $(UNIT_MACRO_ROWS_$(UNIT))
export MACRO_GAP_X         = 10
export MACRO_GAP_Y         = 12
export MACRO_PLACEMENT_TCL = $(if $(MACRO_ROW_WIDTH),$(SZP_ROOT)/syn/szp_pnr_macro_rows.tcl)

# Place the kill sweep's pins on two more layers
# Its 8,776 port bits fill the edge of a die at 9 % on M4 and M5 alone, and the
# detailed route of that die ran past 20 GB. Pins on M6 and M7 as well let
# the die shrink to 25 %.
UNIT_PIN_LAYERS_H_szp_kill_sweep = M4 M6
UNIT_PIN_LAYERS_V_szp_kill_sweep = M5 M7
ifneq ($(UNIT_PIN_LAYERS_H_$(UNIT)),)
export IO_PLACER_H         = $(UNIT_PIN_LAYERS_H_$(UNIT))
export IO_PLACER_V         = $(UNIT_PIN_LAYERS_V_$(UNIT))
endif
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       ?= 0.60
