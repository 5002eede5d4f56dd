PNR_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
include $(PNR_HOME)/units.mk

ifeq ($(filter $(UNIT),$(PNR_UNITS) $(PNR_PARTS) $(PNR_TOP)),)
$(error UNIT must be one of $(PNR_UNITS) $(PNR_PARTS) $(PNR_TOP))
endif

export PLATFORM = asap7
export DESIGN_NAME = ask_$(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(addprefix $(PNR_HOME)/../,$(filter-out -G%,$(shell cat $(PNR_HOME)/../rtl/ask_layout.f)))
export SDC_FILE = $(PNR_HOME)/ask_unit.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# The RAM wrapper maps large arrays to these, and the project's make names
# them in PNR_MACROS. Their Liberty files have one typical corner, which both
# corners read.
ifeq ($(strip $(PNR_MACROS)),)
$(error PNR_MACROS names no RAM macro)
endif
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
# Macros keep the platform's halo of 10 um. With 2 um, neighbouring register
# files stood 2 um apart and the router could not reach their pins through
# the gap.
export MACRO_PLACE_HALO = 10 10
# Pin columns go midway between M5 tracks, clear of the macros' own rails,
# and M5 is blocked over them so that their pins are reached on M4.
export POST_MACRO_PLACE_TCL = $(PNR_HOME)/macro_tracks.tcl
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
# Units whose macros are tall next to their logic get a larger core, so that
# the square core holds the macros with their halos. So do the two timeline
# units with over 4,000 port bits, for the pins to fit on the die edge. stat
# and qm_adm route clean at 45% since the macros are moved by macro_tracks.tcl.
PNR_UTILIZATION_DEFAULT := 45
PNR_UTILIZATION_cls := 17
PNR_UTILIZATION_ing := 30
PNR_UTILIZATION_csr := 30
PNR_UTILIZATION_pol := 28
PNR_UTILIZATION_tl_timeline := 8
PNR_UTILIZATION_tl_delim := 25
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION_$(UNIT)),$(PNR_UTILIZATION_DEFAULT))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = $(or $(PNR_DENSITY_$(UNIT)),0.60)

# TIMING
export HOLD_SLACK_MARGIN = 10
export PRE_CTS_TCL = $(PNR_HOME)/reset_recovery.tcl
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/unit_report.tcl

# BUFFER HOLD
# Every input bit of buf reaches a flop or macro whose clock arrives 250 to 700 ps after the
# port's 50 ps minimum delay at WC, so its hold repair needs more buffers than the repair's cap
# allows. The row data and addresses fan out to all eight macros of a bank, over wires whose
# routed delay the repair can only estimate. The global route step therefore asks for
# ASK_MACRO_HOLD_MARGIN more at the macro clock pins and finishes hold repair without the cap.
# map needs the same since its pass copy of the 128 suppressed bits added as many input-to-flop
# paths: the capped repair stopped with 1,106 endpoints left, its profile RAM's data pins among them.
ifneq ($(filter $(UNIT),buf map),)
export ASK_MACRO_HOLD_MARGIN = 50
export PRE_GLOBAL_ROUTE_TCL = $(PNR_HOME)/macro_hold_margin.tcl
export POST_GLOBAL_ROUTE_TCL = $(PNR_HOME)/hold_repair.tcl
endif

# TOP
# The whole layout build (UNIT=top) takes the constraints of synthesis, which
# cut the reset recovery paths in the same way as the unit SDC.
ifeq ($(UNIT),top)
export SDC_FILE = $(PNR_HOME)/../syn/ask_top.sdc

# The 124 macros take three quarters of the area, and with their halos they
# need about 390,000 um2 of the core. At 35% the square core is about 600,000
# um2, which leaves the cells their room at the usual density.
PNR_UTILIZATION_top := 35

# A halo of 12 um gives the pin columns of neighbouring register files more
# room to escape. Before the M5 blockage the router left 50 violations with
# 10 um, 45 of them at six pin columns, and 3 with 12 um, at one pin column.
export MACRO_PLACE_HALO = 12 12

# The router gets up to two more passes where it leaves violations.
export POST_DETAIL_ROUTE_TCL = $(PNR_HOME)/route_retry.tcl
endif
