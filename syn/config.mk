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

# The 2,600 input pins of the data buffer macros need 50 ps of hold, which
# with the 50 ps clock uncertainty is more than the clock-to-output of the
# flip-flops and the minimum input delay that drive them. Hold repair with
# BUFx2, about 16 ps at BC, reached its buffer limit. The platform's hold
# buffer HB4xp67 gives about 38 ps for 1.4 times the area, so it is taken
# off the dont-use list, and every other cell of that list stays on it.
# The port buffers are kept at BUFx2, because with HB4xp67 allowed the flow
# put it on all 2,612 ports, and the two on the worst path from an input
# port to an output port then took 204 ps at WC. Global routing ends with a
# few overflows beside the read data buffer macros, where the hold buffers
# crowd the write data nets, and they are left to the detailed router. The
# whole small build, which is placed and timed but not routed, has the same
# macros and takes the same settings, because with BUFx2 alone its 12,166 hold
# buffers left the detailed placement beside the macros with no legal site.
ifneq ($(filter $(HZ_UNIT),hz_axi_front hz_ddr5_mc),)
export BUFFER_PORTS_ARGS       = -buffer_cell BUFx2_ASAP7_75t_R
export GLOBAL_ROUTE_ARGS       = -congestion_iterations 30 \
                                 -congestion_report_iter_step 5 -verbose \
                                 -allow_congestion
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp2_ASAP7* *xp25_ASAP7* \
                                 *xp33_ASAP7* *xp5_ASAP7* *xp75_ASAP7* \
                                 AOI31xp67_ASAP7* HB1xp67_ASAP7* \
                                 HB2xp67_ASAP7* HB3xp67_ASAP7* \
                                 INVxp67_ASAP7* NAND2xp67_ASAP7* \
                                 NOR2xp67_ASAP7* OAI31xp67_ASAP7* SDF* ICG*
endif
