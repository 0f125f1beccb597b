# Pecos-TIADC on ASAP7 through OpenROAD-flow-scripts

# Paths are taken from this file, so the flow may run from any folder
TIC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYNTH_TOP ?= tic_top

export PLATFORM = asap7
export DESIGN_NAME = $(SYNTH_TOP)
export DESIGN_NICKNAME = tic

# A unit with interface ports is laid out through its wrapper in syn/units
# (TOP=tic_<unit>_layout), because slang takes no interface port on the top
# module. The wrapper only ties the interfaces to flat ports, so the unit
# sees the same config and SDC as every other run.
TIC_FILE_LISTS := $(TIC_ROOT)/rtl/tic_rtl.f $(wildcard $(TIC_ROOT)/syn/units/$(SYNTH_TOP).f)
export VERILOG_FILES = $(addprefix $(TIC_ROOT)/,$(filter %.sv %.v,$(shell sed -e 's://.*::' $(TIC_FILE_LISTS))))
export SDC_FILE = $(TIC_ROOT)/syn/constraint.sdc

# Front end and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Only the arithmetic bit cells and rows are kept, and everything else is
# flattened. slang names each instance's module after its path, which the
# flow's keep list cannot match, so syn/keep.tcl marks them by name pattern
# right after elaboration. We take the hierarchical path with a keep size no
# module reaches, because the flat path (SYNTH_HIERARCHICAL = 0) trips an
# assertion in Yosys's FSM extraction on the flattened block. TIC_KEEP_UNITS
# = 1 keeps the units as well, for a count by unit.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
export SYNTH_CANONICALIZE_TCL = $(TIC_ROOT)/syn/keep.tcl
export TIC_KEEP_UNITS ?= 0

# The lane RAM is two fake RAM macros, which tic_ram_sp instantiates when
# TIC_ASAP7_MACROS is defined. tic_clock_gate instantiates the platform's
# clock gate cell when TIC_ASAP7_CELLS is defined.
export VERILOG_DEFINES = -D TIC_ASAP7_MACROS -D TIC_ASAP7_CELLS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_32x46.lib

# ICGx1_ASAP7_75t_R is allowed, because the coefficient bank gates its clocks with it
# The platform sets the list after reading this file, so we override it whole
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* \
  ICGx1_ASAP7_75t_L ICGx1_ASAP7_75t_SL ICGx1_ASAP7_75t_SRAM ICGx2* ICGx3* ICGx4* ICGx5* ICGx6* ICGx8*

# Setup at WC, hold at BC
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY ?= 0.60
export IO_CONSTRAINTS = $(TIC_ROOT)/syn/pins.tcl
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks

# The lane RAM macros are placed by the macro placer with a 2 um halo
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Routing. Timing is repaired after clock tree synthesis. We skip the second
# repair after global route, because on the whole block it takes hours and,
# with a clock missed far, leaves nets the detailed router refuses (DRT-9419).
export SKIP_INCREMENTAL_REPAIR = 1
export POST_GLOBAL_ROUTE_TCL = $(TIC_ROOT)/syn/antennas.tcl
