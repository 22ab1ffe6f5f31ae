# =============================================================================
# config.mk : OpenROAD flow settings for one unit
# =============================================================================

FRP_UNIT ?= dl_rx
FRP_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM    = asap7
export DESIGN_NAME = frp_$(FRP_UNIT)

# The netlist comes from the slow-corner synthesis of the unit
export SYNTH_NETLIST_FILES = $(FRP_ROOT)/build/syn/$(FRP_UNIT)/frp_$(FRP_UNIT).v
export SDC_FILE            = $(FRP_ROOT)/syn/frp_root_port.sdc

# Slow and fast corners, with the RAM macros in both
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export PLACE_DENSITY    ?= $(if $(filter rx_buf tx_queue,$(FRP_UNIT)),0.50,0.60)
# The register-file macros carry 208 signal pins on M4 along one 28 um edge.
# Rows and neighbouring macros are kept 6 um from the side edges to leave the
# pins room.
export MACRO_PLACE_HALO  = 6 2
export MACRO_ROWS_HALO_X = 6
export MACRO_ROWS_HALO_Y = 2

# Two register files of the receive buffers were placed 12.4 um apart, which
# left a strip of rows 0.4 um wide that no supply strap reaches, and the grid
# step failed. Rows keep a little more room there, so that such a strip is
# not made. Their die is larger and their cells are spread more, because
# detailed routing did not converge at 35 % utilization and a density of
# 0.60.
ifeq ($(FRP_UNIT),rx_buf)
  export MACRO_ROWS_HALO_X = 6.5
  export MACRO_ROWS_HALO_Y = 2.6
endif

# Units with RAM macros keep the supply straps away from the macro pins. Their
# macros are moved so that the pins lie on tracks, and the pin edges are
# blocked on M5 and behind the pins on M4, so that the pins are reached on M4
# from outside the macro.
ifneq ($(filter dl_tx replay tx_queue rx_buf ob_tracker ib_bridge,$(FRP_UNIT)),)
  export PDN_TCL              = $(FRP_ROOT)/syn/pdn.tcl
  export POST_MACRO_PLACE_TCL = $(FRP_ROOT)/syn/macro_tracks.tcl
  export POST_PDN_TCL         = $(FRP_ROOT)/syn/macro_pin_blockage.tcl
endif

export GDS_ALLOW_EMPTY = fake.*

# Where macros cover over a quarter of the core, the tree would give every
# level a non-default rule, the nets into the macro clock pins too. A wire
# wider than 24 nm is wide metal, which must keep 72 nm from the next pin, and
# the gap between the pins is exactly 72 nm. The rule is kept to the upper
# half of the tree in every unit, so that the wires at those pins keep the
# plain width.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -apply_ndr half

# Left unbounded, the tree builder spends skew on the long paths out of the
# register files. In the transmit queues most registers were then clocked
# about 600 ps after clk_i, so every input needed nearly that much hold
# padding and hold repair ran out of buffers, and the outbound tracker's hold
# repair stopped at its cap in the same way. In the receive buffers the tree
# spread 530 to 925 ps, and the padding of inputs clocked late took setup
# from their paths. Their trees are built of strong
# buffers under a 24x root. The skew bound and the slew aim of the router's
# own tree builder, which OpenROAD's has not, come from the tools include as
# FRP_CTS_BOUND_ARGS.
ifneq ($(filter tx_queue ob_tracker rx_buf,$(FRP_UNIT)),)
  ifeq ($(strip $(FRP_CTS_BOUND_ARGS)),)
    $(error FRP_CTS_BOUND_ARGS is not set, the tree of $(FRP_UNIT) needs its skew bound)
  endif
  export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -apply_ndr half \
                    -buf_list {BUFx12f_ASAP7_75t_R BUFx16f_ASAP7_75t_R} \
                    -root_buf BUFx24_ASAP7_75t_R $(FRP_CTS_BOUND_ARGS)
endif

# The receive buffers read the extraction rules into the estimated
# parasitics before the clock tree and global routing repairs. The layer RC
# values alone put their deep clock tree later than the routed one, and hold
# repair then pads input paths into setup misses. Placement keeps the layer
# RC values. The hook comes from the tools include as FRP_ESTIMATE_TCL.
ifeq ($(FRP_UNIT),rx_buf)
  ifeq ($(strip $(FRP_ESTIMATE_TCL)),)
    $(error FRP_ESTIMATE_TCL is not set, the receive buffers need the estimate hook)
  endif
  export PRE_CTS_TCL          = $(FRP_ESTIMATE_TCL)
  export PRE_GLOBAL_ROUTE_TCL = $(FRP_ESTIMATE_TCL)
endif

# Timing repair
# Hold is repaired to 40 ps over the constraint at both corners, because the
# routed wires and the detailed placement that follow the last repair move
# the short paths. With 20 ps an output of the receive data link that the
# repair after global routing had left alone ended at +0.1 ps at the fast
# corner.
export HOLD_SLACK_MARGIN = 40
export TNS_END_PERCENT   = 100

# The stock hold repair after the clock tree stops at a fifth of the
# instances in added buffers, which the wide units reach
export POST_CTS_TCL = $(FRP_ROOT)/syn/hold_repair.tcl

# With the shorter trees of these three units the repair goes on curing ends
# that it gave up on before. In the transmit queues
# it reached the cap of half the instances at 95,324 buffers with the total
# slack almost repaired.
ifneq ($(filter tx_queue ob_tracker rx_buf,$(FRP_UNIT)),)
  export HOLD_BUFFER_PERCENT = 80
endif

# In the outbound tracker a wire into register-file address pins came out of
# routing at six tenths of its delay on the global routes, and its hold path
# ended at -7.6 ps at the fast corner. The repair after global routing
# takes early data wires at that share.
ifeq ($(FRP_UNIT),ob_tracker)
  export EARLY_WIRE_DERATE     = 0.6
  export PRE_GLOBAL_ROUTE_TCL  = $(FRP_ROOT)/syn/early_wire_derate.tcl
  export POST_GLOBAL_ROUTE_TCL = $(FRP_ROOT)/syn/early_wire_derate.tcl
endif

# Figures read by syn/check_layout.py
export POST_FINAL_REPORT_TCL = $(FRP_ROOT)/syn/layout_report.tcl

# Link control and messages have up to 2,927 port bits around less than
# 80 um2 of logic, so their die is sized for the pins. The receive data link
# has 5,347 port bits, which need a lower utilization than the others, and
# the receive buffers take the same for routing room (floorplan, above).
# The transmit queues take 35 % and a density of 0.50, because global
# routing overflowed between the completion payload RAMs at 40 % and 0.60.
ifneq ($(filter link_ctrl msg,$(FRP_UNIT)),)
  export DIE_AREA  = 0 0 76 76
  export CORE_AREA = 2 2 74 74
else
  export CORE_UTILIZATION  = $(if $(filter dl_rx rx_buf,$(FRP_UNIT)),30,$(if $(filter tx_queue,$(FRP_UNIT)),35,40))
  export CORE_ASPECT_RATIO = 1
  export CORE_MARGIN       = 2
endif

# The TLP checks, the inbound bridge and the registers have more port bits
# than a die at 40% utilization has pin slots on every second track, so their
# pins take every track.
ifneq ($(filter tlp_check ib_bridge regs,$(FRP_UNIT)),)
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
