-- =============================================================================
-- dl_pipeline.m : data link pipelines, cycle by cycle
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  SEQ_MOD        : 8;
  SEQ_HALF       : 4;
  SEQ_START      : 7;
  TX_TLPS        : 2;
  RX_TLPS        : 2;
  LANES          : 2;
  INDEX_SLOTS    : 2;
  ROW_SLOTS      : 2;
  ROWS           : 2;
  DATA_SLOTS     : 4;
  REPLAY_NUM_MOD : 2;

-- =============================================================================
-- Types
-- =============================================================================

type
  seq_t      : 0..SEQ_MOD-1;
  lane_t     : 0..LANES-1;
  tx_count_t : 0..TX_TLPS;
  tx_index_t : 0..TX_TLPS-1;
  rx_count_t : 0..RX_TLPS;
  rx_index_t : 0..RX_TLPS-1;
  islot_t    : 0..INDEX_SLOTS-1;
  ifill_t    : 0..INDEX_SLOTS;
  dslot_t    : 0..DATA_SLOTS-1;
  row_t      : 0..ROWS-1;
  col_t      : 0..ROW_SLOTS-1;
  kind_t     : enum { NONE, TLP, BAD, ACK, NAK };

  -- One packet end on the LPHY interface
  lane_pkt_t : record
    kind  : kind_t;
    seq   : seq_t;
    index : 0..RX_TLPS;
  end;

  beat_t : array [lane_t] of lane_pkt_t;

  -- TLP between sequence assignment and the replay buffer write
  stage_t : record
    valid : boolean;
    seq   : seq_t;
    index : tx_index_t;
  end;

  index_entry_t : record
    seq  : seq_t;
    slot : dslot_t;
  end;

  -- Transmit beat: one TLP start and one DLLP
  out_t : record
    tlp       : boolean;
    tlp_seq   : seq_t;
    tlp_index : tx_index_t;
    dllp      : kind_t;
    dllp_seq  : seq_t;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  -- transmit data link and replay
  next_transmit_seq : seq_t;
  ackd_seq          : seq_t;
  assigned          : tx_count_t;
  lcrc_stage        : stage_t;
  index_head        : islot_t;
  index_fill        : ifill_t;
  index             : array [islot_t] of index_entry_t;
  write_slot        : dslot_t;
  staging_row       : row_t;
  staging           : array [col_t] of tx_count_t;
  ram               : array [row_t] of array [col_t] of tx_count_t;
  replay_req        : boolean;
  replay_active     : boolean;
  replay_offset     : islot_t;
  replay_num        : 0..REPLAY_NUM_MOD-1;

  -- receive data link
  crc_stage     : beat_t;
  next_rcv_seq  : seq_t;
  nak_scheduled : boolean;
  ack_req       : boolean;
  nak_req       : boolean;
  delivered     : rx_count_t;

  -- wires, one beat each way
  wire_in  : beat_t;
  wire_out : out_t;

  -- partner data link
  partner_sent      : rx_count_t;
  partner_acked     : rx_count_t;
  partner_replay    : boolean;
  partner_replay_at : rx_index_t;
  partner_delivered : tx_count_t;
  partner_nak_sched : boolean;
  partner_ack_req   : boolean;
  partner_nak_req   : boolean;

-- =============================================================================
-- Arithmetic
-- =============================================================================

function seq_add(a : seq_t; b : 0..SEQ_MOD) : seq_t;
begin
  return (a + b) % SEQ_MOD;
end;

function seq_diff(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function islot_add(a : islot_t; b : ifill_t) : islot_t;
begin
  return (a + b) % INDEX_SLOTS;
end;

function rx_seq(i : rx_count_t) : seq_t;
begin
  return (SEQ_START + i) % SEQ_MOD;
end;

function tx_seq(i : tx_count_t) : seq_t;
begin
  return (SEQ_START + i) % SEQ_MOD;
end;

function beat_empty(b : beat_t) : boolean;
begin
  return forall l : lane_t do b[l].kind = NONE endforall;
end;

procedure clear_beat(var b : beat_t);
begin
  for l : lane_t do
    b[l].kind := NONE;
    undefine b[l].seq;
    undefine b[l].index;
  endfor;
end;

-- =============================================================================
-- Replay buffer
-- =============================================================================

procedure start_replay();
begin
  replay_num := (replay_num + 1) % REPLAY_NUM_MOD;
  if replay_num = 0 then
    cover "REPLAY_NUM rollover" true;
  endif;
  replay_req    := true;
  replay_active := false;
  undefine replay_offset;
end;

procedure purge(seq : seq_t);
var
  done : ifill_t;
begin
  if seq_diff(seq, ackd_seq) >= seq_diff(next_transmit_seq, ackd_seq) then
    error "Ack or Nak names a sequence number that was never sent";
  endif;

  -- An acknowledged TLP that is not yet in the index would be lost
  done := seq_diff(seq, ackd_seq);
  if done > index_fill then
    error "Ack or Nak names a TLP that the index does not hold yet";
  endif;

  if done > 0 then
    for i : islot_t do
      if i < done then
        undefine index[islot_add(index_head, i)];
      endif;
    endfor;
    index_head := islot_add(index_head, done);
    index_fill := index_fill - done;
    ackd_seq   := seq;
    replay_num := 0;

    if replay_active then
      if index_fill = 0 then
        replay_active := false;
        undefine replay_offset;
      elsif replay_offset >= done then
        replay_offset := replay_offset - done;
      else
        replay_offset := 0;
      endif;
    endif;
    if index_fill = 0 & !lcrc_stage.valid then
      replay_req := false;
    endif;
  endif;
end;

-- =============================================================================
-- Receive sequence stage
-- =============================================================================

procedure bad_tlp();
begin
  if !nak_scheduled then
    nak_scheduled := true;
    nak_req       := true;
  endif;
end;

-- The lanes of one beat in lane order. A lane expects NEXT_RCV_SEQ plus
-- the TLPs accepted in earlier lanes of the same beat.
procedure sequence_stage(b : beat_t);
var
  accepted : 0..LANES;
  expected : seq_t;
begin
  accepted := 0;
  for l : lane_t do
    expected := seq_add(next_rcv_seq, accepted);
    switch b[l].kind
    case TLP:
      if b[l].seq = expected then
        if b[l].index != delivered then
          error "TLP delivered out of order or twice";
        endif;
        delivered     := delivered + 1;
        accepted      := accepted + 1;
        nak_scheduled := false;
        ack_req       := true;
      elsif seq_diff(expected, b[l].seq) <= SEQ_HALF then
        ack_req := true;
      else
        bad_tlp();
      endif;
    case BAD:
      bad_tlp();
    case NONE:
    case ACK:
      purge(b[l].seq);
    case NAK:
      purge(b[l].seq);
      if index_fill > 0 | lcrc_stage.valid then
        start_replay();
      endif;
    endswitch;
  endfor;
  next_rcv_seq := seq_add(next_rcv_seq, accepted);
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate "link up"
begin
  undefine index;
  undefine staging;
  undefine ram;
  undefine replay_offset;
  undefine lcrc_stage;
  undefine partner_replay_at;
  undefine wire_out;

  next_transmit_seq := SEQ_START;
  ackd_seq          := seq_add(SEQ_START, SEQ_MOD - 1);
  assigned          := 0;
  lcrc_stage.valid  := false;
  index_head        := 0;
  index_fill        := 0;
  write_slot        := 0;
  staging_row       := 0;
  replay_req        := false;
  replay_active     := false;
  replay_num        := 0;

  clear_beat(crc_stage);
  next_rcv_seq  := SEQ_START;
  nak_scheduled := false;
  ack_req       := false;
  nak_req       := false;
  delivered     := 0;

  clear_beat(wire_in);
  wire_out.tlp  := false;
  wire_out.dllp := NONE;

  partner_sent      := 0;
  partner_acked     := 0;
  partner_replay    := false;
  partner_delivered := 0;
  partner_nak_sched := false;
  partner_ack_req   := false;
  partner_nak_req   := false;
end;

-- =============================================================================
-- Clock
-- =============================================================================

-- One rising edge of the block. offer: the transmit queues offer a TLP.
-- expire: REPLAY_TIMER expires. Stages are evaluated from the output back,
-- so each reads the registers as they were before the edge.
ruleset offer : boolean; expire : boolean do
  rule "clock"
    wire_out.dllp = NONE & !wire_out.tlp
    & (!expire | index_fill > 0)
    & (!offer | assigned < TX_TLPS)
  ==>
  var
    row_write : boolean;
    old_lcrc  : stage_t;
    e         : index_entry_t;
  begin
    row_write := false;
    old_lcrc  := lcrc_stage;

    -- receive sequence stage, then the CRC stage takes the wire
    sequence_stage(crc_stage);
    crc_stage := wire_in;
    clear_beat(wire_in);

    if expire then
      start_replay();
    endif;

    -- replay buffer write and hand-off to the packer
    if old_lcrc.valid then
      assert index_fill < INDEX_SLOTS "index overflow";
      index[islot_add(index_head, index_fill)].seq  := old_lcrc.seq;
      index[islot_add(index_head, index_fill)].slot := write_slot;
      index_fill := index_fill + 1;

      if write_slot % ROW_SLOTS = 0 then
        undefine staging;
        staging_row := write_slot / ROW_SLOTS;
      endif;
      staging[write_slot % ROW_SLOTS] := old_lcrc.index;
      if write_slot % ROW_SLOTS = ROW_SLOTS - 1 then
        ram[staging_row] := staging;
        row_write := true;
      endif;
      write_slot := (write_slot + 1) % DATA_SLOTS;

      wire_out.tlp       := true;
      wire_out.tlp_seq   := old_lcrc.seq;
      wire_out.tlp_index := old_lcrc.index;
      lcrc_stage.valid   := false;
      undefine lcrc_stage.seq;
      undefine lcrc_stage.index;

    -- replay read, one TLP per beat, after the LCRC stage has drained
    elsif replay_active & !row_write then
      e := index[islot_add(index_head, replay_offset)];
      if isundefined(ram[e.slot / ROW_SLOTS][e.slot % ROW_SLOTS]) then
        error "replay reads a row that was never written";
      endif;
      wire_out.tlp       := true;
      wire_out.tlp_seq   := e.seq;
      wire_out.tlp_index := ram[e.slot / ROW_SLOTS][e.slot % ROW_SLOTS];
      if replay_offset + 1 = index_fill then
        replay_active := false;
        undefine replay_offset;
      else
        replay_offset := replay_offset + 1;
      endif;
    endif;

    -- replay starts at the next TLP boundary once nothing is in flight
    if replay_req & !lcrc_stage.valid & !replay_active then
      if index_fill > 0 then
        replay_active := true;
        replay_offset := 0;

        -- A part-filled row is written as it stands, because the replay may
        -- need it and reads only the RAM. Staging keeps the row image, and
        -- the row is written again when it fills.
        if write_slot % ROW_SLOTS != 0 then
          assert !row_write "replay buffer port taken twice";
          ram[staging_row] := staging;
        endif;
      endif;
      replay_req := false;
    endif;

    -- sequence assignment, stalled while a replay waits or runs
    if offer
       & !replay_req & !replay_active
       & !lcrc_stage.valid
       & index_fill < INDEX_SLOTS
       & seq_diff(next_transmit_seq, ackd_seq) < SEQ_HALF then
      lcrc_stage.valid  := true;
      lcrc_stage.seq    := next_transmit_seq;
      lcrc_stage.index  := assigned;
      next_transmit_seq := seq_add(next_transmit_seq, 1);
      assigned          := assigned + 1;
    endif;

    -- DLLP, Nak first
    if nak_req then
      wire_out.dllp     := NAK;
      wire_out.dllp_seq := seq_add(next_rcv_seq, SEQ_MOD - 1);
      nak_req           := false;
      ack_req           := false;
    elsif ack_req then
      wire_out.dllp     := ACK;
      wire_out.dllp_seq := seq_add(next_rcv_seq, SEQ_MOD - 1);
      ack_req           := false;
    endif;

    if !wire_out.tlp then
      undefine wire_out.tlp_seq;
      undefine wire_out.tlp_index;
    endif;
    if wire_out.dllp = NONE then
      undefine wire_out.dllp_seq;
    endif;
  end;
endruleset;

-- =============================================================================
-- Partner
-- =============================================================================

function partner_next_tlp() : rx_count_t;
begin
  if partner_replay then
    return partner_replay_at;
  else
    return partner_sent;
  endif;
end;

procedure partner_advance();
begin
  if partner_replay then
    if partner_replay_at + 1 = partner_sent then
      partner_replay := false;
      undefine partner_replay_at;
    else
      partner_replay_at := partner_replay_at + 1;
    endif;
  else
    partner_sent := partner_sent + 1;
  endif;
end;

function partner_can_send() : boolean;
begin
  return partner_replay
         | (partner_sent < RX_TLPS & partner_sent - partner_acked < INDEX_SLOTS);
end;

-- The partner fills the receive wire with one beat. Each lane is empty,
-- the partner's next TLP or its pending Ack or Nak.
ruleset k0 : kind_t; k1 : kind_t do
  rule "partner beat"
    beat_empty(wire_in)
    & (k0 = NONE | k0 = TLP | k0 = ACK)
    & (k1 = NONE | k1 = TLP | k1 = ACK)
    & !(k0 = NONE & k1 = NONE)
    & !(k0 = ACK & k1 = ACK)
  ==>
  var
    kinds : array [lane_t] of kind_t;
  begin
    kinds[0] := k0;
    kinds[1] := k1;
    for l : lane_t do
      switch kinds[l]
      case TLP:
        if !partner_can_send() then
          return;
        endif;
        wire_in[l].kind  := TLP;
        wire_in[l].index := partner_next_tlp();
        wire_in[l].seq   := rx_seq(partner_next_tlp());
        partner_advance();
      case ACK:
        -- ACK stands for whichever DLLP the partner has pending
        if partner_nak_req then
          wire_in[l].kind := NAK;
          partner_nak_req := false;
          partner_ack_req := false;
        elsif partner_ack_req then
          wire_in[l].kind := ACK;
          partner_ack_req := false;
        else
          return;
        endif;
        wire_in[l].seq := seq_add(tx_seq(partner_delivered), SEQ_MOD - 1);
      endswitch;
    endfor;
  end;
endruleset;

-- The link corrupts a lane on the way in. A TLP arrives bad and a DLLP is
-- lost.
ruleset l : lane_t do
  rule "corrupt lane"
    wire_in[l].kind != NONE & wire_in[l].kind != BAD
  ==>
  begin
    if wire_in[l].kind = TLP then
      wire_in[l].kind := BAD;
    else
      wire_in[l].kind := NONE;
    endif;
    undefine wire_in[l].seq;
    undefine wire_in[l].index;
  end;
endruleset;

rule "partner REPLAY_TIMER expiry"
  partner_sent > partner_acked
==>
begin
  partner_replay    := true;
  partner_replay_at := partner_acked;
end;

-- The partner takes the transmit beat whole, or loses either part of it.
ruleset lose_tlp : boolean; lose_dllp : boolean do
  rule "partner receive"
    (wire_out.tlp | wire_out.dllp != NONE)
  ==>
  var
    n : rx_count_t;
  begin
    if wire_out.tlp & !lose_tlp then
      if wire_out.tlp_seq = tx_seq(partner_delivered) then
        if wire_out.tlp_index != partner_delivered then
          error "partner got a TLP out of order or twice";
        endif;
        partner_delivered := partner_delivered + 1;
        partner_nak_sched := false;
        partner_ack_req   := true;
      elsif seq_diff(tx_seq(partner_delivered), wire_out.tlp_seq) <= SEQ_HALF then
        partner_ack_req := true;
      elsif !partner_nak_sched then
        partner_nak_sched := true;
        partner_nak_req   := true;
      endif;
    elsif wire_out.tlp & !partner_nak_sched then
      partner_nak_sched := true;
      partner_nak_req   := true;
    endif;

    if wire_out.dllp != NONE & !lose_dllp then
      n := seq_diff(seq_add(wire_out.dllp_seq, 1), rx_seq(partner_acked));
      if partner_acked + n > partner_sent then
        error "partner got an Ack or Nak for a TLP never sent";
      endif;
      partner_acked := partner_acked + n;
      if partner_replay then
        if partner_acked = partner_sent then
          partner_replay := false;
          undefine partner_replay_at;
        elsif partner_replay_at < partner_acked then
          partner_replay_at := partner_acked;
        endif;
      endif;
      if wire_out.dllp = NAK & partner_acked < partner_sent then
        partner_replay    := true;
        partner_replay_at := partner_acked;
      endif;
    endif;

    wire_out.tlp  := false;
    wire_out.dllp := NONE;
    undefine wire_out.tlp_seq;
    undefine wire_out.tlp_index;
    undefine wire_out.dllp_seq;
  end;
endruleset;

-- =============================================================================
-- End of run
-- =============================================================================

function finished() : boolean;
begin
  return delivered = RX_TLPS
         & partner_delivered = TX_TLPS
         & index_fill = 0
         & !lcrc_stage.valid
         & partner_acked = RX_TLPS
         & beat_empty(wire_in)
         & beat_empty(crc_stage)
         & !wire_out.tlp
         & wire_out.dllp = NONE
         & !ack_req & !nak_req
         & !partner_ack_req & !partner_nak_req;
end;

rule "finished"
  finished()
==>
begin
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "NEXT_RCV_SEQ follows delivery"
  next_rcv_seq = rx_seq(delivered);

invariant "index holds the outstanding written TLPs"
  seq_diff(next_transmit_seq, ackd_seq)
    = index_fill + (lcrc_stage.valid ? 1 : 0) + 1
  & forall i : islot_t do
      i >= index_fill | index[islot_add(index_head, i)].seq = seq_add(ackd_seq, i + 1)
    endforall;

invariant "nothing purged before the partner had it"
  assigned - index_fill - (lcrc_stage.valid ? 1 : 0) <= partner_delivered;

invariant "replay pointer inside the index"
  !replay_active | replay_offset < index_fill;

cover "two TLPs accepted in one beat"
  crc_stage[0].kind = TLP & crc_stage[1].kind = TLP
  & crc_stage[0].seq = next_rcv_seq
  & crc_stage[1].seq = seq_add(next_rcv_seq, 1);

cover "bad lane before a good one"
  crc_stage[0].kind = BAD & crc_stage[1].kind = TLP
  & crc_stage[1].seq = next_rcv_seq;

cover "Nak while a TLP is past sequence assignment"
  lcrc_stage.valid
  & exists l : lane_t do crc_stage[l].kind = NAK endexists;

cover "Nak mid-replay"
  replay_active & replay_offset > 0
  & exists l : lane_t do crc_stage[l].kind = NAK endexists;

cover "replay across the sequence wrap"
  replay_active & index_fill = TX_TLPS & ackd_seq = seq_add(SEQ_START, SEQ_MOD - 1);

liveness "every TLP delivered and acknowledged"
  finished();
