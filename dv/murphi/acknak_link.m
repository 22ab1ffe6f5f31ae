-- =============================================================================
-- acknak_link.m : Ack/Nak protocol over a lossy link
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  SEQ_MOD        : 8;
  SEQ_HALF       : 4;
  SEQ_START      : 6;
  TLPS           : 5;
  TLPS_B         : 1;
  REPLAY_SLOTS   : 3;
  CHAN_DEPTH     : 1;
  REPLAY_NUM_MOD : 4;

-- =============================================================================
-- Types
-- =============================================================================

type
  side_t   : 0..1;
  seq_t    : 0..SEQ_MOD-1;
  count_t  : 0..TLPS;
  index_t  : 0..TLPS-1;
  slot_t   : 0..REPLAY_SLOTS-1;
  fill_t   : 0..REPLAY_SLOTS;
  depth_t  : 0..CHAN_DEPTH;
  kind_t   : enum { TLP, NULLIFIED, ACK, NAK };

  packet_t : record
    kind  : kind_t;
    seq   : seq_t;
    index : index_t;
  end;

  chan_t : record
    count : depth_t;
    slot  : array [0..CHAN_DEPTH-1] of packet_t;
  end;

  entry_t : record
    seq   : seq_t;
    index : index_t;
  end;

  tx_t : record
    next_transmit_seq : seq_t;
    ackd_seq          : seq_t;
    accepted          : count_t;
    head              : slot_t;
    fill              : fill_t;
    entry             : array [slot_t] of entry_t;
    replay_active     : boolean;
    replay_offset     : slot_t;
    replay_num        : 0..REPLAY_NUM_MOD-1;
  end;

  rx_t : record
    next_rcv_seq  : seq_t;
    nak_scheduled : boolean;
    ack_req       : boolean;
    nak_req       : boolean;
    delivered     : count_t;
  end;

-- =============================================================================
-- State
-- =============================================================================

-- chan[s] carries what side s transmits: its own TLPs and the Acks and Naks
-- for the TLPs it receives.
var
  tx   : array [side_t] of tx_t;
  rx   : array [side_t] of rx_t;
  chan : array [side_t] of chan_t;

-- =============================================================================
-- Sequence arithmetic
-- =============================================================================

function seq_add(a : seq_t; b : 0..SEQ_MOD) : seq_t;
begin
  return (a + b) % SEQ_MOD;
end;

function seq_diff(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function tlps(s : side_t) : count_t;
begin
  if s = 0 then
    return TLPS;
  else
    return TLPS_B;
  endif;
end;

function slot_add(a : slot_t; b : fill_t) : slot_t;
begin
  return (a + b) % REPLAY_SLOTS;
end;

-- =============================================================================
-- Channel
-- =============================================================================

procedure chan_push(s : side_t; kind : kind_t; seq : seq_t; index : count_t);
begin
  assert chan[s].count < CHAN_DEPTH "push into a full channel";
  chan[s].slot[chan[s].count].kind := kind;
  chan[s].slot[chan[s].count].seq  := seq;
  if kind = TLP then
    chan[s].slot[chan[s].count].index := index;
  else
    undefine chan[s].slot[chan[s].count].index;
  endif;
  chan[s].count := chan[s].count + 1;
end;

procedure chan_pop(s : side_t);
begin
  for i : 0..CHAN_DEPTH-1 do
    if i + 1 < chan[s].count then
      chan[s].slot[i] := chan[s].slot[i + 1];
    endif;
  endfor;
  chan[s].count := chan[s].count - 1;
  undefine chan[s].slot[chan[s].count];
end;

procedure chan_flush(s : side_t);
begin
  undefine chan[s].slot;
  chan[s].count := 0;
end;

-- =============================================================================
-- Transmitter
-- =============================================================================

-- Recovery loses whatever is on the wire in both directions. The retrain
-- happens at once, because a later retrain is the same as more drops.
procedure retrain();
begin
  cover "REPLAY_NUM rollover" true;
  chan_flush(0);
  chan_flush(1);
end;

procedure start_replay(s : side_t);
begin
  assert tx[s].fill > 0 "replay of an empty buffer";
  tx[s].replay_num := (tx[s].replay_num + 1) % REPLAY_NUM_MOD;
  if tx[s].replay_num = 0 then
    retrain();
  endif;
  tx[s].replay_active := true;
  tx[s].replay_offset := 0;
end;

-- Purge the entries that an Ack or Nak acknowledges.
procedure purge(s : side_t; seq : seq_t);
var
  done : fill_t;
begin
  if seq_diff(seq, tx[s].ackd_seq) >= seq_diff(tx[s].next_transmit_seq, tx[s].ackd_seq) then
    error "Ack or Nak names a sequence number that was never sent";
  endif;

  done := seq_diff(seq, tx[s].ackd_seq);
  if done > 0 then
    for i : 0..REPLAY_SLOTS-1 do
      if i < done then
        assert tx[s].entry[slot_add(tx[s].head, i)].seq = seq_add(tx[s].ackd_seq, i + 1)
          "purged entry out of order";
        undefine tx[s].entry[slot_add(tx[s].head, i)];
      endif;
    endfor;
    tx[s].head       := slot_add(tx[s].head, done);
    tx[s].fill       := tx[s].fill - done;
    tx[s].ackd_seq   := seq;
    tx[s].replay_num := 0;

    if tx[s].replay_active then
      if tx[s].fill = 0 then
        tx[s].replay_active := false;
        undefine tx[s].replay_offset;
      elsif tx[s].replay_offset >= done then
        tx[s].replay_offset := tx[s].replay_offset - done;
      else
        tx[s].replay_offset := 0;
      endif;
    endif;
  endif;
end;

procedure receive_dllp(s : side_t; kind : kind_t; seq : seq_t);
begin
  purge(s, seq);
  if kind = NAK & tx[s].fill > 0 then
    start_replay(s);
  endif;
end;

-- =============================================================================
-- Receiver
-- =============================================================================

procedure bad_tlp(s : side_t);
begin
  if !rx[s].nak_scheduled then
    rx[s].nak_scheduled := true;
    rx[s].nak_req       := true;
  endif;
end;

procedure receive_tlp(s : side_t; seq : seq_t; index : index_t);
begin
  if seq = rx[s].next_rcv_seq then
    if index != rx[s].delivered then
      error "TLP delivered out of order or twice";
    endif;
    rx[s].delivered     := rx[s].delivered + 1;
    rx[s].next_rcv_seq  := seq_add(rx[s].next_rcv_seq, 1);
    rx[s].nak_scheduled := false;
    rx[s].ack_req       := true;
  elsif seq_diff(rx[s].next_rcv_seq, seq) <= SEQ_HALF then
    rx[s].ack_req := true;
  else
    bad_tlp(s);
  endif;
end;

-- Side s takes the packet at the head of its incoming channel.
procedure receive(s : side_t; p : packet_t);
begin
  switch p.kind
  case TLP:
    receive_tlp(s, p.seq, p.index);
  case NULLIFIED:
  case ACK, NAK:
    receive_dllp(s, p.kind, p.seq);
  endswitch;
end;

-- A packet that fails its LCRC or CRC
procedure receive_bad(s : side_t; p : packet_t);
begin
  if p.kind = TLP | p.kind = NULLIFIED then
    bad_tlp(s);
  endif;
end;

-- =============================================================================
-- Start
-- =============================================================================

-- Sequence numbers start two below the wrap. The protocol is the same under
-- any rotation of the sequence space, and this start puts the wrap mid-run.
startstate "link up"
begin
  undefine tx;
  undefine rx;
  undefine chan;
  for s : side_t do
    tx[s].next_transmit_seq := SEQ_START;
    tx[s].ackd_seq          := seq_add(SEQ_START, SEQ_MOD - 1);
    tx[s].accepted          := 0;
    tx[s].head              := 0;
    tx[s].fill              := 0;
    tx[s].replay_active     := false;
    tx[s].replay_num        := 0;

    rx[s].next_rcv_seq  := SEQ_START;
    rx[s].nak_scheduled := false;
    rx[s].ack_req       := false;
    rx[s].nak_req       := false;
    rx[s].delivered     := 0;

    chan[s].count := 0;
  endfor;
end;

-- =============================================================================
-- Transmitter rules
-- =============================================================================

ruleset s : side_t do

  rule "new TLP"
    tx[s].accepted < tlps(s)
    & !tx[s].replay_active
    & tx[s].fill < REPLAY_SLOTS
    & seq_diff(tx[s].next_transmit_seq, tx[s].ackd_seq) < SEQ_HALF
    & chan[s].count < CHAN_DEPTH
  ==>
  begin
    tx[s].entry[slot_add(tx[s].head, tx[s].fill)].seq   := tx[s].next_transmit_seq;
    tx[s].entry[slot_add(tx[s].head, tx[s].fill)].index := tx[s].accepted;
    tx[s].fill := tx[s].fill + 1;
    chan_push(s, TLP, tx[s].next_transmit_seq, tx[s].accepted);
    tx[s].next_transmit_seq := seq_add(tx[s].next_transmit_seq, 1);
    tx[s].accepted          := tx[s].accepted + 1;
  end;

  -- The nullified TLP stands for one that was cut off on its way out.
  rule "nullified TLP"
    tx[s].accepted < tlps(s)
    & !tx[s].replay_active
    & chan[s].count < CHAN_DEPTH
  ==>
  begin
    chan_push(s, NULLIFIED, tx[s].next_transmit_seq, 0);
  end;

  rule "replay TLP"
    tx[s].replay_active
    & chan[s].count < CHAN_DEPTH
  ==>
  var
    e : entry_t;
  begin
    e := tx[s].entry[slot_add(tx[s].head, tx[s].replay_offset)];
    chan_push(s, TLP, e.seq, e.index);
    if tx[s].replay_offset + 1 = tx[s].fill then
      tx[s].replay_active := false;
      undefine tx[s].replay_offset;
    else
      tx[s].replay_offset := tx[s].replay_offset + 1;
    endif;
  end;

  rule "REPLAY_TIMER expiry"
    tx[s].fill > 0
  ==>
  begin
    start_replay(s);
  end;

end;

-- =============================================================================
-- Receiver rules
-- =============================================================================

ruleset s : side_t do

  rule "send Nak"
    rx[s].nak_req
    & chan[s].count < CHAN_DEPTH
  ==>
  begin
    chan_push(s, NAK, seq_add(rx[s].next_rcv_seq, SEQ_MOD - 1), 0);
    rx[s].nak_req := false;
    rx[s].ack_req := false;
  end;

  rule "send Ack"
    rx[s].ack_req
    & !rx[s].nak_req
    & chan[s].count < CHAN_DEPTH
  ==>
  begin
    chan_push(s, ACK, seq_add(rx[s].next_rcv_seq, SEQ_MOD - 1), 0);
    rx[s].ack_req := false;
  end;

end;

-- =============================================================================
-- Channel rules
-- =============================================================================

-- chan[s] delivers to side 1 - s.
ruleset s : side_t do

  rule "deliver"
    chan[s].count > 0
  ==>
  var
    p : packet_t;
  begin
    p := chan[s].slot[0];
    chan_pop(s);
    receive(1 - s, p);
  end;

  rule "deliver and repeat"
    chan[s].count > 0
  ==>
  begin
    receive(1 - s, chan[s].slot[0]);
  end;

  rule "drop"
    chan[s].count > 0
  ==>
  begin
    chan_pop(s);
  end;

  rule "corrupt"
    chan[s].count > 0
  ==>
  var
    p : packet_t;
  begin
    p := chan[s].slot[0];
    chan_pop(s);
    receive_bad(1 - s, p);
  end;

end;

-- =============================================================================
-- End of run
-- =============================================================================

function finished() : boolean;
begin
  return forall s : side_t do
    rx[s].delivered = tlps(1 - s)
    & tx[s].fill = 0
    & chan[s].count = 0
    & !rx[s].ack_req
    & !rx[s].nak_req
  endforall;
end;

rule "finished"
  finished()
==>
begin
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "delivered TLPs match NEXT_RCV_SEQ"
  forall s : side_t do
    rx[s].next_rcv_seq = seq_add(SEQ_START, rx[s].delivered)
  endforall;

invariant "nothing delivered before it was sent"
  forall s : side_t do
    rx[1 - s].delivered <= tx[s].accepted
  endforall;

invariant "nothing purged before it was delivered"
  forall s : side_t do
    tx[s].accepted - tx[s].fill <= rx[1 - s].delivered
  endforall;

invariant "replay buffer holds the outstanding sequence numbers"
  forall s : side_t do
    seq_diff(tx[s].next_transmit_seq, tx[s].ackd_seq) = tx[s].fill + 1
    & forall i : slot_t do
      i >= tx[s].fill
      | (tx[s].entry[slot_add(tx[s].head, i)].seq = seq_add(tx[s].ackd_seq, i + 1)
         & tx[s].entry[slot_add(tx[s].head, i)].index = tx[s].accepted - tx[s].fill + i)
    endforall
  endforall;

invariant "replay pointer inside the buffer"
  forall s : side_t do
    !tx[s].replay_active | tx[s].replay_offset < tx[s].fill
  endforall;

cover "replay spanning the sequence wrap"
  exists s : side_t do
    tx[s].replay_active
    & tx[s].fill = REPLAY_SLOTS
    & tx[s].ackd_seq = SEQ_START
  endexists;

cover "Nak arriving mid-replay"
  exists s : side_t do
    tx[s].replay_active
    & tx[s].replay_offset > 0
    & chan[1 - s].count > 0
    & chan[1 - s].slot[0].kind = NAK
  endexists;

cover "bad TLP while NAK_SCHEDULED"
  exists s : side_t do
    rx[s].nak_scheduled
    & !rx[s].nak_req
    & chan[1 - s].count > 0
    & chan[1 - s].slot[0].kind = TLP
    & chan[1 - s].slot[0].seq != rx[s].next_rcv_seq
  endexists;

liveness "every TLP delivered and acknowledged"
  finished();
