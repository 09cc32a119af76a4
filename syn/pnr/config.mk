# Heath-RTSA layout on IHP SG13G2

PNR_DIR := $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))

export DESIGN_NAME     ?= hth_rtsa
export DESIGN_NICKNAME  = $(DESIGN_NAME)
export PLATFORM         = ihp-sg13g2

# Start from the synthesized netlist
export SYNTH_NETLIST_FILES ?= $(PNR_DIR)/../../build/synth/hth_rtsa.v
export VERILOG_FILES        = $(SYNTH_NETLIST_FILES)

# Take the block's constraints, or those of a unit laid out alone
ifeq ($(DESIGN_NAME),hth_rtsa)
  export SDC_FILE = $(PNR_DIR)/hth_rtsa.sdc
else
  export SDC_FILE = $(PNR_DIR)/hth_unit.sdc
endif

# Take the SRAM macros that the netlist instantiates from the kit
SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_CELLS := $(sort $(shell grep -oh '^ *RM_IHPSG13_[0-9A-Za-z_]*' $(SYNTH_NETLIST_FILES)))

export ADDITIONAL_LEFS      = $(foreach cell,$(SRAM_CELLS),$(SRAM_DIR)/lef/$(cell).lef)
export ADDITIONAL_GDS       = $(foreach cell,$(SRAM_CELLS),$(SRAM_DIR)/gds/$(cell).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach cell,$(SRAM_CELLS),$(SRAM_DIR)/lib/$(cell)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach cell,$(SRAM_CELLS),$(SRAM_DIR)/lib/$(cell)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach cell,$(SRAM_CELLS),$(SRAM_DIR)/lib/$(cell)_fast_1p32V_m55C.lib)

# Time setup at the slow corner and hold at the fast one
export CORNERS = slow fast

# Floorplan
# The frame store's macros are placed in rows of tiles around a central band
# (fstore_macros.tcl), so that every macro's read data reaches its group's
# select within one channel. The die is wider than high to leave the band
# about 580 um beside four macro widths. Its clock enters at the middle of the
# bottom edge (fstore_pins.tcl), where the tree reached the registers up to
# 0.15 ns earlier than from the pin placer's place near the left corner.
ifeq ($(DESIGN_NAME),hth_fstore)
  export CORE_ASPECT_RATIO ?= 0.79
  export MACRO_PLACEMENT_TCL = $(PNR_DIR)/fstore_macros.tcl
  export IO_CONSTRAINTS = $(PNR_DIR)/fstore_pins.tcl
endif
# The scheduler's queue macros are placed in rows along the top and bottom
# edges (sched_macros.tcl). Left to the macro placer on f718f1d, they stood
# among the round robin's logic, whose wires then detoured by up to 1,300 um
# around them. The ports go to the left and right edges, clear of the rows.
ifeq ($(DESIGN_NAME),hth_sched)
  export MACRO_PLACEMENT_TCL = $(PNR_DIR)/sched_macros.tcl
  export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:*
endif
# The DMA's clock enters at the middle of its right edge (dma_pins.tcl)
ifeq ($(DESIGN_NAME),hth_dma)
  export IO_CONSTRAINTS = $(PNR_DIR)/dma_pins.tcl
endif
export CORE_UTILIZATION ?= 55
export CORE_ASPECT_RATIO ?= 1
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(PNR_DIR)/pdn.tcl

# Route signals on TopMetal1 too, because it is the only vertical layer
# that crosses the macros, whose obstructions cover Metal1 to Metal4
export MAX_ROUTING_LAYER = TopMetal1

# Placement
export PLACE_DENSITY ?= 0.60

# Clock tree
# The tree's latency moves by up to 0.6 ns with its cells and leaf clusters,
# and differently from unit to unit, so each setting below was taken from
# trees built on the unit's own placement. The detectors are built from the
# two largest buffers with leaf clusters of at most 24 sinks within 80 um. On
# the detectors' placement of f0f8ee4 this took 2.39 to 2.44 ns, against 2.45
# to 2.52 ns with the default tree. The DMA keeps the default cells
# in clusters of at most 32 sinks within 120 um. On the placement of 37ba1f8
# these clocked its registers at 2.31 to 2.37 ns, where clusters of at most
# 12 within 40 um took 2.49 to 2.57 ns and the default tree 2.41 to 2.46 ns.
# The zoom unit's outputs come straight from registers, whose clock arrival
# counts in the output budget, so it takes clusters of at most 40 sinks within
# 120 um. Before routing, on the placement of 03a949a, these clocked the port
# registers at 2.14 to 2.18 ns and the default tree at 2.84 to 2.88 ns.
# Thirteen other cluster limits and buffer lists took 2.21 to 2.99 ns there
# and followed no trend.
# The other units keep the flow's default tree.
ifeq ($(DESIGN_NAME),hth_detect)
  export CTS_ARGS ?= -sink_clustering_enable -repair_clock_nets -root_buf sg13g2_buf_16 \
    -buf_list {sg13g2_buf_16 sg13g2_buf_8} -sink_clustering_size 24 -sink_clustering_max_diameter 80
endif
# The frame store's port budgets count its tree's latency, so it takes the
# tree whose latency moved least with its placement. Before routing, the
# default tree took 2.19 to 2.32 ns, 2.22 to 2.29 ns and 2.18 to 2.29 ns on
# the placements of 314e178, 1d5d952 and 7950ba4, where the detectors' setting
# took 2.81 to 2.86 ns, 2.39 to 2.45 ns and 2.29 to 2.35 ns, and the default
# tree with twice the library's slew aim 2.15 to 2.23 ns, 2.02 to 2.15 ns and
# 2.25 to 2.41 ns. Routed, the default tree reached the registers at up to
# 2.86 ns on 8a95122 and the detectors' setting at up to 2.36 ns on 1d5d952,
# so these estimates do not rank the trees of the routed layout.
ifeq ($(DESIGN_NAME),hth_fstore)
  export CTS_ARGS ?= -sink_clustering_enable -repair_clock_nets
endif
ifeq ($(DESIGN_NAME),hth_dma)
  export CTS_ARGS ?= -sink_clustering_enable -repair_clock_nets -sink_clustering_size 32 \
    -sink_clustering_max_diameter 120
endif
ifeq ($(DESIGN_NAME),hth_zoom)
  export CTS_ARGS ?= -sink_clustering_enable -repair_clock_nets -sink_clustering_size 40 \
    -sink_clustering_max_diameter 120
endif

# Time the reset once placement has buffered it
export PRE_CTS_TCL = $(PNR_DIR)/time_reset.tcl

# Repair
# The DMA's macro data pins come out of detailed routing faster than the
# global route estimates them, so its hold is repaired once more on the
# routed wires (dma_route_hold.tcl). A wider margin before routing did not
# reach these pins and padded every short path with delay that setup missed.
ifeq ($(DESIGN_NAME),hth_dma)
  export POST_DETAIL_ROUTE_TCL = $(PNR_DIR)/dma_route_hold.tcl
endif
# The frame store and the scheduler repair setup and hold once more on the
# routed wires (route_repair.tcl), aiming 0.25 ns past zero setup slack. The
# frame store's long nets come out of routing far slower than estimated: on
# 19163f4, with the clock pin moved too, the finished layout met setup by
# 0.239 ns, where it missed by 0.584 ns with neither change and by 0.090 ns
# with the repair aimed at zero. The scheduler of 5c8582e without it missed
# setup by 0.001 ns, from a hold count register to its output port.
ifneq ($(filter $(DESIGN_NAME),hth_fstore hth_sched),)
  export POST_DETAIL_ROUTE_TCL = $(PNR_DIR)/route_repair.tcl
endif
export HOLD_SLACK_MARGIN ?= 0.2
# The frame store's repairs left cells of size 1 on long nets near their load
# limit. On b534c20 such nets, of 0.2 to 0.4 pF, took 1.6 to 1.9 ns more once
# routed than the global route had estimated, on paths from the write
# buffer's valid bits and into the capture reader's FIFOs. Its repairs keep
# 30 % of every slew and load limit in hand. With 50 % and a setup margin of
# 0.3 ns on cb2c41a, repair put in about 7,800 buffers for slew and load, the
# tree's estimated latency reached 2.96 ns, and detailed routing had not
# closed after 25 minutes.
ifeq ($(DESIGN_NAME),hth_fstore)
  export CAP_MARGIN ?= 30
  export SLEW_MARGIN ?= 30
endif

# Fill with filler cells only, because the decap cells break rule M1.b of
# the kit's layout rules
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1

# Record the figures of the finished layout
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/figures.tcl
