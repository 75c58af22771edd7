# One config for every block of gsl_top at the layout size. GSL_UNIT names the
# instance by its path (u_credit, u_xfr_tx.u_row0), GSL_ROOT the repository and
# WORK_HOME the build folder.
GSL_UNIT ?= u_credit
GSL_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/../..)

# UNITS
# The instances of gsl_top as elaborated with LAYOUT=1 in the memory build
# (u_coh from the coherent build), down to those inside units, with the ports
# that each child takes straight from its parent, so the cuts follow gsl_top
# without a second copy here. pnr.sh writes the table afresh at the start of every run.
unit_table := $(WORK_HOME)/units.mk
ifeq ($(wildcard $(unit_table)),)
$(shell mkdir -p $(WORK_HOME) && python3 $(GSL_ROOT)/syn/pnr/units.py $(GSL_ROOT) $(unit_table))
endif
include $(unit_table)

ifeq ($(gsl_module_$(GSL_UNIT)),)
$(error unknown unit $(GSL_UNIT))
endif

# BLOCKS
# A unit above 60,000 cells is laid out as several blocks. gsl_cut_<block>
# lists the children that are taken out of a block and laid out as blocks of
# their own. Their ports become ports of the block.
gsl_cut_u_xfr_tx := u_row0 u_row1
gsl_cut_u_xfr_rx := u_msg
gsl_cut_u_xfr_rx.u_msg := u_row0 u_row1
gsl_cut_u_rx_exec := u_atomic u_win

ifneq ($(gsl_cut_$(GSL_UNIT)),)
export GSL_CUT = $(gsl_cut_$(GSL_UNIT))
export GSL_CUT_FEEDS = $(foreach child,$(GSL_CUT),$(addprefix $(child)_,$(gsl_feeds_$(GSL_UNIT).$(child))))
export GSL_CUT_DRIVES = $(foreach child,$(GSL_CUT),$(gsl_drives_$(GSL_UNIT).$(child)))
export SYNTH_CANONICALIZE_TCL = $(GSL_ROOT)/syn/pnr/cut.tcl
endif

# NETLIST
# Every block is laid out from the netlist of make synth LAYOUT=1 in
# GSL_SYNTH, whose whole-design timing set the port budgets. Synthesized
# again here, a block saw no port delays and ABC mapped its late port logic
# for area. In gsl_atomic the input path from slot_release to the atomic
# state became a chain of ten gates and missed its budget by 68 ps after the
# clock tree. design.modules of the build gives the unit netlist and the
# module of each block.
GSL_SYNTH ?= $(GSL_ROOT)/build/synth/layout
gsl_build := $(if $(filter u_coh,$(GSL_UNIT)),coh,mem)
gsl_netlist := $(shell awk '$$1 == "$(GSL_UNIT)" { print $$2, $$3 }' $(GSL_SYNTH)/$(gsl_build)/design.modules 2> /dev/null)
ifeq ($(words $(gsl_netlist)),2)
export DESIGN_NAME = $(word 2,$(gsl_netlist))
export VERILOG_FILES = $(GSL_SYNTH)/$(gsl_build)/$(word 1,$(gsl_netlist)).v
else
$(error no netlist of $(GSL_UNIT) in $(GSL_SYNTH)/$(gsl_build)/design.modules, run make synth LAYOUT=1)
endif
export GSL_BUDGET ?= $(GSL_SYNTH)/$(gsl_build)/budget/$(GSL_UNIT).sdc

# DESIGN
export PLATFORM = asap7
export DESIGN_NICKNAME = $(GSL_UNIT)
export SDC_FILE = $(GSL_ROOT)/syn/pnr/constraint.sdc

# SYNTHESIS
# The netlist is already mapped, so the flow's synthesis only cuts children
# out and finds nothing left to map.
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# MACROS
macro_names := $(notdir $(basename $(wildcard $(FLOW_HOME)/platforms/asap7/lef/fakeram7_*.lef \
  $(FLOW_HOME)/platforms/asap7/lef/fakeregfile_*.lef)))
export ADDITIONAL_LEFS = $(foreach name,$(macro_names),$(FLOW_HOME)/platforms/asap7/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(macro_names),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(name).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.60

# The link units check or generate a CRC-32 over 2,016 bits. Its XOR trees
# cross the whole flit, and at 40% the placer kept reverting its routability
# passes on u_link_rx (weighted congestion about 1.07 after 12 passes), so
# these two units get a larger core.
ifneq ($(filter u_link_rx u_link_tx,$(GSL_UNIT)),)
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.45
endif

# CLOCK TREE
# TritonCTS gives the eight replay buffer macros of u_link_tx two leaf nets of
# four, each over about 75 by 75 um, and balances the macro tree against the
# registers without the resistance of those nets. Estimated after placement
# they put the macro clock pins up to 180 ps behind the registers, and hold
# repair on the write data from the input ports stopped at its buffer limit.
# Clock wires longer than 40 um are buffered as soon as the tree is built.
ifeq ($(GSL_UNIT),u_link_tx)
export PRE_CTS_TCL = $(GSL_ROOT)/syn/pnr/cts_wire.tcl
export GSL_CLOCK_WIRE = 40
endif

# PORTS
# A block port is a boundary inside the chip, and the SDC already models the
# neighbour's driver and load. Buffered on both sides, every crossing paid
# about 60 ps twice, which gsl_atomic lost on the path from slot_release, so
# the ports are not buffered.
export DONT_BUFFER_PORTS = 1

# Pins go on every track of M4 and M5, because the small units have more
# ports than the default spacing of two tracks fits around their die. clk is
# placed first and keeps its neighbouring tracks free (clk_pin.tcl).
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PRE_IO_PLACEMENT_TCL = $(GSL_ROOT)/syn/pnr/clk_pin.tcl

# STAGING ROWS OF U_AXI_TX
# Each of the nine staging row macros has 512 data pins on every M4 track of
# one side and blocks M1 to M4 over its area. Against a side edge, a macro
# leaves only M6 to reach the pins behind it. The macro placer put columns of
# them along both side edges, the pin placer put 1,624 pins on the east edge
# behind one of them, and global routing overflowed M6 and M4 there by 1,038.
# The macros are therefore placed by a script in three columns centred on the
# core, and no pin is placed on the side edges beside them. The die is fixed,
# so that the exclusions below match the columns, and has about 11% more area
# than at 40% utilization, which leaves 12,632 pin slots for 4,481 pins.
ifeq ($(GSL_UNIT),u_axi_tx)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 230 230
export CORE_AREA = 1.08 1.08 228.92 228.92
export MACRO_PLACEMENT_TCL = $(GSL_ROOT)/syn/pnr/axi_tx_macros.tcl
export PLACE_PINS_ARGS += -exclude left:38-192 -exclude right:38-192

# The macros' clock pins are reached about 70 ps later than the registers
# that write them at BC, and their data inputs have a 50 ps hold time, so
# most write data inputs need a chain of hold buffers, which hold repair ends
# at zero slack. Hold repair after the clock tree and after global routing
# aims 20 ps above zero here, because with no margin global routing ended at
# -0.1 ps on three endpoints and detailed routing is not followed by a repair.
export HOLD_SLACK_MARGIN = 20
endif
