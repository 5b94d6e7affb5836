# =============================================================================
# config.mk : OpenROAD flow settings for hz_ddr5_mc on ASAP7
# =============================================================================

export PLATFORM            = asap7

# HZ_REDUCED=1 builds the small sizes of hz_pkg, and HZ_UNIT names one unit
# to lay out on its own
HZ_UNIT                   ?= hz_ddr5_mc
export DESIGN_NAME         = $(HZ_UNIT)
ifeq ($(HZ_REDUCED),1)
export DESIGN_NICKNAME     = $(HZ_UNIT)_small
export VERILOG_DEFINES     = -D HZ_ASAP7_MACROS -D HZ_REDUCED
else
export DESIGN_NICKNAME     = $(HZ_UNIT)
export VERILOG_DEFINES     = -D HZ_ASAP7_MACROS
endif

export VERILOG_FILES       = $(HZ_VERILOG_FILES)
export SDC_FILE            = $(HZ_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL  = 1
export ADDER_MAP_FILE      =

export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
                             $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                             $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

# Hold is repaired with 5 ps to spare, because repair to zero left the fast
# corner a fraction of a picosecond short. A 20 ps margin ran out of the hold
# buffers that the repair may insert.
export HOLD_SLACK_MARGIN   = 5

# The write address and data pins of the count RAM macros in hz_prac need the
# macros' 50 ps of hold. With 5 ps to spare in clock tree synthesis, the routed
# layout ended 3.6 ps short on them at the fast corner.
ifeq ($(HZ_UNIT),hz_prac)
export HOLD_SLACK_MARGIN   = 15
endif

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55

# Larger clock sink clusters shorten the clock tree, because hold repair of
# the 649 input-to-register paths ran out of buffers with the default tree
ifeq ($(HZ_UNIT),hz_sched)
export CTS_CLUSTER_SIZE     = 60
export CTS_CLUSTER_DIAMETER = 100
endif

# The small hz_dfi_if has 3,651 pins, and the die of 40 percent utilization
# gives only 1,708 pin positions. The larger sink clusters of hz_sched are
# used as well, to keep the clock tree of the sparse die short.
ifeq ($(HZ_UNIT),hz_dfi_if)
export CORE_UTILIZATION     = 8
export CTS_CLUSTER_SIZE     = 60
export CTS_CLUSTER_DIAMETER = 100
endif

# The data buffer macros of hz_axi_front have all 152 signal pins on one
# edge, and the macro placer sets them side by side with pin edges facing.
# With a 2 um halo the 4 um channel between two such macros cannot carry the
# nets of both, and global routing ended with overflows there. A 5 um halo at
# the sides leaves channels of 10 um.
ifeq ($(HZ_UNIT),hz_axi_front)
export MACRO_PLACE_HALO        = 5 2
endif

# Hold repair of hz_axi_front may use the platform's hold buffer HB4xp67,
# about 38 ps at BC for 1.4 times the area of BUFx2, which the platform keeps
# on its dont-use list with the other cells of fractional drive. Every other
# cell of that list stays on it. About 4,000 endpoints of the unit need
# padding, because the 50 ps clock uncertainty for hold is more than the
# minimum input delay or the clock-to-output of a flip-flop. The port
# buffers are kept at BUFx2, because with HB4xp67 allowed the flow put it on
# all 2,612 ports, and the two on the worst path from an input port to an
# output port then took 204 ps at WC. The whole small build holds the same
# unit and takes the same cells.
ifneq ($(filter $(HZ_UNIT),hz_axi_front hz_ddr5_mc),)
export BUFFER_PORTS_ARGS       = -buffer_cell BUFx2_ASAP7_75t_R
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp2_ASAP7* *xp25_ASAP7* \
                                 *xp33_ASAP7* *xp5_ASAP7* *xp75_ASAP7* \
                                 AOI31xp67_ASAP7* HB1xp67_ASAP7* \
                                 HB2xp67_ASAP7* HB3xp67_ASAP7* \
                                 INVxp67_ASAP7* NAND2xp67_ASAP7* \
                                 NOR2xp67_ASAP7* OAI31xp67_ASAP7* SDF* ICG*
endif
