# Layout of one unit of sandflat-jf on ASAP7
#
# The make call sets UNIT (the unit's top module), UNIT_FILELIST (its file
# list, with paths from REPO_ROOT) and REPO_ROOT. One configuration and one
# SDC serve every unit.

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# Sources
unit_files := $(shell sed -e 's://.*$$::' -e 's:\#.*$$::' $(UNIT_FILELIST) | tr -s ' \t' '\n\n' | grep -v '^[-+]' | grep .)
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(unit_files))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl
export SDC_FILE = $(REPO_ROOT)/syn/constraints.sdc

# Corners
# Setup is signed off at the slow corner and hold at the fast one.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros
# Spy and table RAMs map to the platform's fakeram7 and fakeregfile macros.
unit_macros := $(sort $(shell grep -ohE '\bfake(ram7|regfile)_[0-9]+x[0-9]+\b' $(VERILOG_FILES) /dev/null))
export ADDITIONAL_LEFS = $(foreach macro,$(unit_macros),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(unit_macros),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
ifeq ($(UNIT),sfj_lbuf)
# Its 26,442 port bits, not its cells, set the die of sfj_lbuf. At 45%
# utilization the die is far too small for them on two pin layers each
# way, and the 490 um die that they fit gave a clock tree about 450 ps
# deep, too deep for hold at the inputs. With pins on three layers each way
# a 170 um die holds 42,638 pin slots and its tree is about 250 ps deep
# (390 ps on a 300 um die). The row select of the programmable window
# heights chooses each output row among up to six held rows, and at 170 um
# global routing left hundreds of gcell edges short of tracks, so the die
# is 200 um.
export DIE_AREA = 0 0 200 200
export CORE_AREA = 2 2 198 198
else
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif
export PLACE_DENSITY_LB_ADDON = 0.20

# Pins
# Units pass whole crossings between them, so several have thousands of
# port bits. Pins take every track on two layers each way to fit the die,
# and on three in sfj_lbuf.
ifeq ($(UNIT),sfj_lbuf)
export IO_PLACER_H = M2 M4 M6
export IO_PLACER_V = M3 M5 M7
else
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Timing repair
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0

# Hooks
# The reset is timed from clock-tree synthesis on, and its paths are
# reported once the tree is built. The hook after the tree also finishes
# hold repair where the flow's pass stops at its buffer cap. The final hook
# writes the slack of each corner and the count of unrouted nets for the
# layout summary.
export PRE_CTS_TCL = $(REPO_ROOT)/syn/reset_timing.tcl
export POST_CTS_TCL = $(REPO_ROOT)/syn/cts_post.tcl
export POST_FINAL_REPORT_TCL = $(REPO_ROOT)/syn/final_post.tcl

# Per-unit settings
# Each block below serves one unit and gives its reason.

# sfj_win has 27,530 port bits, which is more than the 22,000 or so pin slots
# of a die at the utilization above. The die is set by the pins instead, at
# 216 um a side, which gives 31,260 slots and leaves the cells at about 22%.
ifeq ($(UNIT),sfj_win)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 216 216
export CORE_AREA = 2 2 214 214
export PRE_IO_PLACEMENT_TCL = $(REPO_ROOT)/syn/sfj_win_pins.tcl
endif

# sfj_win and sfj_cal register most of their inputs directly, and their clock
# trees of 16,000 to 18,000 sinks are about 260 ps to 290 ps deep at the slow
# corner, far more than the 104 ps minimum input delay. Hold repair then pads
# thousands of input paths. The platform's hold buffers HB1xp67 to HB4xp67
# are let back in for it, because they need about a third as many cells as
# the two-stage buffers (12,867 against 39,181 in sfj_cal after the clock
# tree). The list below is the platform's own, with its xp pattern split by
# first letter so that it leaves out the HB cells alone. The platform file
# sets the list after this one, so it is given as an override.
ifneq ($(filter sfj_win sfj_cal,$(UNIT)),)
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HA*xp*_ASAP7* \
	I*xp*_ASAP7* M*xp*_ASAP7* N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* SDF* ICG*
endif

# sfj_csr holds 50 spy macros, 42 for the input spy and 8 for the output
# spy. With their placement halos the macros cover about 26,500 um2 and
# synthesis gives about 8,600 um2 of cells, so on the 247 um die that the
# utilization above gives they would fill about 60% of the core. The
# 2,688-bit capture, write-back and playback buses run between the macro
# pins, so the die is set to 270 um, where they fill about half.
ifeq ($(UNIT),sfj_csr)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 270 270
export CORE_AREA = 2 2 268 268
endif
