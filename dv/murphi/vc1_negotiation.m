-- =============================================================================
-- vc1_negotiation.m : VC1 flow control negotiation over a lossy link
-- =============================================================================

-- =============================================================================
-- Sizes and switches
-- =============================================================================

-- Side 0 is this block and side 1 the partner. CREDITS is the VC1 receive
-- queue of each side in TLPs, and TLPS the VC1 TLPs that each side sends over
-- the whole run, across LinkUp losses.
const
  FC_TYPES       : 2;
  CREDITS        : 2;
  TLPS           : 3;
  LIMIT_MAX      : CREDITS + TLPS;
  DLLP_DEPTH     : 2;
  TLP_DEPTH      : 2;
  LOSSES         : 1;

  -- Planted-fault switches, all true in the checked model
  RX_OPEN_INIT1  : true;
  INITFC2_INIT1  : true;
  TIMED_UPDATEFC : true;
  FLUSH_AT_LOSS  : true;
  TEARDOWN_BOTH  : true;

-- =============================================================================
-- Types
-- =============================================================================

type
  side_t   : 0..1;
  type_t   : 0..FC_TYPES-1;
  state_t  : enum { OFF, INIT1, INIT2, ACTIVE };
  kind_t   : enum { INITFC1, INITFC2, UPDATEFC };
  limit_t  : 0..LIMIT_MAX;
  count_t  : 0..TLPS;
  index_t  : 0..TLPS-1;
  fill_t   : 0..CREDITS;

  dllp_t : record
    kind  : kind_t;
    fc    : type_t;
    value : limit_t;
  end;

  dllp_chan_t : record
    count : 0..DLLP_DEPTH;
    slot  : array [0..DLLP_DEPTH-1] of dllp_t;
  end;

  tlp_chan_t : record
    count : 0..TLP_DEPTH;
    slot  : array [0..TLP_DEPTH-1] of index_t;
  end;

  -- consumed and limit are the transmit credit counters of the partner's
  -- queue, allocated and fill the receive side of this side's own queue.
  side_rec_t : record
    enabled   : boolean;
    dl_active : boolean;
    state     : state_t;
    recorded  : array [type_t] of boolean;
    fi2       : boolean;
    sent_fc2  : array [type_t] of boolean;
    limit     : limit_t;
    consumed  : limit_t;
    allocated : limit_t;
    fill      : fill_t;
    update    : boolean;
    sent      : count_t;
    received  : count_t;
  end;

-- =============================================================================
-- State
-- =============================================================================

-- dllp[s] and tlp[s] carry what side s transmits. The TLP path stands for the
-- data link with replay, so it neither loses nor repeats while LinkUp holds.
var
  losses  : 0..LOSSES;
  link_up : boolean;
  side    : array [side_t] of side_rec_t;
  dllp    : array [side_t] of dllp_chan_t;
  tlp     : array [side_t] of tlp_chan_t;

-- =============================================================================
-- Channels
-- =============================================================================

procedure dllp_push(s : side_t; kind : kind_t; fc : type_t; value : limit_t);
begin
  assert dllp[s].count < DLLP_DEPTH "push into a full DLLP channel";
  dllp[s].slot[dllp[s].count].kind := kind;
  dllp[s].slot[dllp[s].count].fc   := fc;
  if kind = UPDATEFC then
    dllp[s].slot[dllp[s].count].value := value;
  else
    undefine dllp[s].slot[dllp[s].count].value;
  endif;
  dllp[s].count := dllp[s].count + 1;
end;

procedure dllp_pop(s : side_t);
begin
  for i : 0..DLLP_DEPTH-1 do
    if i + 1 < dllp[s].count then
      dllp[s].slot[i] := dllp[s].slot[i + 1];
    endif;
  endfor;
  dllp[s].count := dllp[s].count - 1;
  undefine dllp[s].slot[dllp[s].count];
end;

procedure tlp_pop(s : side_t);
begin
  for i : 0..TLP_DEPTH-1 do
    if i + 1 < tlp[s].count then
      tlp[s].slot[i] := tlp[s].slot[i + 1];
    endif;
  endfor;
  tlp[s].count := tlp[s].count - 1;
  undefine tlp[s].slot[tlp[s].count];
end;

-- =============================================================================
-- Channel state
-- =============================================================================

-- A side that is not negotiating holds no credit state.
procedure vc1_off(s : side_t);
begin
  side[s].state := OFF;
  undefine side[s].recorded;
  undefine side[s].fi2;
  undefine side[s].sent_fc2;
  undefine side[s].limit;
  undefine side[s].consumed;
  undefine side[s].allocated;
  undefine side[s].update;
end;

-- VC1 FC_INIT1 starts when VC1 is enabled and VC0 is DL_Active, whichever
-- comes last. The receive side is open from here.
procedure vc1_start(s : side_t);
begin
  side[s].state     := INIT1;
  for t : type_t do
    side[s].recorded[t] := false;
  endfor;
  side[s].allocated := CREDITS;
  side[s].update    := false;
end;

-- Type 0 carries the TLPs of the model. Type 1 stands for the other types,
-- whose credits are recorded and never used. FC_INIT1 ends once every type
-- has been recorded, from InitFC1 or InitFC2.
procedure vc1_record(s : side_t; fc : type_t);
begin
  side[s].recorded[fc] := true;
  if forall t : type_t do side[s].recorded[t] endforall then
    cover "FC_INIT1 ends on a type other than the last of a set" fc != FC_TYPES - 1;
    side[s].state    := INIT2;
    side[s].limit    := CREDITS;
    side[s].consumed := 0;
    side[s].fi2      := false;
    for t : type_t do
      side[s].sent_fc2[t] := false;
    endfor;
    undefine side[s].recorded;
  endif;
end;

-- This block transmits on VC1 only once negotiated. The partner is allowed to
-- transmit as soon as it has recorded this side's InitFC1, which covers a
-- partner that follows the base specification and waits for FC_INIT2 too.
function may_transmit(s : side_t) : boolean;
begin
  if s = 0 then
    return side[s].state = ACTIVE;
  else
    return side[s].state = INIT2 | side[s].state = ACTIVE;
  endif;
end;

-- This block's receive side is open from VC1 FC_INIT1. Of the partner only
-- FC_INIT2 is required.
function rx_open(s : side_t) : boolean;
begin
  if !side[s].enabled | !side[s].dl_active then
    return false;
  elsif s = 0 & RX_OPEN_INIT1 then
    return side[s].state != OFF;
  else
    return side[s].state = INIT2 | side[s].state = ACTIVE;
  endif;
end;

-- =============================================================================
-- Receive
-- =============================================================================

procedure receive_dllp(s : side_t; p : dllp_t);
begin
  if !side[s].enabled | !side[s].dl_active | side[s].state = OFF then
    -- discarded (counted when VC1 is disabled here)
    return;
  endif;

  switch side[s].state
  case INIT1:
    if p.kind = INITFC1 | (p.kind = INITFC2 & INITFC2_INIT1) then
      vc1_record(s, p.fc);
    endif;
  case INIT2:
    if p.kind = INITFC2 | p.kind = UPDATEFC then
      side[s].fi2 := true;
    endif;
  case ACTIVE:
    if p.kind = UPDATEFC then
      assert p.value >= side[s].consumed "UpdateFC behind the credits consumed";
      if p.value - side[s].consumed > CREDITS then
        error "UpdateFC grants more credits than the receiver holds";
      endif;
      cover "UpdateFC raises the limit" p.value > side[s].limit;
      side[s].limit := p.value;
    endif;
  endswitch;
end;

procedure receive_tlp(s : side_t; index : index_t);
begin
  if !rx_open(s) then
    error "VC1 TLP refused by its receiver";
  endif;
  if side[s].fill = CREDITS then
    error "VC1 receiver overflow";
  endif;
  if index < side[s].received then
    error "VC1 TLP delivered out of order or twice";
  endif;

  cover "VC1 TLP received in VC1 FC_INIT1" side[s].state = INIT1;
  cover "VC1 TLP sets FI2" side[s].state = INIT2 & !side[s].fi2;

  side[s].fill     := side[s].fill + 1;
  side[s].received := index + 1;
  if side[s].state = INIT2 then
    side[s].fi2 := true;
  endif;
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate "VC0 DL_Active, VC1 disabled on both sides"
begin
  undefine side;
  undefine dllp;
  undefine tlp;
  losses  := 0;
  link_up := true;
  for s : side_t do
    side[s].enabled   := false;
    side[s].dl_active := true;
    side[s].sent      := 0;
    side[s].received  := 0;
    side[s].fill      := 0;
    vc1_off(s);
    dllp[s].count := 0;
    tlp[s].count  := 0;
  endfor;
end;

-- =============================================================================
-- Software and link rules
-- =============================================================================

ruleset s : side_t do

  rule "enable VC1"
    !side[s].enabled
  ==>
  begin
    side[s].enabled := true;
    if side[s].dl_active then
      vc1_start(s);
    endif;
  end;

  -- VC0 DL_Init is not modelled. Each side enters DL_Active on its own, at
  -- any time after LinkUp rises.
  rule "enter DL_Active"
    link_up & !side[s].dl_active
  ==>
  begin
    side[s].dl_active := true;
    if side[s].enabled then
      vc1_start(s);
    endif;
  end;

end;

-- LinkUp losses are counted, because a loss restarts every negotiation and
-- would otherwise be a way out of any stuck state for the liveness checks.
rule "LinkUp loss"
  link_up & losses < LOSSES
==>
begin
  cover "LinkUp loss with VC1 in FC_INIT1" exists s : side_t do side[s].state = INIT1 endexists;
  cover "LinkUp loss with VC1 in FC_INIT2" exists s : side_t do side[s].state = INIT2 endexists;
  cover "LinkUp loss with VC1 negotiated" forall s : side_t do side[s].state = ACTIVE endforall;
  losses  := losses + 1;
  link_up := false;
  for s : side_t do
    side[s].dl_active := false;
    if TEARDOWN_BOTH | s = 0 then
      vc1_off(s);
    endif;
    if FLUSH_AT_LOSS then
      side[s].fill := 0;
    endif;
    undefine dllp[s];
    undefine tlp[s];
    dllp[s].count := 0;
    tlp[s].count  := 0;
  endfor;
end;

rule "LinkUp rises"
  !link_up
==>
begin
  link_up := true;
end;

-- =============================================================================
-- Transmit rules
-- =============================================================================

ruleset s : side_t do

  -- Resends of a set are not timed, so any resend interval is covered.
  ruleset t : type_t do

    rule "send InitFC1"
      side[s].state = INIT1
      & dllp[s].count < DLLP_DEPTH
    ==>
    begin
      dllp_push(s, INITFC1, t, 0);
    end;

    rule "send InitFC2"
      side[s].state = INIT2
      & dllp[s].count < DLLP_DEPTH
    ==>
    begin
      dllp_push(s, INITFC2, t, 0);
      side[s].sent_fc2[t] := true;
    end;

  end;

  -- Returned credits, or the UpdateFC timer. The partner may send its
  -- UpdateFCs from FC_INIT2.
  rule "send UpdateFC"
    (side[s].state = ACTIVE | (s = 1 & side[s].state = INIT2))
    & (side[s].update | TIMED_UPDATEFC)
    & dllp[s].count < DLLP_DEPTH
  ==>
  begin
    dllp_push(s, UPDATEFC, 0, side[s].allocated);
    side[s].update := false;
  end;

  -- FC_INIT2 ends once FI2 is set and an InitFC2 of every type has been
  -- sent. The types of a set may go in any order.
  rule "end FC_INIT2"
    side[s].state = INIT2
    & side[s].fi2
    & forall t : type_t do side[s].sent_fc2[t] endforall
  ==>
  begin
    side[s].state := ACTIVE;
    undefine side[s].fi2;
    undefine side[s].sent_fc2;
  end;

  rule "send VC1 TLP"
    may_transmit(s)
    & side[s].sent < TLPS
    & side[s].consumed < side[s].limit
    & tlp[s].count < TLP_DEPTH
  ==>
  begin
    if side[1 - s].state = OFF | side[s].limit > side[1 - s].allocated then
      error "VC1 TLP sent without credits that the receiver advertised";
    endif;
    tlp[s].slot[tlp[s].count] := side[s].sent;
    tlp[s].count     := tlp[s].count + 1;
    side[s].sent     := side[s].sent + 1;
    side[s].consumed := side[s].consumed + 1;
  end;

  -- The transaction layer frees one TLP of the receive queue.
  rule "free VC1 receive entry"
    side[s].fill > 0
  ==>
  begin
    side[s].fill := side[s].fill - 1;
    if side[s].state != OFF then
      side[s].allocated := side[s].allocated + 1;
      side[s].update    := true;
    endif;
  end;

end;

-- =============================================================================
-- Channel rules
-- =============================================================================

-- dllp[s] and tlp[s] deliver to side 1 - s. A DLLP with a bad CRC is
-- discarded by its receiver, the same as a drop.
ruleset s : side_t do

  rule "deliver DLLP"
    dllp[s].count > 0
  ==>
  var
    p : dllp_t;
  begin
    p := dllp[s].slot[0];
    dllp_pop(s);
    receive_dllp(1 - s, p);
  end;

  rule "deliver and repeat DLLP"
    dllp[s].count > 0
  ==>
  begin
    receive_dllp(1 - s, dllp[s].slot[0]);
  end;

  rule "lose DLLP"
    dllp[s].count > 0
  ==>
  begin
    dllp_pop(s);
  end;

  rule "deliver TLP"
    tlp[s].count > 0
  ==>
  var
    index : index_t;
  begin
    index := tlp[s].slot[0];
    tlp_pop(s);
    receive_tlp(1 - s, index);
  end;

end;

-- =============================================================================
-- Properties
-- =============================================================================

function negotiated() : boolean;
begin
  return forall s : side_t do
    side[s].enabled & side[s].dl_active & side[s].state = ACTIVE
  endforall;
end;

function drained() : boolean;
begin
  return negotiated()
    & forall s : side_t do
      side[s].sent = TLPS & tlp[s].count = 0 & side[s].fill = 0
    endforall;
end;

invariant "no credit state outside negotiation"
  forall s : side_t do
    side[s].state != OFF
    | (isundefined(side[s].limit) & isundefined(side[s].allocated))
  endforall;

invariant "credits in flight stay within the receive queue"
  forall s : side_t do
    (side[s].state != INIT2 & side[s].state != ACTIVE)
    | side[1 - s].state = OFF
    | side[s].limit - side[s].consumed + side[1 - s].fill + tlp[s].count <= CREDITS
  endforall;

invariant "this block is negotiated only with the partner past FC_INIT1"
  side[0].state != ACTIVE | side[1].state = INIT2 | side[1].state = ACTIVE;

cover "partner negotiated while this block is in FC_INIT2"
  side[1].state = ACTIVE & side[0].state = INIT2;

cover "partner transmits while this block is in FC_INIT1"
  side[0].state = INIT1 & tlp[1].count > 0;

cover "repeated InitFC1 reaches a side in FC_INIT2"
  exists s : side_t do
    side[s].state = INIT2 & dllp[1 - s].count > 0 & dllp[1 - s].slot[0].kind = INITFC1
  endexists;

cover "one side enabled, the other never"
  exists s : side_t do
    side[s].state = INIT1 & !side[1 - s].enabled & dllp[s].count > 0
  endexists;

liveness "both sides negotiated"
  negotiated();

liveness "every VC1 TLP sent and freed"
  drained();
