// =============================================================================
// frp_dl_tx_pkg.sv : transmit data link beat types
// =============================================================================

package frp_dl_tx_pkg;

  import frp_pkg::*;

  // Start and end markers of one LPHY beat
  typedef struct packed {
    logic [SLOTS-1:0]            sop;
    logic [SLOTS-1:0][POS_W-1:0] sop_pos;
    logic [SLOTS-1:0]            sop_dllp;
    logic [SLOTS-1:0]            eop;
    logic [SLOTS-1:0][POS_W-1:0] eop_pos;
  } lphy_marks_t;

  // One packed LPHY beat
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    lphy_marks_t       marks;
  } lphy_beat_t;

  // Packed beats held between the packer and the LPHY output register. The
  // count is well below the RAM depth to bound the wait of a DLLP behind them.
  localparam int unsigned OUTQ_RAM_DEPTH = 128;
  localparam int unsigned OUTQ_BEATS = 16;

endpackage
