# =============================================================================
# sizes.mk : receive buffer sizes of the reduced build
# =============================================================================

# Parameters of frp_root_port and frp_rx_buf. The reduced build halves the
# completion ring and quarters the posted and non-posted header queues, and
# keeps the completion header queue whole, because no credit covers it. The
# posted ring keeps its 128 rows, the fewest that still take two rows of
# register files per bank. VC1 halves its header queues and keeps both of its
# rings at 8 KiB, one row of register files per bank and the smallest size
# allowed.
REDUCED_PARAMS := PQ_HDRS=16 PQ_BYTES=16384 NPQ_HDRS=16 CPL_RING_BYTES=16384 PQ1_HDRS=16 PQ1_BYTES=8192 NPQ1_HDRS=16 CPL_RING1_BYTES=8192

# SIZE=reduced builds lint, elab and synth-unit with them. The layout of the
# receive buffers always uses the reduced build.
SIZE        ?= full
TOP_PARAMS   = $(if $(filter reduced,$(SIZE)),$(REDUCED_PARAMS))
UNIT_PARAMS  = $(if $(filter rx_buf,$(UNIT)),$(TOP_PARAMS))
LAYOUT_SIZE  = $(if $(filter rx_buf,$(UNIT)),reduced,full)
