# =============================================================================
# config.mk : OpenROAD flow synthesis setup on ASAP7
# =============================================================================
# Read by the flow's own Makefile through DESIGN_CONFIG. SYN_TOP picks the
# module, SYN_PARAMS its parameters as name-value pairs ("DEPTH 32").

NWL_ROOT   ?= $(abspath $(dir $(DESIGN_CONFIG))/..)
SYN_TOP    ?= nwl_top
SYN_PARAMS ?=
SYN_BLACKBOXES ?=

# Set by make pnr to its build folder, empty in make synth
NWL_PNR_ROOT ?=

# =============================================================================
# Design
# =============================================================================
export PLATFORM           = asap7
export DESIGN_NAME        = $(SYN_TOP)
export DESIGN_NICKNAME    = $(SYN_TOP)
export VERILOG_FILES      = $(addprefix $(NWL_ROOT)/,$(shell cat $(NWL_ROOT)/rtl/nwl_top.f))
export VERILOG_TOP_PARAMS = $(SYN_PARAMS)
export SDC_FILE           = $(NWL_ROOT)/syn/nwl_top.sdc

# =============================================================================
# Synthesis
# =============================================================================
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Only arrays marked with a RAM style attribute are inferred as memories. The
# RAMs are macros behind the wrappers, and the other unpacked arrays (pipeline
# contexts, TCAM entries) are registers that the memory size check would
# otherwise refuse.
export SYNTH_SLANG_ARGS   = --no-implicit-memories
export SYNTH_BLACKBOXES   = $(SYN_BLACKBOXES)

# The whole design keeps its hierarchy, so that ABC maps one module at a
# time. A unit alone is flattened, which is faster. SYN_KEEP_HIER=1 keeps
# the modules above SYN_KEEP_SIZE NAND2 equivalents, so that the ports of
# the units inside nwl_stage can be timed.
SYN_KEEP_HIER ?= 0
SYN_KEEP_SIZE ?= 1000
ifeq ($(SYN_KEEP_HIER),1)
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = $(SYN_KEEP_SIZE)
else
export SYNTH_HIERARCHICAL ?= $(if $(filter nwl_top,$(SYN_TOP)),1,0)
endif

# =============================================================================
# ASAP7 corners and macros
# =============================================================================
MACRO_NAMES = fakeram7_64x28 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
export ADDER_MAP_FILE  :=

# =============================================================================
# Layout
# =============================================================================
# Die sizes for make pnr. The data units are bound by their pins (4,400 to
# 6,100 bus bits), so their die is set by the perimeter and the core is
# sparse. The pins of nwl_disp are placed one M4 or M5 track apart to keep
# the die small, since at 170 um its detailed router went past 13 GB. At
# 140 um nwl_out failed detailed placement between its register file macros,
# so it keeps 170 um. nwl_wfifo places its macros by script, and nwl_rx
# places nwl_wfifo as a block. The others take a core utilization.
export POST_FINAL_REPORT_TCL = $(NWL_ROOT)/syn/pnr_corners.tcl
export PRE_CTS_TCL           = $(NWL_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(NWL_ROOT)/syn/pnr_repair.tcl
export PNR_BUFFER_PERCENT    = 60

ifeq ($(SYN_TOP),nwl_cfg)
# The detailed router holds the workers of a checkerboard batch until the
# batch ends, and at 40 percent it passed 6 GiB in its first iteration. At
# 50 percent the die is a fifth smaller, but the router's memory fell by only
# about 6 percent, and it still passed 6 GiB in its second iteration.
export CORE_UTILIZATION = 50
# At the BC corner the routed clock tree of nwl_cfg was faster than its
# estimate, as in nwl_disp, and outputs and reset inputs missed hold by up to
# 25 ps, so hold is repaired to 50 ps.
export HOLD_SLACK_MARGIN = 50
# The inputs to the ECC log of nwl_cnt were left at +2.6 ps after the global
# route repair, so setup is repaired to 30 ps to cover the routed parasitics.
export SETUP_SLACK_MARGIN = 30
endif
ifeq ($(SYN_TOP),nwl_disp)
export DIE_AREA         = 0 0 130 130
export CORE_AREA        = 2 2 128 128
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks
# The outputs of nwl_disp leave straight from flops. At the BC corner the
# routed clock tree was about 60 ps faster than its estimate, which took up to
# 32 ps of output hold slack after global route, so hold is repaired to 50 ps.
export HOLD_SLACK_MARGIN = 50
# Its detailed router peaked at 10.8 GB on 3 threads.
endif
ifeq ($(SYN_TOP),nwl_out)
export DIE_AREA         = 0 0 170 170
export CORE_AREA        = 2 2 168 168
# Its detailed router peaked at 17.3 GB on 5 threads, and a run limited to
# 9 GB was stopped in its first iteration.
endif
# nwl_rx is laid out in three parts, because its detailed router needed
# more than the machine's memory around the window FIFO block alone.
# nwl_wfifo and nwl_rx_capture are laid out first as blocks of their own,
# and the flow's generate_abstract step writes the LEF and one Liberty
# timing model per corner of each. nwl_rx then takes them as macros in place
# of their RTL. make synth still builds the whole nwl_rx.
#
# nwl_wfifo has 6,581 pins and 96 register file macros in bands from
# nwl_wfifo_macros.tcl. The die is set by the bands and their channels, and
# the pins sit one track apart. Write data comes in on the left, bottom and
# top edges next to the bands that store it, and read data leaves on the
# right edge, where nwl_rx has its own window outputs. Its supply pins are
# M8 straps above its own wiring, which nwl_rx reaches with M9 straps.
ifeq ($(SYN_TOP),nwl_wfifo)
export DIE_AREA            = 0 0 160 160
export CORE_AREA           = 2 2 158 158
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
export IO_CONSTRAINTS      = $(NWL_ROOT)/syn/nwl_wfifo_pins.tcl
export MACRO_PLACEMENT_TCL = $(NWL_ROOT)/syn/nwl_wfifo_macros.tcl
export PDN_TCL             = $(NWL_ROOT)/syn/nwl_wfifo_pdn.tcl
export PRE_DETAIL_ROUTE_TCL = $(NWL_ROOT)/syn/pnr_drt_gcell.tcl
export PNR_DRT_GCELL_FACTOR = 2
# The clock tree gave its root nets a double-spacing rule, and i_clk, placed
# one M5 track from a write data pin, could then never meet it, so the last
# detailed route kept that violation. The tree takes no such rule here, which
# leaves the pins, and the abstract that nwl_rx reads, where they were.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -apply_ndr none
export PRE_FINAL_REPORT_TCL = $(NWL_ROOT)/syn/pnr_top_rc.tcl
# With the registered drop counts, global routing ended its 30 extra
# iterations with 3 GCells of overflow on M2 and M4 at the flow's capacity
# adjustment, and the router asked for a lower one.
export PRE_GLOBAL_ROUTE_TCL     = $(NWL_ROOT)/syn/pnr_grt_adjust.tcl
export PNR_GRT_LAYER_ADJUSTMENT = 0.20
# Repaired to no margin, hold at BC was -0.4 ps after global route, so hold
# is repaired to 50 ps, as for nwl_alu.
# Before the grid, clock and band changes above, the detailed router kept 9
# violations and passed 13 GB in its stubborn-tile iterations. With them it
# ended with none in 65 minutes on 5 threads and peaked at 6.6 GB.
export HOLD_SLACK_MARGIN = 50
endif
# The capture block holds the segment data, capture and pending data
# registers and the window assembly of nwl_rx, 49,185 of its cells in make
# synth, and has 6,905 pins. Segment data comes in on its left edge, and
# each range of window data leaves on the edge facing the window FIFO pins
# that take it (nwl_rx_capture_pins.tcl). Like nwl_wfifo, it has its supply
# pins on M8 straps above its own wiring.
ifeq ($(SYN_TOP),nwl_rx_capture)
export DIE_AREA             = 0 0 160 160
export CORE_AREA            = 2 2 158 158
export PLACE_DENSITY        = 0.50
export PLACE_PINS_ARGS      = -min_distance 1 -min_distance_in_tracks
export IO_CONSTRAINTS       = $(NWL_ROOT)/syn/nwl_rx_capture_pins.tcl
export NWL_WFIFO_PINS       = $(NWL_PNR_ROOT)/nwl_wfifo/results/$(PLATFORM)/nwl_wfifo/base/3_2_place_iop.tcl
export PDN_TCL              = $(NWL_ROOT)/syn/nwl_rx_capture_pdn.tcl
export PRE_DETAIL_ROUTE_TCL = $(NWL_ROOT)/syn/pnr_drt_gcell.tcl
export PNR_DRT_GCELL_FACTOR = 2
export PRE_FINAL_REPORT_TCL = $(NWL_ROOT)/syn/pnr_top_rc.tcl
# Its outputs drive the write data pins of the window FIFO block, whose
# hold at BC after global route was +0.2 ps in the flat nwl_rx, so hold is
# repaired to 50 ps, as for nwl_wfifo.
export HOLD_SLACK_MARGIN    = 50
# On 2 threads its detailed router held 7.1 GB at a fifth of its first
# iteration, 23 minutes after routing began, and the step peaked at 8.85 GB.
endif
ifeq ($(SYN_TOP),nwl_rx)
ifneq ($(NWL_PNR_ROOT),)
RX_BLOCKS = nwl_wfifo nwl_rx_capture
RX_ABSTRACTS = $(foreach b,$(RX_BLOCKS),$(NWL_PNR_ROOT)/$(b)/results/$(PLATFORM)/$(b)/base)
export SYNTH_BLACKBOXES    = $(RX_BLOCKS)
export SYNTH_CANONICALIZE_TCL = $(NWL_ROOT)/syn/nwl_rx_blackbox.tcl
export PDN_TCL             = $(NWL_ROOT)/syn/nwl_rx_pdn.tcl
export PRE_FINAL_REPORT_TCL = $(NWL_ROOT)/syn/pnr_top_rc.tcl
export ADDITIONAL_LEFS    += $(join $(addsuffix /,$(RX_ABSTRACTS)),$(addsuffix .lef,$(RX_BLOCKS)))
export ADDITIONAL_GDS     += $(addsuffix /6_final.gds,$(RX_ABSTRACTS))
export WC_LIB_FILES       += $(join $(addsuffix /,$(RX_ABSTRACTS)),$(addsuffix _WC.lib,$(RX_BLOCKS)))
export BC_LIB_FILES       += $(join $(addsuffix /,$(RX_ABSTRACTS)),$(addsuffix _BC.lib,$(RX_BLOCKS)))
endif
# nwl_rx has 4,408 pins and two 160 um blocks, placed by nwl_rx_macros.tcl
# side by side at the same height, the window FIFO block next to the right
# edge, where its read data leaves, and the capture block left of it. The
# window data pins of the capture block sit at the heights or offsets of the
# FIFO write pins they drive (nwl_rx_capture_pins.tcl), so those wires run
# straight across the gap or in parallel through the strips above and below
# the blocks. The bus comes in on the left edge (nwl_rx_pins.tcl), next to
# the segment data pins of the capture block.
# In the flat layout around the FIFO block alone, on a 220 um and on a
# 260 um die global routing overflowed across the block and where the strips
# meet, and on a 340 um die the cells filled the 160 um left of the block to
# the placer's 60 percent. The 380 by 290 um die of that layout is kept, with
# a target density of 0.50.
export DIE_AREA            = 0 0 380 290
export CORE_AREA           = 2 2 378 288
export PLACE_DENSITY       = 0.50
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
export IO_CONSTRAINTS      = $(NWL_ROOT)/syn/nwl_rx_pins.tcl
export MACRO_PLACEMENT_TCL = $(NWL_ROOT)/syn/nwl_rx_macros.tcl
export POST_GLOBAL_PLACE_TCL = $(NWL_ROOT)/syn/nwl_rx_soft_blockages.tcl
export PRE_DETAIL_ROUTE_TCL = $(NWL_ROOT)/syn/pnr_drt_gcell.tcl
export PNR_DRT_GCELL_FACTOR = 2
# Repaired to no margin, hold at BC was +0.2 ps after global route on the
# write data pins of the block, whose model was then written before its own
# detailed route, so hold is repaired to 50 ps, as for nwl_wfifo.
export HOLD_SLACK_MARGIN = 50
# Around abstracts written from the global routes of both blocks, 2,408
# endpoints of nwl_rx missed hold after clock tree synthesis, among them the segment data pins of the capture block and the
# write pins of the FIFO block, whose clocks arrive later behind the tree of
# nwl_rx than in the blocks' own layouts. The hold repair stopped at its
# buffer cap of 60 percent (RSZ-0060) with 10,029 buffers and -50.8 ps left.
# It met the 50 ps margin with 11,180 buffers under the cap of 100 percent,
# the largest that repair_timing takes.
export PNR_BUFFER_PERCENT = 100
# Flat around the FIFO block alone, on 4 threads the detailed router held
# 20.4 GB at four fifths of its first iteration, where a 20.75 GB limit
# stopped it.
endif
ifeq ($(SYN_TOP),nwl_alu)
# Most detailed-route violations of nwl_alu are end-of-line spacing on M2,
# the layer with the most wiring. The core is opened from 40 to 30 percent
# and the placer target density lowered from the platform's 0.60, so that
# the cells and their pin access get more room.
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.50
# o_result leaves straight from flops, and with no margins o_size was left
# at +0.6 ps of hold and +25.2 ps of setup after global route. With hold
# repaired to 50 ps and no delay chain, the hold buffers behind the o_result
# flops also sat on the o_size logic, and o_size fell to -37.2 ps at WC.
# nwl_alu therefore takes the clock delay chain of nwl_key and nwl_tcam below.
export HOLD_SLACK_MARGIN  = 50
endif

# =============================================================================
# Step units
# =============================================================================
# nwl_ext, nwl_key, nwl_tcam and nwl_csum take the settings of nwl_alu, a 30
# percent core and a placer target density of 0.50, because their shifters,
# adder trees and wide selects route as densely as its operators. Hold is repaired to 50 ps of slack, as for
# nwl_disp and nwl_cfg, because outputs leave from flops or close behind the
# inputs. nwl_ext (20,332 cells) is laid out whole.
ifneq ($(filter nwl_ext nwl_key nwl_tcam nwl_csum,$(SYN_TOP)),)
export CORE_UTILIZATION  = 30
export PLACE_DENSITY     = 0.50
export HOLD_SLACK_MARGIN = 50
endif
# nwl_key and nwl_tcam have outputs reached from flops through a few gates,
# and the port budgets count from a virtual clock 500 ps behind the clock
# input. Their own trees reached the flops after 100 to 160 ps at BC, so
# the outputs missed hold by up to 258 ps before repair. The hold repair
# had to delay every flop behind an output on its own branch, and it
# stopped early (pnr_repair.tcl): nwl_tcam kept -141.1 ps on o_action after
# global route, and nwl_key took about 5,000 hold buffers. Ten BUFx4 at the
# tree root (pnr_clock_delay.tcl) put the flops at 300 to 370 ps at BC and
# 560 to 660 ps at WC. Setup is repaired to 50 ps, so that hold buffers stay
# off the paths from the inputs. With no margin the 395 ps path from
# i_apply to o_key took three of them and fell to -74.7 ps after global
# route.
ifneq ($(filter nwl_key nwl_tcam nwl_loc nwl_alu nwl_ext,$(SYN_TOP)),)
export PRE_CTS_TCL            = $(NWL_ROOT)/syn/pnr_clock_delay.tcl
export PNR_CLOCK_DELAY_COUNT  = 10
export PNR_CLOCK_DELAY_CELL   = BUFx4_ASAP7_75t_R
export PNR_HOLD_REPAIR_ROUNDS = 10
export SETUP_SLACK_MARGIN     = 50
endif
ifeq ($(SYN_TOP),nwl_loc)
# nwl_loc is a 1,024-bit to 512-bit byte shifter with 1,631 pins and about
# 1,490 um2 of cells. At the 30 percent of nwl_alu its core was 72 um wide,
# global routing used 26 percent of the tracks, and the paths from the start
# inputs through the shift selects, each a fanout of about 1,000, missed
# setup by 35 ps. The core is filled to 40 percent to shorten those wires,
# and its edge still holds the pins at the placer's default spacing.
# The same paths fell from -3.7 ps after global route to -70.6 ps after
# detailed route at WC, because the tree of nwl_loc reached them 375 ps
# before the 500 ps of the input budgets, so nwl_loc takes the delay chain
# of nwl_key and nwl_tcam above. With a setup margin of 80 ps and no chain,
# hold repair left -358.4 ps at the o_region outputs after global route,
# which leave straight from flops clocked 70 ps after the clock input at BC.
# With the ten buffers of those units the outputs still missed hold by
# 159 ps at BC, and 3,276 hold buffers filled the core to 61 percent, so
# global routing overflowed. Each BUFx4 of the chain adds about 17 ps at BC
# and 38 ps at WC, and 22 of them close most of the gap while `o_region`
# keeps its setup margin at WC.
export CORE_UTILIZATION      = 40
export HOLD_SLACK_MARGIN     = 50
export PNR_CLOCK_DELAY_COUNT = 22
endif
# nwl_ucode holds 64 fakeram7_64x28 (5,620 um2) and about 1,420 um2 of cells.
# Its macros lie in eight bands of eight from nwl_ucode_macros.tcl. On a
# 160 um die global routing used 14 percent of the tracks, but the detailed
# router passed 5 GB in its first tenth. The die is cut to 146 by 118 um,
# which leaves 5 um between the pin edges of two pairs and 7.3 um channels
# between the bands. Its detailed router still passed 5 GB, a little later.
# nwl_loc and nwl_ucode have outputs reached from flops through little
# logic, and their hold is repaired to 50 ps from the start, as for nwl_disp
# and nwl_cfg.
ifeq ($(SYN_TOP),nwl_ucode)
export DIE_AREA            = 0 0 146 118
export CORE_AREA           = 2 2 144 116
export MACRO_PLACEMENT_TCL = $(NWL_ROOT)/syn/nwl_ucode_macros.tcl
export HOLD_SLACK_MARGIN   = 50
endif
# The inputs of nwl_ext reach its slice registers through the field end adder
# and the coarse selects, and the unit's own clock tree arrives about 220 ps
# before the 500 ps latency of the budget's virtual clock. Repaired to 40 ps
# of setup slack, the path from i_ext to slice_r fell from +32.7 ps after
# global route to -1.5 ps at WC after detailed route, so nwl_ext takes the
# delay chain of nwl_key and nwl_tcam above.
# After detailed route the worst hold path of nwl_tcam, from an entry flop to
# o_next_index, had lost 53 ps against global route at BC and missed by
# 3.0 ps, so its hold is repaired to 100 ps.
ifeq ($(SYN_TOP),nwl_tcam)
export HOLD_SLACK_MARGIN = 100
endif

# The detailed router of every step unit and of nwl_cfg needed 5 to 8 GB
# with the global router's GCells, and two or three of them could not run
# side by side. They take the coarser GCell grid of nwl_wfifo for detailed
# routing, with which its router held 5.2 GB at half of its first iteration
# where it had passed 8 GB at a fifth. nwl_disp, nwl_out and nwl_csum were
# routed with the global router's grid.
ifneq ($(filter nwl_cfg nwl_alu nwl_loc nwl_ucode nwl_ext nwl_key nwl_tcam,$(SYN_TOP)),)
export PRE_DETAIL_ROUTE_TCL = $(NWL_ROOT)/syn/pnr_drt_gcell.tcl
export PNR_DRT_GCELL_FACTOR = 2
endif

# A unit past 40,000 cells alone is laid out at a reduced size set by its
# own parameters, whose defaults are the sizes of the design. make pnr sets
# NWL_LAYOUT, so make synth keeps the full size.
ifeq ($(NWL_LAYOUT),1)
# 43,534 cells at 32 entries, 21,995 at 16, the priority tree one level less
ifeq ($(SYN_TOP),nwl_tcam)
export VERILOG_TOP_PARAMS = ENTRY_COUNT 16
endif
# 65,914 cells at 4 writes and 64 key bytes, 19,450 at 2 and 16. The bytes
# alone would have to drop below the 16-byte copy chunk to reach 25,000.
ifeq ($(SYN_TOP),nwl_key)
export VERILOG_TOP_PARAMS = WRITE_COUNT 2 LANE_COUNT 16
endif
endif
