# =============================================================================
# asap7.mk : ASAP7 libraries and cell choice for synthesis
# =============================================================================

ASAP7_DIR     ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM

# Slow corner, RVT cells only
SYN_CELL_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Macros behind the RAM wrappers. They come after the cells because their
# Liberty files are in ns and pF, and the first library sets the units.
SYN_MACRO_LIBS := \
  $(ASAP7_LIB_DIR)/fakeram7_256x256.lib \
  $(ASAP7_LIB_DIR)/fakeregfile_64x64.lib

SYN_LIBS := $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)

# The platform's own exclusions: fractional drive strengths, scan flops and
# integrated clock gates
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Maps frp_ram_sp and frp_ram_1r1w onto the macros
SYN_DEFINES := FRP_ASAP7_MACROS

SYN_SDC := syn/frp_root_port.sdc

SYN_UNITS := link_ctrl dl_rx dl_tx replay tx_queue tlp_check rx_buf \
             ob_tracker ib_bridge msg regs
