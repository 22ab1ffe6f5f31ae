// =============================================================================
// frp_dl_rx_pkg.sv : receive data link stage records and CRC tables
// =============================================================================

package frp_dl_rx_pkg;

  import frp_pkg::*;

  // Packet slots inside a beat: one per end marker plus the packet left open
  localparam int unsigned PKTS = SLOTS + 1;
  localparam int unsigned OPEN = SLOTS;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_W = BEAT_DWS / GROUPS;
  localparam int unsigned CRC16_W = 16;
  localparam int unsigned SEQ_BITS = 16;

  typedef logic [DW_W-1:0] dw_t;
  typedef logic [DW_W-1:0][DW_W-1:0] crc_mat_t;

  // ===========================================================================
  // Stage records
  // ===========================================================================

  // Markers of one beat in LPHY positions, with packets paired to their ends
  typedef struct packed {
    logic                          valid;
    logic [BEAT_W-1:0]             data;
    logic [SLOTS-1:0]              start_tlp;
    logic [SLOTS-1:0][POS_W-1:0]   start_pos;
    logic [SLOTS-1:0]              end_valid;
    logic [SLOTS-1:0][POS_W-1:0]   end_pos;
    logic [SLOTS-1:0]              end_dllp;
    logic [SLOTS-1:0]              end_err;
    logic [SLOTS-1:0][SEQ_W-1:0]   end_seq;
    logic [SLOTS-1:0][DW_W-1:0]    dllp_head;
    logic [SLOTS-1:0][CRC16_W-1:0] dllp_crc;
    logic                          carried_end;
    logic                          open_carried;
    logic                          open_tlp;
    logic                          abandon_tlp;
  } beat_marks_t;

  // Locate output: marks plus DW ownership for the LCRC sums
  typedef struct packed {
    beat_marks_t                   marks;
    logic [PKTS-1:0][BEAT_DWS-1:0] own;
    logic [BEAT_DWS-1:0]           seq_dw;
  } loc_beat_t;

  // First CRC stage output: per packet partial sums, DLLP CRC results
  typedef struct packed {
    beat_marks_t                           marks;
    logic [PKTS-1:0][GROUPS-1:0][DW_W-1:0] part;
    logic [SLOTS-1:0][DW_W-1:0]            residue;
    logic [SLOTS-1:0]                      dllp_ok;
  } crc1_beat_t;

  // Second CRC stage output: per end results
  typedef struct packed {
    beat_marks_t      marks;
    logic [SLOTS-1:0] lcrc_ok;
    logic [SLOTS-1:0] lcrc_inv;
    logic [SLOTS-1:0] dllp_ok;
  } crc2_beat_t;

  // Sequence stage output towards the alignment register
  typedef struct packed {
    logic                        valid;
    logic [BEAT_W-1:0]           data;
    logic [SLOTS-1:0]            start_tlp;
    logic [SLOTS-1:0][POS_W-1:0] start_pos;
    logic [SLOTS-1:0]            end_tlp;
    logic [SLOTS-1:0][POS_W-1:0] end_pos;
    logic [SLOTS-1:0]            end_ok;
    logic                        open_tlp;
    logic                        abandon_tlp;
  } seq_beat_t;

  // ===========================================================================
  // CRC tables
  // ===========================================================================

  // One bit step of the reflected LCRC register
  function automatic dw_t lcrc_bits(input dw_t state, input int unsigned bits);
    dw_t s;
    s = state;
    for (int unsigned n = 0; n < bits; n++) begin
      s = s[0] ? ((s >> 1) ^ LCRC_POLY) : (s >> 1);
    end
    return s;
  endfunction

  // Rows of the matrix that advances the register by the given bit count
  function automatic crc_mat_t lcrc_rows(input int unsigned bits);
    crc_mat_t rows;
    dw_t      col;
    rows = '0;
    for (int unsigned c = 0; c < DW_W; c++) begin
      col = lcrc_bits(dw_t'(1) << c, bits);
      for (int unsigned r = 0; r < DW_W; r++) begin
        rows[r][c] = col[r];
      end
    end
    return rows;
  endfunction

  function automatic dw_t mat_apply(input crc_mat_t rows, input dw_t value);
    dw_t result;
    for (int unsigned r = 0; r < DW_W; r++) begin
      result[r] = ^(rows[r] & value);
    end
    return result;
  endfunction

  // A data DW at position i, carried to the end of the beat
  function automatic crc_mat_t lcrc_data_rows(input int unsigned pos);
    return lcrc_rows(DW_W * (BEAT_DWS - pos));
  endfunction

  // The two sequence bytes at position i, carried to the end of the beat
  function automatic crc_mat_t lcrc_seq_rows(input int unsigned pos);
    return lcrc_rows(DW_W * (BEAT_DWS - 1 - pos) + SEQ_BITS);
  endfunction

  // A good TLP leaves ~0 advanced by one DW in the register after its LCRC
  // DW. Seen from the end of the beat this is the data matrix of the LCRC
  // position applied to all ones.
  function automatic logic [BEAT_DWS-1:0][DW_W-1:0] lcrc_residues();
    logic [BEAT_DWS-1:0][DW_W-1:0] table_out;
    for (int unsigned pos = 0; pos < BEAT_DWS; pos++) begin
      table_out[pos] = lcrc_bits('1, DW_W * (BEAT_DWS - pos));
    end
    return table_out;
  endfunction

  // DLLP CRC16 over four bytes, byte 0 first, seeded with all ones
  function automatic logic [CRC16_W-1:0] crc16_dw(input dw_t value);
    logic [CRC16_W-1:0] s;
    s = DLLP_CRC_SEED;
    for (int unsigned b = 0; b < 4; b++) begin
      s = s ^ CRC16_W'(value[8*b+:8]);
      for (int unsigned n = 0; n < 8; n++) begin
        s = s[0] ? ((s >> 1) ^ DLLP_CRC_POLY) : (s >> 1);
      end
    end
    return s;
  endfunction

  // CRC16 as the constant of an all-zero DW plus one row mask per bit
  function automatic logic [CRC16_W-1:0][DW_W-1:0] crc16_rows();
    logic [CRC16_W-1:0][DW_W-1:0] rows;
    logic [CRC16_W-1:0]           base;
    logic [CRC16_W-1:0]           col;
    base = crc16_dw('0);
    rows = '0;
    for (int unsigned c = 0; c < DW_W; c++) begin
      col = crc16_dw(dw_t'(1) << c) ^ base;
      for (int unsigned r = 0; r < CRC16_W; r++) begin
        rows[r][c] = col[r];
      end
    end
    return rows;
  endfunction

endpackage
