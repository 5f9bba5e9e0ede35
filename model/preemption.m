-- =============================================================================
-- preemption.m: fragment link between a transmit and a receive MAC
-- =============================================================================

const
  NumPre     : 5;
  NumExp     : 2;
  MaxFrag    : 5;
  CountMod   : 4;
  LinkDepth  : 2;
  MaxCorrupt : 1;
  MaxLoss    : 1;
  MaxTxReset : 1;
  MaxRxReset : 1;
  CrcCheck   : 1;

type
  PreId   : 0..NumPre-1;
  ExpId   : 0..NumExp-1;
  FragIdx : 0..MaxFrag-1;
  Count   : 0..CountMod-1;
  LinkIdx : 0..LinkDepth-1;

  Kind    : enum { MsgExpress, MsgStart, MsgCont };

  -- Fields a kind does not use are left undefined
  Msg : record
    kind    : Kind;
    bad     : boolean;
    fcount  : Count;
    fragcnt : Count;
    pre     : PreId;
    idx     : FragIdx;
    last    : boolean;
    exp     : ExpId;
  end;

  RxState : enum { RxIdle, RxAssembling, RxDiscarding, RxResync };
  Check   : enum { CheckMcrc, CheckFcs, CheckBad };

var
  -- ===========================================================================
  -- Transmit MAC
  -- ===========================================================================

  tx_next_pre : 0..NumPre;
  tx_next_exp : 0..NumExp;
  tx_active   : boolean;
  tx_cur      : PreId;
  tx_cur_idx  : FragIdx;
  tx_cur_fc   : Count;
  tx_fcount   : Count;

  -- ===========================================================================
  -- Link and faults
  -- ===========================================================================

  link         : array[LinkIdx] of Msg;
  link_len     : 0..LinkDepth;
  corrupt_left : 0..MaxCorrupt;
  loss_left    : 0..MaxLoss;
  txreset_left : 0..MaxTxReset;
  rxreset_left : 0..MaxRxReset;

  -- ===========================================================================
  -- Receive MAC
  -- ===========================================================================

  rx_state  : RxState;
  rx_fcount : Count;
  rx_expect : Count;
  rx_pre    : PreId;
  rx_len    : FragIdx;

  -- ===========================================================================
  -- Record of what happened to each frame
  -- ===========================================================================

  g_tx_whole      : array[PreId] of boolean;
  g_damaged       : array[PreId] of boolean;
  g_cut           : array[PreId] of boolean;
  g_start_rx      : array[PreId] of boolean;
  g_delivered     : array[PreId] of boolean;
  g_counted       : array[PreId] of boolean;
  g_pre_floor     : 0..NumPre;
  g_exp_lost      : array[ExpId] of boolean;
  g_exp_bad       : array[ExpId] of boolean;
  g_exp_delivered : array[ExpId] of boolean;
  g_exp_counted   : array[ExpId] of boolean;
  g_exp_floor     : 0..NumExp;

-- =============================================================================
-- Link
-- =============================================================================

procedure Send(m : Msg);
begin
  assert link_len < LinkDepth "link overrun";
  link[link_len] := m;
  link_len := link_len + 1;
end;

procedure PopHead();
begin
  for i : LinkIdx do
    if i + 1 < link_len then link[i] := link[i + 1]; else undefine link[i]; end;
  end;
  link_len := link_len - 1;
end;

procedure MarkLost(m : Msg);
begin
  if m.kind = MsgExpress then
    g_exp_lost[m.exp] := true;
  else
    g_damaged[m.pre] := true;
  end;
end;

-- =============================================================================
-- Delivery and counting checks
-- =============================================================================

procedure DeliverPre(id : PreId);
begin
  assert !g_delivered[id] "preemptable frame delivered twice";
  assert g_tx_whole[id] "frame delivered that was not sent whole";
  assert !g_damaged[id] "damaged frame delivered";
  assert !g_cut[id] "frame cut by a reset delivered";
  assert id >= g_pre_floor "preemptable frames out of order";
  g_delivered[id] := true;
  g_pre_floor := id + 1;
end;

procedure CountPre(id : PreId);
begin
  assert !g_delivered[id] "frame delivered and counted";
  assert !g_counted[id] "frame counted twice";
  g_counted[id] := true;
end;

procedure DeliverExp(e : ExpId);
begin
  assert !g_exp_delivered[e] "express frame delivered twice";
  assert e >= g_exp_floor "express frames out of order";
  g_exp_delivered[e] := true;
  g_exp_floor := e + 1;
end;

-- =============================================================================
-- Receive MAC
-- =============================================================================

-- The running CRC passes only when the held fragments and this one are the
-- leading fragments of one frame in order. The trailer then matches either the
-- mCRC or the FCS, which marks the last fragment.
function FragCheck(m : Msg) : Check;
begin
  if m.bad then return CheckBad; end;
  if m.kind = MsgStart | CrcCheck = 0 then
    if m.last then return CheckFcs; else return CheckMcrc; end;
  end;
  if rx_state = RxAssembling & m.pre = rx_pre & m.idx = rx_len + 1 then
    if m.last then return CheckFcs; else return CheckMcrc; end;
  end;
  return CheckBad;
end;

procedure ClearContext();
begin
  undefine rx_fcount;
  undefine rx_expect;
  undefine rx_pre;
  undefine rx_len;
end;

procedure Discard(fcount : Count);
begin
  ClearContext();
  rx_state := RxDiscarding;
  rx_fcount := fcount;
end;

procedure TakeStart(m : Msg; c : Check);
begin
  ClearContext();
  switch c
  case CheckFcs:
    DeliverPre(m.pre);
    rx_state := RxIdle;
  case CheckMcrc:
    rx_state := RxAssembling;
    rx_fcount := m.fcount;
    rx_expect := 1 % CountMod;
    rx_pre := m.pre;
    rx_len := 0;
  case CheckBad:
    CountPre(m.pre);
    Discard(m.fcount);
  end;
end;

procedure Receive(m : Msg);
var c : Check;
begin
  -- Express frames
  if m.kind = MsgExpress then
    if m.bad then
      g_exp_counted[m.exp] := true;
    else
      DeliverExp(m.exp);
    end;
    return;
  end;

  -- Start fragments
  c := FragCheck(m);
  if m.kind = MsgStart then
    g_start_rx[m.pre] := true;
    if rx_state = RxAssembling then
      CountPre(rx_pre);
    end;
    TakeStart(m, c);
    return;
  end;

  -- Continuation fragments
  switch rx_state
  case RxIdle:
    CountPre(m.pre);
    Discard(m.fcount);

  case RxResync:
    Discard(m.fcount);

  case RxDiscarding:
    if m.fcount != rx_fcount then
      CountPre(m.pre);
      Discard(m.fcount);
    end;

  case RxAssembling:
    if m.fcount != rx_fcount then
      CountPre(rx_pre);
      CountPre(m.pre);
      Discard(m.fcount);
    elsif m.fragcnt != rx_expect then
      CountPre(rx_pre);
      Discard(m.fcount);
    else
      switch c
      case CheckFcs:
        DeliverPre(rx_pre);
        ClearContext();
        rx_state := RxIdle;
      case CheckMcrc:
        rx_len := m.idx;
        rx_expect := (rx_expect + 1) % CountMod;
      case CheckBad:
        CountPre(rx_pre);
        Discard(m.fcount);
      end;
    end;
  end;
end;

-- =============================================================================
-- Reset
-- =============================================================================

startstate
begin
  tx_next_pre := 0;
  tx_next_exp := 0;
  tx_active := false;
  undefine tx_cur; undefine tx_cur_idx; undefine tx_cur_fc;
  tx_fcount := 0;

  undefine link;
  link_len := 0;
  corrupt_left := MaxCorrupt;
  loss_left := MaxLoss;
  txreset_left := MaxTxReset;
  rxreset_left := MaxRxReset;

  rx_state := RxResync;
  ClearContext();

  for p : PreId do
    g_tx_whole[p] := false; g_damaged[p] := false; g_cut[p] := false;
    g_start_rx[p] := false; g_delivered[p] := false; g_counted[p] := false;
  end;
  g_pre_floor := 0;
  for e : ExpId do
    g_exp_lost[e] := false; g_exp_bad[e] := false;
    g_exp_delivered[e] := false; g_exp_counted[e] := false;
  end;
  g_exp_floor := 0;
end;

-- =============================================================================
-- Transmit MAC
-- =============================================================================

ruleset last : boolean do
  rule "send start fragment"
    !tx_active & tx_next_pre < NumPre & link_len < LinkDepth & (last | MaxFrag > 1)
  ==>
  var m : Msg;
  begin
    undefine m;
    m.kind := MsgStart; m.bad := false; m.fcount := tx_fcount;
    m.pre := tx_next_pre; m.idx := 0; m.last := last;
    Send(m);
    if last then
      g_tx_whole[tx_next_pre] := true;
    else
      tx_active := true;
      tx_cur := tx_next_pre;
      tx_cur_idx := 1;
      tx_cur_fc := tx_fcount;
    end;
    tx_next_pre := tx_next_pre + 1;
    tx_fcount := (tx_fcount + 1) % CountMod;
  end;

  rule "send continuation fragment"
    tx_active & link_len < LinkDepth & (last | tx_cur_idx < MaxFrag - 1)
  ==>
  var m : Msg;
  begin
    undefine m;
    m.kind := MsgCont; m.bad := false; m.fcount := tx_cur_fc;
    m.fragcnt := tx_cur_idx % CountMod; m.pre := tx_cur; m.idx := tx_cur_idx; m.last := last;
    Send(m);
    if last then
      g_tx_whole[tx_cur] := true;
      tx_active := false;
      undefine tx_cur; undefine tx_cur_idx; undefine tx_cur_fc;
    else
      tx_cur_idx := tx_cur_idx + 1;
    end;
  end;
end;

-- Express frames go out between fragments only, as every message is whole
rule "send express frame"
  tx_next_exp < NumExp & link_len < LinkDepth
==>
var m : Msg;
begin
  undefine m;
  m.kind := MsgExpress; m.bad := false; m.exp := tx_next_exp;
  Send(m);
  tx_next_exp := tx_next_exp + 1;
end;

-- A reset in mid-fragment truncates it, so the receiver sees an XGMII error.
-- The frame in progress is never resumed and the frame count restarts at 0.
ruleset cut : boolean do
  rule "transmitter reset"
    txreset_left > 0 & (!cut | ((tx_active | tx_next_pre < NumPre) & link_len < LinkDepth))
  ==>
  var m : Msg;
  begin
    if cut then
      undefine m;
      m.bad := true;
      m.last := false;
      if tx_active then
        m.kind := MsgCont; m.fcount := tx_cur_fc; m.fragcnt := tx_cur_idx % CountMod;
        m.pre := tx_cur; m.idx := tx_cur_idx;
      else
        m.kind := MsgStart; m.fcount := tx_fcount; m.pre := tx_next_pre; m.idx := 0;
        tx_next_pre := tx_next_pre + 1;
      end;
      g_damaged[m.pre] := true;
      g_cut[m.pre] := true;
      Send(m);
    end;
    if tx_active then
      g_cut[tx_cur] := true;
    end;
    tx_active := false;
    undefine tx_cur; undefine tx_cur_idx; undefine tx_cur_fc;
    tx_fcount := 0;
    txreset_left := txreset_left - 1;
  end;
end;

-- =============================================================================
-- Link faults
-- =============================================================================

rule "frame or fragment corrupted"
  corrupt_left > 0 & link_len > 0 & !link[0].bad
==>
begin
  if link[0].kind = MsgExpress then
    g_exp_bad[link[0].exp] := true;
  else
    g_damaged[link[0].pre] := true;
  end;
  link[0].bad := true;
  corrupt_left := corrupt_left - 1;
end;

rule "frame or fragment lost"
  loss_left > 0 & link_len > 0
==>
begin
  MarkLost(link[0]);
  PopHead();
  loss_left := loss_left - 1;
end;

-- =============================================================================
-- Receive MAC
-- =============================================================================

-- The core counts the frame held in reassembly when the port goes down. The
-- message on the wire during the reset is not received.
ruleset drop_head : boolean do
  rule "receiver reset"
    rxreset_left > 0 & (!drop_head | link_len > 0)
  ==>
  begin
    if rx_state = RxAssembling then
      CountPre(rx_pre);
      g_cut[rx_pre] := true;
    end;
    if drop_head then
      MarkLost(link[0]);
      PopHead();
    end;
    rx_state := RxResync;
    ClearContext();
    rxreset_left := rxreset_left - 1;
  end;
end;

rule "receive"
  link_len > 0
==>
var m : Msg;
begin
  m := link[0];
  PopHead();
  Receive(m);
end;

-- =============================================================================
-- End of traffic
-- =============================================================================

rule "traffic ended"
  tx_next_pre = NumPre & !tx_active & tx_next_exp = NumExp & link_len = 0
==>
begin
  for p : PreId do
    if g_start_rx[p] & !g_delivered[p] & !g_counted[p] then
      assert rx_state = RxAssembling & rx_pre = p
        "received frame neither delivered, counted nor held";
    end;
    if !g_damaged[p] & !g_cut[p] then
      assert g_delivered[p] "good preemptable frame not delivered";
    end;
  end;
  for e : ExpId do
    if !g_exp_lost[e] & !g_exp_bad[e] then
      assert g_exp_delivered[e] "good express frame not delivered";
    end;
    if g_exp_bad[e] & !g_exp_lost[e] then
      assert g_exp_counted[e] "corrupted express frame not counted";
    end;
  end;
end;

-- =============================================================================
-- Properties
-- =============================================================================

liveness "receiver returns to idle while frames remain"
  rx_state = RxIdle | tx_next_pre = NumPre;

cover "frame held open at the end of traffic"
  tx_next_pre = NumPre & !tx_active & link_len = 0 & rx_state = RxAssembling;

cover "frame with a lost start left uncounted"
  tx_next_pre = NumPre & !tx_active & link_len = 0 &
  exists p : PreId do g_damaged[p] & !g_start_rx[p] & !g_counted[p] & !g_delivered[p] endexists;

cover "fragment count wrapped in one frame"
  exists p : PreId do g_delivered[p] endexists & MaxFrag > CountMod &
  exists i : LinkIdx do i < link_len & link[i].kind = MsgCont & link[i].fragcnt = 0 endexists;
