# Layout flow configuration

# Unit or reduced-size top, chosen from the project Makefile
DMP_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
DMP_TOP ?= dmp_slot_scheduler
DMP_PARAMS ?=
DMP_CORE ?=

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = $(DMP_TOP)
export DESIGN_NICKNAME = $(DMP_TOP)

# Sources from the RTL file lists, with the RAM wrappers mapped to SRAM macros.
# The HSR/PRP and transparent-clock engines and their units take their own lists.
DMP_RTL_LIST = $(if $(filter dmp_hsr_%,$(DMP_TOP)),rtl/hsr/dmp_hsr.f,$(if $(filter dmp_tc_%,$(DMP_TOP)),rtl/tc/dmp_tc.f,rtl/dmp.f))
DMP_LIST_WORDS := $(shell cat $(DMP_ROOT)/$(DMP_RTL_LIST) $(DMP_ROOT)/rtl/dmp_sram_macros.f)
export VERILOG_FILES = $(addprefix $(DMP_ROOT)/,$(filter %.sv %.v,$(DMP_LIST_WORDS)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(DMP_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(DMP_LIST_WORDS))))
export VERILOG_DEFINES = -DDMP_SRAM_MACROS
export VERILOG_TOP_PARAMS = $(DMP_PARAMS)
export SDC_FILE = $(DMP_ROOT)/syn/constraint.sdc

# Synthesis and corners
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# SRAM macros behind the RAM wrappers
DMP_SRAM = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
DMP_MACROS = \
  RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_1P_512x32_c2_bm_bist \
  RM_IHPSG13_1P_512x16_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_1P_1024x16_c2_bm_bist \
  RM_IHPSG13_1P_1024x8_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist \
  RM_IHPSG13_2P_1024x16_c2_bm_bist
export ADDITIONAL_LEFS = $(foreach macro,$(DMP_MACROS),$(DMP_SRAM)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(DMP_MACROS),$(DMP_SRAM)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(DMP_MACROS),$(DMP_SRAM)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(DMP_MACROS),$(DMP_SRAM)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(DMP_MACROS),$(DMP_SRAM)/lib/$(macro)_fast_1p32V_m55C.lib)
export PDN_TCL = $(DMP_ROOT)/syn/pdn.tcl

# Macro rows of the table and the queue
# The macro placer stacked these SRAMs in columns with their pin edges facing
# 40 um channels, where global routing overflowed. Each unit instead places one
# row of macros below and one above a logic band, with every pin edge facing
# the band, and keeps its ports on the band's sides toward its neighbours.
ifeq ($(DMP_TOP),dmp_match_table)
DMP_DIE_AREA = 0 0 2475 985
DMP_CORE_AREA = 20.16 22.68 2454.72 963.9
DMP_DENSITY_UNIT = 0.5
export MACRO_PLACEMENT_TCL = $(DMP_ROOT)/syn/dmp_match_table_macros.tcl
export IO_CONSTRAINTS = $(DMP_ROOT)/syn/dmp_match_table_pins.tcl
# Both tokens are wider than the band's edges at the default pin spacing
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
# The event queue's first detailed routing on these rows ended its first pass
# with 20,582 Metal2 and Metal3 faults among the band's cells, so its band is
# placed at a density of 0.4 and global routing keeps a quarter of each layer
# for the detailed router (syn/dmp_fastroute.tcl).
ifeq ($(DMP_TOP),dmp_event_queue)
DMP_DIE_AREA = 0 0 2185 924
DMP_CORE_AREA = 20.16 22.68 2164.32 903.42
DMP_DENSITY_UNIT = 0.4
export FASTROUTE_TCL = $(DMP_ROOT)/syn/dmp_fastroute.tcl
export MACRO_PLACEMENT_TCL = $(DMP_ROOT)/syn/dmp_event_queue_macros.tcl
export IO_CONSTRAINTS = $(DMP_ROOT)/syn/dmp_event_queue_pins.tcl
# The power grid cannot reach a row left in the 20 um gap between two banks
export TAPCELL_TCL = $(DMP_ROOT)/syn/dmp_macro_rows_tapcell.tcl
endif
# The transparent-clock capture queue takes the same rows for its four record
# tiles. Its 1,804 ports sit on the band's two sides at one track of spacing,
# which sets the band at about 600 um.
ifeq ($(DMP_TOP),dmp_tc_capture_queue)
DMP_DIE_AREA = 0 0 1472 1499
DMP_CORE_AREA = 20.16 22.68 1451.52 1477.98
DMP_DENSITY_UNIT = 0.4
export FASTROUTE_TCL = $(DMP_ROOT)/syn/dmp_fastroute.tcl
export MACRO_PLACEMENT_TCL = $(DMP_ROOT)/syn/dmp_tc_capture_queue_macros.tcl
export IO_CONSTRAINTS = $(DMP_ROOT)/syn/dmp_tc_capture_queue_pins.tcl
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export TAPCELL_TCL = $(DMP_ROOT)/syn/dmp_macro_rows_tapcell.tcl
# Each of the 1,664 record inputs feeds a holding flop straight from its port,
# and the first layout stopped in hold repair at the flow's limit of a fifth
# of the instances. The same placement needs about 2,800 buffers.
export PRE_CTS_TCL = $(DMP_ROOT)/syn/dmp_hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(DMP_ROOT)/syn/dmp_hold_repair.tcl
endif

# The HSR/PRP engine's first two layouts, with the flow's macro placer, routed
# globally and then left tens of thousands of Metal2 shorts and spacing faults
# in detailed routing. Its six table macros take the match table's rows, and
# its band is 726 um high, so that the cells fill about 30 percent of it at a
# density of 0.4.
ifeq ($(DMP_TOP),dmp_hsr_top)
DMP_DIE_AREA = 0 0 2475 1530
DMP_CORE_AREA = 20.16 22.68 2454.72 1508.22
DMP_DENSITY_UNIT = 0.4
export FASTROUTE_TCL = $(DMP_ROOT)/syn/dmp_fastroute.tcl
export MACRO_PLACEMENT_TCL = $(DMP_ROOT)/syn/dmp_hsr_top_macros.tcl
export IO_CONSTRAINTS = $(DMP_ROOT)/syn/dmp_hsr_top_pins.tcl
export TAPCELL_TCL = $(DMP_ROOT)/syn/dmp_macro_rows_tapcell.tcl
endif

# Slot scheduler
# The eight parser descriptors, the host command and the token give the
# scheduler about 3,200 ports around a small core. A 500 um core holds them at
# one track of spacing.
# Its cells are spread at a density of 0.35, and global routing keeps a
# quarter of each layer for the detailed router (syn/dmp_fastroute.tcl).
ifeq ($(DMP_TOP),dmp_slot_scheduler)
DMP_CORE_UNIT = 500
DMP_DENSITY_UNIT = 0.35
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export FASTROUTE_TCL = $(DMP_ROOT)/syn/dmp_fastroute.tcl
endif

# Transparent-clock register block
# Its first layout routed globally without overflow at the default density,
# but the first detailed routing pass left 11,573 faults, nearly all Metal2
# shorts and spacing among the pin accesses. Its cells are therefore spread at
# a density of 0.45, and global routing keeps a quarter of each layer for the
# detailed router (syn/dmp_fastroute.tcl). Hold repair also put a 0.58 ns
# buffer on psel, which starts the combinational path to regs_queue_pop, and
# left that path 0.06 ns after global routing. With a setup margin, hold
# repair delays no path below 0.3 ns of setup slack, and setup repair aims
# for that margin.
ifeq ($(DMP_TOP),dmp_tc_regs)
DMP_DENSITY_UNIT = 0.45
export FASTROUTE_TCL = $(DMP_ROOT)/syn/dmp_fastroute.tcl
export SETUP_SLACK_MARGIN = 0.3
endif

# Floorplan
# The power ring needs a core of at least 100 um placed 20 um inside the die.
# A unit with macro rows has its own die. Otherwise DMP_CORE, or the unit's
# own side, gives the side of a square core in um, or the core follows the
# utilization.
ifneq ($(DMP_DIE_AREA),)
export DIE_AREA = $(DMP_DIE_AREA)
export CORE_AREA = $(DMP_CORE_AREA)
else ifneq ($(or $(DMP_CORE),$(DMP_CORE_UNIT)),)
DMP_CORE_SIDE = $(or $(DMP_CORE),$(DMP_CORE_UNIT))
export DIE_AREA = 0 0 $(shell echo $$(($(DMP_CORE_SIDE) + 40))) $(shell echo $$(($(DMP_CORE_SIDE) + 40)))
export CORE_AREA = 20 20 $(shell echo $$(($(DMP_CORE_SIDE) + 20))) $(shell echo $$(($(DMP_CORE_SIDE) + 20)))
else
export CORE_UTILIZATION = $(or $(DMP_UTILIZATION),40)
export CORE_MARGIN = 20
endif
export PLACE_DENSITY = $(or $(DMP_DENSITY_UNIT),$(DMP_DENSITY),0.6)
export MACRO_PLACE_HALO = 20 20
