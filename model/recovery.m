-- =============================================================================
-- recovery.m: sequence recovery pipeline against its sequential reference
-- =============================================================================

const
  SeqMod     : 8;
  HistLen    : 4;
  Timeout    : 2;
  OtherSeqs  : 2;

type
  Stream   : 0..1;
  Seq      : 0..SeqMod-1;
  Delta    : -(SeqMod/2)..(SeqMod/2)-1;
  HistIdx  : 0..HistLen-1;
  Age      : 0..Timeout;
  Input    : 0..SeqMod+OtherSeqs;

  RecState : record
    latest : Seq;
    hist   : array[HistIdx] of boolean;
  end;

  Class    : enum { ClsReset, ClsInOrder, ClsAhead, ClsLate, ClsDuplicate, ClsRogue };

var
  -- ===========================================================================
  -- Pipeline
  -- ===========================================================================

  ram       : array[Stream] of RecState;
  age       : array[Stream] of Age;

  s1_valid  : boolean;
  s1_stream : Stream;
  s1_seq    : Seq;

  s2_valid  : boolean;
  s2_stream : Stream;
  s2_seq    : Seq;
  s2_rdata  : RecState;

  s3_valid  : boolean;
  s3_stream : Stream;
  s3_state  : RecState;

  wb_valid  : boolean;
  wb_stream : Stream;
  wb_state  : RecState;

  -- ===========================================================================
  -- Sequential reference
  -- ===========================================================================

  ref       : array[Stream] of RecState;
  ref_age   : array[Stream] of Age;
  accepted  : array[Stream] of array[Seq] of boolean;

-- =============================================================================
-- Recovery algorithm
-- =============================================================================

function SeqDelta(seq : Seq; latest : Seq) : Delta;
var d : 0..SeqMod-1;
begin
  d := (seq + SeqMod - latest) % SeqMod;
  if d >= SeqMod / 2 then return d - SeqMod; else return d; end;
end;

function Accepts(cls : Class) : boolean;
begin
  return cls = ClsReset | cls = ClsInOrder | cls = ClsAhead | cls = ClsLate;
end;

-- The state is not read once the stream has timed out, because the RAM holds
-- no defined entry for a stream that never took a frame.
procedure Judge(var st : RecState; expired : boolean; seq : Seq; var cls : Class);
var d : Delta;
begin
  if expired then
    st.latest := seq;
    for i : HistIdx do st.hist[i] := (i = 0); end;
    cls := ClsReset;
    return;
  end;

  d := SeqDelta(seq, st.latest);

  if d >= HistLen | d <= -HistLen then
    cls := ClsRogue;
  elsif d <= 0 then
    if st.hist[-d] then
      cls := ClsDuplicate;
    else
      st.hist[-d] := true;
      cls := ClsLate;
    end;
  else
    for i := HistLen-1 to 0 by -1 do
      if i >= d then st.hist[i] := st.hist[i - d]; else st.hist[i] := false; end;
    end;
    st.hist[0] := true;
    st.latest := seq;
    if d = 1 then cls := ClsInOrder; else cls := ClsAhead; end;
  end;
end;

-- An accepted frame restarts the timer before the tick of its own cycle counts
function NextAge(a : Age; accept : boolean; tick : boolean) : Age;
var n : Age;
begin
  if accept then n := 0; else n := a; end;
  if tick & n < Timeout then n := n + 1; end;
  return n;
end;

-- =============================================================================
-- Reference and exclusivity check
-- =============================================================================

-- Sequences up to half the number space ahead of the latest are future ones,
-- so their marks are cleared whenever the latest moves on.
procedure MarkAccepted(s : Stream; seq : Seq; cls : Class);
begin
  if cls = ClsReset then
    for q : Seq do accepted[s][q] := false; end;
  end;
  assert !accepted[s][seq] "sequence accepted twice while in the history";
  accepted[s][seq] := true;
  if cls != ClsLate then
    for k := 1 to SeqMod/2 do accepted[s][(seq + k) % SeqMod] := false; end;
  end;
end;

procedure Reference(s : Stream; seq : Seq; var cls : Class);
var st : RecState;
begin
  st := ref[s];
  Judge(st, ref_age[s] >= Timeout, seq, cls);
  ref[s] := st;
end;

-- =============================================================================
-- Reset
-- =============================================================================

startstate
begin
  undefine ram;
  undefine ref;
  for s : Stream do
    age[s] := Timeout;
    ref_age[s] := Timeout;
    for q : Seq do accepted[s][q] := false; end;
  end;
  s1_valid := false; undefine s1_stream; undefine s1_seq;
  s2_valid := false; undefine s2_stream; undefine s2_seq; undefine s2_rdata;
  s3_valid := false; undefine s3_stream; undefine s3_state;
  wb_valid := false; undefine wb_stream; undefine wb_state;
end;

-- =============================================================================
-- One core cycle
-- =============================================================================

-- Input 0 is an idle cycle. Stream 0 takes every sequence number, stream 1
-- only the first OtherSeqs, which is enough to expose a wrong stream compare.
ruleset input : Input; tick : boolean do
  rule "cycle"
    true
  ==>
  var base     : RecState;
      cls      : Class;
      ref_cls  : Class;
      accept   : boolean;
      n2_rdata : RecState;
      n3_state : RecState;
  begin
    -- Stage 2: forward and judge
    accept := false;
    undefine n3_state;
    if s2_valid then
      if s3_valid & s3_stream = s2_stream then
        base := s3_state;
      elsif wb_valid & wb_stream = s2_stream then
        base := wb_state;
      else
        base := s2_rdata;
      end;
      Judge(base, age[s2_stream] >= Timeout, s2_seq, cls);
      n3_state := base;

      Reference(s2_stream, s2_seq, ref_cls);
      assert cls = ref_cls "decision differs from the sequential reference";
      accept := Accepts(cls);
      if accept then MarkAccepted(s2_stream, s2_seq, cls); end;
    end;

    -- Timer ages, pipeline and reference
    for s : Stream do
      age[s] := NextAge(age[s], accept & s = s2_stream, tick);
      ref_age[s] := NextAge(ref_age[s], accept & s = s2_stream, tick);
    end;

    -- Stage 1: read. The RAM returns X when the entry is written in the same
    -- cycle. Data that the stage-3 bypass will replace is left undefined too.
    undefine n2_rdata;
    if s1_valid & !(s3_valid & s3_stream = s1_stream) & !(s2_valid & s2_stream = s1_stream) then
      n2_rdata := ram[s1_stream];
    end;

    -- Stage 3: write back
    if s3_valid then
      ram[s3_stream] := s3_state;
    end;

    -- Register stages. The write-back copy is kept only for a frame that will
    -- need it next cycle, which keeps dead values out of the state space.
    wb_valid := s3_valid & s1_valid & s1_stream = s3_stream & !(s2_valid & s2_stream = s1_stream);
    if wb_valid then
      wb_stream := s3_stream; wb_state := s3_state;
    else
      undefine wb_stream; undefine wb_state;
    end;

    s3_valid := s2_valid;
    if s2_valid then
      s3_stream := s2_stream; s3_state := n3_state;
    else
      undefine s3_stream; undefine s3_state;
    end;

    s2_valid := s1_valid;
    if s1_valid then
      s2_stream := s1_stream; s2_seq := s1_seq; s2_rdata := n2_rdata;
    else
      undefine s2_stream; undefine s2_seq; undefine s2_rdata;
    end;

    s1_valid := input != 0;
    if input = 0 then
      undefine s1_stream; undefine s1_seq;
    elsif input <= SeqMod then
      s1_stream := 0; s1_seq := input - 1;
    else
      s1_stream := 1; s1_seq := input - SeqMod - 1;
    end;
  end;
end;
