# ============================================================================
# config.mk : OpenROAD flow settings for one unit
# ============================================================================

# REPO_DIR, RTL_F (the file list of the build), PNR_SIZE (small or full) and
# PNR_TOP (the top level or one unit) come from the top-level Makefile
export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)_$(PNR_SIZE)

# File list: sources, include directories and defines, one -f level deep
RTL_F_WORDS = $(shell cd $(REPO_DIR) && sed -e 's|//.*||' $(RTL_F) \
  $$(sed -n 's|^ *-f *||p' $(RTL_F)))
in_repo = $(foreach path,$(1),$(if $(filter /%,$(path)),$(path),$(REPO_DIR)/$(path)))
export VERILOG_FILES        = $(call in_repo,$(filter-out -f +% %.f,$(RTL_F_WORDS)))
export VERILOG_INCLUDE_DIRS = $(call in_repo,$(patsubst +incdir+%,%,$(filter +incdir+%,$(RTL_F_WORDS))))
export VERILOG_DEFINES      = $(addprefix -D ,$(sort JF_ASAP7_MACROS \
  $(patsubst +define+%,%,$(filter +define+%,$(RTL_F_WORDS)))))
export SDC_FILE             = $(REPO_DIR)/syn/jf_pifo.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# RAM macros, every kind the wrappers can pick
MACRO_NAMES = $(basename $(notdir $(wildcard $(REPO_DIR)/rtl/lib/asap7/fake*.v)))
export ADDITIONAL_LEFS = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners: setup at the slow corner, setup and hold at both
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export PLACE_DENSITY    = 0.60

# Macro halo and core size. The power grid keeps the cell rows 2 um clear of
# every macro and adds M5 straps to a channel of rows that no strap reaches.
# It could not fit them in a channel of 0.8 um left between two full-size
# macros a little more than two 2 um halos apart, while it repaired channels
# of 2.3 um and wider. At full size the side halo is therefore 3.5 um, so no
# channel between macros is narrower than 3 um, and the core grows to give
# the macro placer the same room.
ifeq ($(PNR_SIZE),full)
export CORE_UTILIZATION = 30
export MACRO_PLACE_HALO = 3.5 2
else
export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 2 2
endif

# Insertion delay of the chip's clock tree at the registers beside the unit
# (ps), read by the SDC, at the slow and at the fast corner. The reduced-size
# units keep the clock at the port, because their own trees are short and
# their layouts were signed off so.
ifeq ($(PNR_SIZE),full)
export JF_CLOCK_LATENCY      = 850
export JF_CLOCK_LATENCY_FAST = 425
else
export JF_CLOCK_LATENCY      = 0
export JF_CLOCK_LATENCY_FAST = 0
endif
