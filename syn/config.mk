# ----------------------------------------------------------------------------
# config.mk: OpenROAD flow configuration for ASAP7
# ----------------------------------------------------------------------------
# OVF_SIZE selects the parameter set: chip for make synth, test for make pnr.
# OVF_TOP, OVF_FILELIST and OVF_PARAMS let one unit or wrapper be run alone
# from the same settings.

OVF_ROOT     := $(abspath $(dir $(DESIGN_CONFIG))..)
OVF_SIZE     ?= test
OVF_TOP      ?= ovf_top
OVF_FILELIST ?= rtl/ovf_top.f

# ============================================================================
# Design
# ============================================================================
export PLATFORM             = asap7
export DESIGN_NAME          = $(OVF_TOP)
export DESIGN_NICKNAME      = $(OVF_TOP)_$(OVF_SIZE)
export VERILOG_FILES        := $(shell python3 $(OVF_ROOT)/scripts/filelist.py $(OVF_FILELIST))
export VERILOG_INCLUDE_DIRS := $(shell python3 $(OVF_ROOT)/scripts/filelist.py --includes $(OVF_FILELIST))
export SDC_FILE             = $(OVF_ROOT)/syn/constraint.sdc

ifneq ($(OVF_PARAMS),)
export VERILOG_TOP_PARAMS   = $(OVF_PARAMS)
else ifeq ($(OVF_SIZE),chip)
export VERILOG_TOP_PARAMS   = N_BEAM 4 N_CHAN 1024 N_DM 1024 STREAM_WORDS 331776
else
export VERILOG_TOP_PARAMS   = N_BEAM 4 N_CHAN 64 N_DM 128 STREAM_WORDS 6144
endif

# ============================================================================
# Synthesis
# ============================================================================
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export SYNTH_HIERARCHICAL   = 0
export ADDER_MAP_FILE       :=

# ============================================================================
# Corners and macros
# ============================================================================
OVF_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
             fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
             fakeram7_2048x39

export ADDITIONAL_LEFS      = $(foreach m,$(OVF_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS      = $(foreach m,$(OVF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY      = fake.*

export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================
export CORE_UTILIZATION     ?= 40
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY        ?= 0.55
export MACRO_PLACE_HALO     = 2 2

# Hold is repaired with a margin, because after detailed routing the fast
# corner came out up to 5 ps worse than the estimate after global routing.
export HOLD_SLACK_MARGIN    = 20

# ============================================================================
# Per-unit layout settings
# ============================================================================
# At the defaults the router ended its first pass on ovf_ingest with 6,067
# violations, most of them M2 end-of-line keep-outs at cell pins, and needed
# 9.4 GB. Units whose small memories and FIFOs are flop arrays with read
# muxes (ovf_ingest, and ovf_norm_stats with 2,669 such flops) therefore get
# a larger core, a lower placement density and one free site on each side of
# every cell. ovf_top_glue holds the round time queue as 4,096 such flops.
OVF_FLOP_MEMORY_UNITS = ovf_ingest ovf_norm_stats ovf_top_glue

ifneq ($(filter $(OVF_TOP),$(OVF_FLOP_MEMORY_UNITS)),)
export CORE_UTILIZATION                   = 30
export PLACE_DENSITY                      = 0.45
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
endif

# ovf_state_mem is laid out with two beams, so it holds 8 fakeram7_2048x39
# macros of 20.3 um by 166.6 um (27,100 um^2) beside about 1,900 um^2 of
# cells. The detailed router keeps every finished worker of a batch (tiles of
# 7 by 7 gcells, up to 1,024 in a batch) until the batch is written back, and
# each holds 2 to 4 MB even over the macros, so a core that macros fill
# costs memory for its area alone. At 16 macros on a 55% core of 102,754
# um^2 the router ran out of memory. At 68% and an aspect ratio of 0.9 the
# core is about 216 um by 194 um, which takes the row of 8 with a channel of
# about 22 um for cells in the middle and a band of about 22 um above.
ifeq ($(OVF_TOP),ovf_state_mem)
export CORE_UTILIZATION  = 68
export CORE_ASPECT_RATIO = 0.9

# Clock tree synthesis balances the flops against the macro row. The routed
# two-beam tree reaches its flops 294 to 350 ps from the port at the slow
# corner and 164 to 212 ps at the fast one, and 265 ps lies between the two
# spans. At 600 ps, chosen on a four-beam tree, and at 450 ps, hold repair
# chained buffers on the outputs against the estimate after global routing,
# and the routed outputs missed hold at the fast corner by 44 and 39 ps.
export OVF_IO_LATENCY    = 265

# The macro placer turned most macros upside down, so their clock and
# address pins ended 165 um below the cells. The row is placed by hand.
export MACRO_PLACEMENT_TCL = $(OVF_ROOT)/syn/state_mem_macros.tcl
endif

# ovf_mf_ram clocks its macros through the macro clock gates. Its routed tree
# reaches the flops 268 to 299 ps from the port at the slow corner and 152 to
# 172 ps at the fast one, but the estimate after clock tree synthesis, which
# hold repair works from, puts them at 383 to 439 ps and 248 to 292 ps. At
# 240 ps that estimate left the inputs 88 ps short of hold at the slow corner,
# and hold repair stopped the flow at its buffer limit. 340 ps lies between
# the estimated spans.
OVF_GATED_MACRO_UNITS = ovf_mf_ram

ifneq ($(filter $(OVF_TOP),$(OVF_GATED_MACRO_UNITS)),)
export OVF_IO_LATENCY = 340
endif

# With their macro clock gates resized to ICGx4, the trees of ovf_dd_plan and
# ovf_mf_tables are no longer delayed to the gated branches. ovf_dd_plan's
# flops sit 248 to 316 ps from the port at the slow corner and 173 to 227 ps at
# the fast one, and at 380 ps hold repair chained buffers on its outputs and
# hdr_level_end, which also takes act_bank through a multiplexer, missed setup
# after global routing. ovf_mf_tables's tree reaches 150 to 359 ps, and at
# 380 ps its outputs missed hold at the fast corner by 41 ps.
ifneq ($(filter $(OVF_TOP),ovf_dd_plan ovf_mf_tables),)
export OVF_IO_LATENCY = 240
endif

# ovf_rfi's tree is not delayed to its gated macros, and its routed layout
# reaches the sinks 149 to 337 ps from the port at the slow corner and 149 to
# 215 ps at the fast one. At 60 ps its output nst_ready missed setup by 104 ps
# after clock tree synthesis, and at 380 ps its outputs missed hold at the
# fast corner by up to 40 ps. Re-timed at 300 ps the same layout met setup and
# hold at both corners.
ifeq ($(OVF_TOP),ovf_rfi)
export OVF_IO_LATENCY = 300
endif

# The fakeram Liberty gives every macro input a hold time of 50 ps at both
# corners. On ovf_dma the 280 data pins of its ten record RAMs took the whole
# default allowance of hold buffers (20% of the instances) and were left
# failing, so units listed here may insert buffers up to their instance count.
OVF_HOLD_BUFFER_UNITS = ovf_dma ovf_dd_plan ovf_mf_ram ovf_state_mem

ifneq ($(filter $(OVF_TOP),$(OVF_HOLD_BUFFER_UNITS)),)
export OVF_MAX_BUFFER_PERCENT = 100
endif

# On ovf_dd_plan the outputs lost about 45 ps of fast-corner hold slack from
# global to detailed routing (163 outputs, worst -26.1 ps), so its hold repair
# aims 70 ps above zero, which needs more buffers than the default allowance.
ifeq ($(OVF_TOP),ovf_dd_plan)
export HOLD_SLACK_MARGIN = 70
endif

# ovf_state_mem's macro write-data pins lost up to 26 ps of fast-corner hold
# slack from global to detailed routing, so its hold repair aims 50 ps above
# zero, with the full buffer allowance. At 70 ps, 2,118 endpoints lay under
# the margin after clock tree synthesis and their buffers reached the
# default allowance.
ifeq ($(OVF_TOP),ovf_state_mem)
export HOLD_SLACK_MARGIN = 50
endif

# ovf_mf_ram's outputs lost up to 54 ps of fast-corner hold slack from the
# estimate that hold repair works from to the routed layout, because the
# estimate puts its flops about 100 ps late, while its other endpoints kept
# their margin. Hold repair therefore sees 90 ps of hold uncertainty from clk
# to the port clock, 80 ps above the SDC's, on its outputs alone
# (syn/repair_buffers.tcl). At a margin of 90 ps on every endpoint, 6,320
# endpoints lay under it after clock tree synthesis and their buffers reached
# the full allowance.
ifeq ($(OVF_TOP),ovf_mf_ram)
export OVF_OUTPUT_HOLD_UNCERTAINTY = 90
endif

# With that repair the routed ovf_mf_ram had one pin at 320.7 ps of slew
# against the library's 320 ps, at the end of a long net from an input buffer
# that the estimate after global routing put below the limit. Its design
# repair therefore aims 20% below the slew limit.
ifeq ($(OVF_TOP),ovf_mf_ram)
export SLEW_MARGIN = 20
endif

# Laid out alone, ovf_dd_issue holds a combinational path from lf_total to
# lf_pop that is charged with both port delays, which leaves 617 ps for its
# logic. With RVT cells only, the port buffers left it 31 ps short after clock
# tree synthesis and the resizer had no move left on its chain of OR gates, so
# this module may also use LVT cells. In the engine the path runs from register
# to register through the level FIFO. ovf_mf_snr takes the table factors at its
# ports straight into the first stage of its product multipliers, and the input
# port delay left that stage 19.7 ps short at the slow corner after routing. In
# the matched filter the factors come from registers through one multiplexer.
OVF_LVT_UNITS = ovf_dd_issue ovf_mf_snr

ifneq ($(filter $(OVF_TOP),$(OVF_LVT_UNITS)),)
export ASAP7_USE_VT = RVT LVT
endif

# Before clock tree synthesis the macro clock gates are also resized
# (syn/macro_clock_gates.tcl).
export PRE_CTS_TCL          = $(OVF_ROOT)/syn/pre_cts.tcl
export PRE_GLOBAL_ROUTE_TCL = $(OVF_ROOT)/syn/repair_buffers.tcl

# ============================================================================
# Glue blocks of split units
# ============================================================================
# The logic of a split unit's own top module, and that of ovf_top around its
# units, is laid out as <unit>_glue. The unit is synthesized in the flow
# variant blackbox with the modules of OVF_GLUE_CUT_<unit>, which the
# Makefile exports, as black boxes.
# scripts/cut_glue.py then removes their instances and gives every net
# between them and the kept logic a port, so that those paths are timed with
# the port delays of the SDC, as the modules' own ports are. The netlist of
# the variant does not depend on the parameter set, so make pnr clears the
# block's whole flow folder when the set changes.
OVF_GLUE_BLOCKS = ovf_dd_engine_glue ovf_mf_glue ovf_top_glue

ifneq ($(filter $(OVF_TOP),$(OVF_GLUE_BLOCKS)),)
OVF_GLUE_UNIT    := $(patsubst %_glue,%,$(OVF_TOP))
OVF_GLUE_CUT     := $(OVF_GLUE_CUT_$(OVF_GLUE_UNIT))
OVF_GLUE_DIR     := $(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)/blackbox
OVF_GLUE_SOURCE  := $(OVF_GLUE_DIR)/1_2_yosys.v
OVF_GLUE_NETLIST := $(OVF_GLUE_DIR)/$(OVF_TOP).v

ifeq ($(strip $(OVF_GLUE_CUT)),)
$(error $(OVF_TOP): OVF_GLUE_CUT_$(OVF_GLUE_UNIT) is empty, run it from the project Makefile)
endif

ifeq ($(FLOW_VARIANT),blackbox)
export DESIGN_NAME         = $(OVF_GLUE_UNIT)
export SYNTH_BLACKBOXES    = $(OVF_GLUE_CUT)
else
export SYNTH_NETLIST_FILES = $(OVF_GLUE_NETLIST)
export CACHED_REPORTS      = $(OVF_GLUE_DIR)/synth_stat.txt $(OVF_GLUE_DIR)/cut_glue.rpt

$(OVF_GLUE_SOURCE): $(VERILOG_FILES) $(OVF_ROOT)/$(OVF_FILELIST)
	$(UNSET_AND_MAKE) FLOW_VARIANT=blackbox $@

$(OVF_GLUE_NETLIST): $(OVF_GLUE_SOURCE) $(OVF_ROOT)/scripts/cut_glue.py
	$(PYTHON_EXE) $(OVF_ROOT)/scripts/cut_glue.py --unit $(OVF_GLUE_UNIT) --block $(OVF_TOP) \
	  --cut "$(OVF_GLUE_CUT)" --source $< --output $@ --report $(OVF_GLUE_DIR)/cut_glue.rpt \
	  --stat $(OVF_GLUE_DIR)/synth_stat.txt
endif
endif

# ============================================================================
# Sign-off report
# ============================================================================
# make pnr reads per-corner slack, routing and port clocks from this report.
export POST_FINAL_REPORT_TCL = $(OVF_ROOT)/scripts/pnr_report.tcl
