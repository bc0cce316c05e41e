-- =============================================================================
-- gy_tcp_seq.m : send, ACK and retransmit protocol of one session
-- =============================================================================

-- ---- Sizes ------------------------------------------------------------------

const
  SEQ_MOD                   : 16;     -- sequence numbers modulo 16
  ISS                       : 13;     -- the stream crosses the wrap
  WORD_BYTES                : 2;      -- retransmit RAM word
  RING_BYTES                : 4;      -- retransmit ring of the session
  MAX_SEGMENT               : 2;      -- longest order and retransmission
  STREAM_BYTES              : 6;      -- bytes committed in one run
  PEER_BUFFER               : 4;      -- venue receive buffer
  CWND_INITIAL              : 2;
  CWND_LOSS                 : 1;      -- cwnd after a timeout
  DATA_SLOTS                : 2;      -- segments in flight to the venue
  ACK_SLOTS                 : 2;      -- ACKs in flight to the engine

  -- The ring term of the send limit. With true the term is the whole ring
  -- and the model is expected to fail "ring holds every unacknowledged
  -- byte". With false the term is RING_BYTES - WORD_BYTES and it must pass.
  RING_LIMIT_FULL           : false;

  -- The grant check of a staged retransmission. With false only
  -- [SND.UNA, SND.NXT) is checked and the model is expected to fail the send
  -- window assertion. With true the send limit is checked as well.
  GRANT_CHECKS_LIMIT        : true;

  -- The zero-window probe. With true it is sent whenever SND.WND is zero and
  -- the stream is not finished. With false it is sent only while bytes are
  -- unacknowledged and the model is expected to deadlock.
  PROBE_WITHOUT_OUTSTANDING : true;

  RING_LIMIT                : RING_LIMIT_FULL ? RING_BYTES
                                              : RING_BYTES - WORD_BYTES;
  JUNK                      : SEQ_MOD;

-- ---- Types ------------------------------------------------------------------

type
  seq_t       : 0 .. SEQ_MOD - 1;
  distance_t  : 0 .. SEQ_MOD - 1;
  byte_t      : 0 .. SEQ_MOD;                  -- JUNK is SEQ_MOD
  slot_t      : 0 .. RING_BYTES - 1;
  span_t      : 0 .. RING_BYTES;
  length_t    : 1 .. MAX_SEGMENT;
  cwnd_t      : 1 .. RING_BYTES;
  window_t    : 0 .. PEER_BUFFER;
  room_t      : -SEQ_MOD .. SEQ_MOD;
  key_t       : 0 .. 32767;

  segment_t : record
    probe : boolean;
    seq   : seq_t;
    len   : length_t;
    data  : array [0 .. MAX_SEGMENT - 1] of byte_t;
  end;

  ack_t : record
    ack : seq_t;
    wnd : window_t;
  end;

-- ---- State ------------------------------------------------------------------

var
  -- engine session (gy_session)
  snd_una      : seq_t;
  snd_nxt      : seq_t;
  snd_wnd      : window_t;
  cwnd         : cwnd_t;
  recovering   : boolean;
  recover      : seq_t;                        -- defined while recovering
  rtx_nxt      : seq_t;                        -- defined while recovering

  -- speculative frame on the wire (gy_txspec)
  order_busy   : boolean;
  order_seq    : seq_t;
  order_len    : length_t;

  -- retransmit ring and staging buffer (gy_rtx)
  ring         : array [slot_t] of byte_t;     -- defined where unacknowledged
  staged       : boolean;
  staged_seg   : segment_t;

  -- channels
  data_count   : 0 .. DATA_SLOTS;
  data_slot    : array [0 .. DATA_SLOTS - 1] of segment_t;
  ack_count    : 0 .. ACK_SLOTS;
  ack_slot     : array [0 .. ACK_SLOTS - 1] of ack_t;

  -- venue receiver
  rcv_nxt      : seq_t;
  rcv_buffered : window_t;

-- ---- Arithmetic -------------------------------------------------------------

function Dist(a : seq_t; b : seq_t) : distance_t;
begin
  return (b - a + SEQ_MOD) % SEQ_MOD;
end;

-- b - a in -SEQ_MOD/2 .. SEQ_MOD/2 - 1
function Signed(a : seq_t; b : seq_t) : room_t;
var d : distance_t;
begin
  d := Dist(a, b);
  return d >= SEQ_MOD / 2 ? d - SEQ_MOD : d;
end;

function Add(a : seq_t; n : room_t) : seq_t;
begin
  return (a + n + SEQ_MOD) % SEQ_MOD;
end;

function Min(a : room_t; b : room_t) : room_t;
begin
  return a < b ? a : b;
end;

function Slot(p : seq_t) : slot_t;
begin
  return p % RING_BYTES;
end;

-- every byte carries its own sequence number as data
function ByteValue(p : seq_t) : byte_t;
begin
  return p;
end;

function Span() : span_t;
begin
  return Dist(snd_una, snd_nxt);
end;

function Committed() : 0 .. STREAM_BYTES;
begin
  return Dist(ISS, snd_nxt);
end;

function SendWindow() : room_t;
begin
  return Min(cwnd, snd_wnd);
end;

function SendLimit() : room_t;
begin
  return Min(SendWindow(), RING_LIMIT);
end;

-- ---- Channels ---------------------------------------------------------------

-- Both channels are multisets kept sorted, so that equal contents give equal
-- states.

function SegmentKey(s : segment_t) : key_t;
var k : key_t;
begin
  if s.probe then
    return 0;
  end;
  k := s.seq * (MAX_SEGMENT + 1) + s.len;
  for i : 0 .. MAX_SEGMENT - 1 do
    if i < s.len then
      k := k * (SEQ_MOD + 1) + s.data[i];
    else
      k := k * (SEQ_MOD + 1);
    end;
  end;
  return k + 1;
end;

function AckKey(a : ack_t) : key_t;
begin
  return a.ack * (PEER_BUFFER + 1) + a.wnd;
end;

procedure DataPush(s : segment_t);
var i : 0 .. DATA_SLOTS;
begin
  -- a full channel loses the segment
  if data_count < DATA_SLOTS then
    i := data_count;
    while i > 0 & SegmentKey(data_slot[i - 1]) > SegmentKey(s) do
      data_slot[i] := data_slot[i - 1];
      i := i - 1;
    end;
    data_slot[i] := s;
    data_count := data_count + 1;
  end;
end;

procedure DataRemove(i : 0 .. DATA_SLOTS - 1);
begin
  for j : 0 .. DATA_SLOTS - 2 do
    if j >= i & j + 1 < data_count then
      data_slot[j] := data_slot[j + 1];
    end;
  end;
  data_count := data_count - 1;
  undefine data_slot[data_count];
end;

procedure AckPush(a : ack_t);
var i : 0 .. ACK_SLOTS;
begin
  if ack_count < ACK_SLOTS then
    i := ack_count;
    while i > 0 & AckKey(ack_slot[i - 1]) > AckKey(a) do
      ack_slot[i] := ack_slot[i - 1];
      i := i - 1;
    end;
    ack_slot[i] := a;
    ack_count := ack_count + 1;
  end;
end;

procedure AckRemove(i : 0 .. ACK_SLOTS - 1);
begin
  for j : 0 .. ACK_SLOTS - 2 do
    if j >= i & j + 1 < ack_count then
      ack_slot[j] := ack_slot[j + 1];
    end;
  end;
  ack_count := ack_count - 1;
  undefine ack_slot[ack_count];
end;

-- ---- Retransmit ring --------------------------------------------------------

-- Slots that hold no unacknowledged byte are left undefined.
procedure RingClearFree();
begin
  for j : slot_t do
    if (j - Slot(snd_una) + RING_BYTES) % RING_BYTES >= Span() then
      undefine ring[j];
    end;
  end;
end;

-- Commit append. The tail word is written whole and without a byte mask. Its
-- lanes above the last new byte carry whatever the tail flops held (JUNK).
procedure RingAppend(first : seq_t; len : length_t);
var last : seq_t;
begin
  for i : 0 .. MAX_SEGMENT - 1 do
    if i < len then
      ring[Slot(Add(first, i))] := ByteValue(Add(first, i));
    end;
  end;
  last := Add(first, len - 1);
  for lane : 0 .. WORD_BYTES - 1 do
    if lane > last % WORD_BYTES then
      ring[Slot(Add(last, lane - last % WORD_BYTES))] := JUNK;
    end;
  end;
end;

-- ---- Send checks ------------------------------------------------------------

-- A segment leaves at the commit of an order or at the grant of a
-- retransmission.
procedure SegmentLeaves(s : segment_t);
begin
  assert Dist(snd_una, s.seq) + s.len <= SendWindow()
    "segment leaves outside [SND.UNA, SND.UNA + min(cwnd, SND.WND))";
  DataPush(s);
end;

-- ---- Venue receiver ---------------------------------------------------------

procedure PeerAck();
var a : ack_t;
begin
  a.ack := rcv_nxt;
  a.wnd := PEER_BUFFER - rcv_buffered;
  AckPush(a);
end;

-- ---- Engine rules -----------------------------------------------------------

ruleset len : length_t do
  rule "arm order"
    !order_busy & !recovering
    & Committed() + len <= STREAM_BYTES
    & Span() + len <= SendLimit()
  ==>
  begin
    order_busy := true;
    order_seq  := snd_nxt;
    order_len  := len;
  end;
endruleset;

-- The go-deadline check of gy_txspec. Dynamic fields were read at the start
-- character, so SND.NXT must not have moved since.
rule "go"
  order_busy
==>
var s : segment_t;
begin
  assert order_seq = snd_nxt "SND.NXT moved under a frame on the wire";
  if Span() + order_len <= SendLimit() then
    s.probe := false;
    s.seq   := order_seq;
    s.len   := order_len;
    for i : 0 .. MAX_SEGMENT - 1 do
      if i < order_len then
        s.data[i] := ByteValue(Add(order_seq, i));
      end;
    end;
    RingAppend(order_seq, order_len);
    snd_nxt := Add(snd_nxt, order_len);
    RingClearFree();
    cover "unacknowledged bytes reach the ring limit" Span() = RING_LIMIT;
    SegmentLeaves(s);
  else
    cover "go check aborts the order" true;
  end;
  order_busy := false;
  undefine order_seq;
  undefine order_len;
end;

rule "strategy aborts"
  order_busy
==>
begin
  order_busy := false;
  undefine order_seq;
  undefine order_len;
end;

rule "retransmission timeout"
  Span() > 0
==>
begin
  cover "timeout during a speculative send" order_busy;
  cwnd       := CWND_LOSS;
  recovering := true;
  recover    := snd_nxt;
  rtx_nxt    := snd_una;
end;

rule "stage retransmission"
  !staged & recovering
  & Dist(snd_una, rtx_nxt) < Span()
  & SendWindow() - Dist(snd_una, rtx_nxt) > 0
==>
var len : room_t;
begin
  len := Min(Min(MAX_SEGMENT, Span() - Dist(snd_una, rtx_nxt)),
             SendWindow() - Dist(snd_una, rtx_nxt));
  staged := true;
  staged_seg.probe := false;
  staged_seg.seq   := rtx_nxt;
  staged_seg.len   := len;
  for i : 0 .. MAX_SEGMENT - 1 do
    if i < len then
      staged_seg.data[i] := ring[Slot(Add(rtx_nxt, i))];
    end;
  end;
  rtx_nxt := Add(rtx_nxt, len);
end;

rule "grant retransmission"
  staged & !order_busy
==>
var fits : boolean;
begin
  fits := Dist(snd_una, staged_seg.seq) + staged_seg.len <= Span();
  if GRANT_CHECKS_LIMIT then
    fits := fits
      & Dist(snd_una, staged_seg.seq) + staged_seg.len <= SendWindow();
  end;
  if fits then
    SegmentLeaves(staged_seg);
  else
    -- discard and restage from the current SND.UNA
    cover "staged retransmission discarded" true;
    if recovering then
      rtx_nxt := snd_una;
    end;
  end;
  staged := false;
  undefine staged_seg;
end;

rule "zero window probe"
  snd_wnd = 0 & !order_busy
  & (Span() > 0 | (PROBE_WITHOUT_OUTSTANDING & Committed() < STREAM_BYTES))
==>
var s : segment_t;
begin
  s.probe := true;
  DataPush(s);
end;

ruleset i : 0 .. ACK_SLOTS - 1 do
  rule "engine takes ACK"
    i < ack_count
  ==>
  var a     : ack_t;
      acked : distance_t;
  begin
    a := ack_slot[i];
    AckRemove(i);
    acked := Dist(snd_una, a.ack);
    if acked <= Span() then
      if acked > 0 then
        if recovering then
          if Dist(snd_una, recover) <= acked then
            recovering := false;
            undefine recover;
            undefine rtx_nxt;
          elsif Dist(snd_una, rtx_nxt) < acked then
            rtx_nxt := a.ack;
          end;
        end;
        snd_una := a.ack;
        cwnd    := Min(cwnd + acked, RING_BYTES);
        RingClearFree();
      end;
      snd_wnd := a.wnd;
    elsif Signed(snd_una, a.ack) < 0 then
      cover "old ACK ignored" true;
    else
      error "ACK above SND.NXT";
    end;
  end;
endruleset;

-- ---- Venue rules ------------------------------------------------------------

ruleset i : 0 .. DATA_SLOTS - 1 do
  rule "venue takes segment"
    i < data_count
  ==>
  var s      : segment_t;
      offset : room_t;
      ends   : room_t;
  begin
    s := data_slot[i];
    DataRemove(i);
    if !s.probe then
      offset := Signed(rcv_nxt, s.seq);
      ends   := offset + s.len;
      if ends > Dist(rcv_nxt, snd_nxt) then
        error "segment carries bytes the engine never committed";
      end;
      if ends > PEER_BUFFER - rcv_buffered then
        error "segment beyond the venue receive window";
      end;
      if offset <= 0 & ends > 0 then
        -- in order, or overlapping bytes already delivered
        for j : 0 .. MAX_SEGMENT - 1 do
          if j >= -offset & j < s.len then
            if s.data[j] != ByteValue(Add(s.seq, j)) then
              error "venue receives wrong data";
            end;
          end;
        end;
        cover "overlap trimmed by the venue" offset < 0;
        rcv_nxt      := Add(rcv_nxt, ends);
        rcv_buffered := rcv_buffered + ends;
      end;
    end;
    PeerAck();
  end;
endruleset;

rule "venue application reads"
  rcv_buffered > 0
==>
begin
  rcv_buffered := 0;
  PeerAck();
end;

-- ---- Channel faults ---------------------------------------------------------

ruleset i : 0 .. DATA_SLOTS - 1 do
  rule "lose segment"
    i < data_count
  ==>
  begin
    DataRemove(i);
  end;

  rule "duplicate segment"
    i < data_count & data_count < DATA_SLOTS
  ==>
  begin
    DataPush(data_slot[i]);
  end;
endruleset;

ruleset i : 0 .. ACK_SLOTS - 1 do
  rule "lose ACK"
    i < ack_count
  ==>
  begin
    AckRemove(i);
  end;

  rule "duplicate ACK"
    i < ack_count & ack_count < ACK_SLOTS
  ==>
  begin
    AckPush(ack_slot[i]);
  end;
endruleset;

-- The finished state is the one state allowed to have no other move.
rule "idle with every byte acknowledged"
  Committed() = STREAM_BYTES & Span() = 0 & rcv_nxt = snd_nxt & !order_busy
==>
begin
end;

-- ---- Start ------------------------------------------------------------------

startstate "established"
begin
  snd_una      := ISS;
  snd_nxt      := ISS;
  snd_wnd      := PEER_BUFFER;
  cwnd         := CWND_INITIAL;
  recovering   := false;
  undefine recover;
  undefine rtx_nxt;
  order_busy   := false;
  undefine order_seq;
  undefine order_len;
  undefine ring;
  staged       := false;
  undefine staged_seg;
  data_count   := 0;
  undefine data_slot;
  ack_count    := 0;
  undefine ack_slot;
  rcv_nxt      := ISS;
  rcv_buffered := 0;
end;

-- ---- Properties -------------------------------------------------------------

invariant "ring holds every unacknowledged byte"
  forall i : 0 .. RING_BYTES - 1 do
    i < Span() -> ring[Slot(Add(snd_una, i))] = ByteValue(Add(snd_una, i))
  end;

invariant "unacknowledged bytes fit the ring limit"
  Span() <= RING_LIMIT;

invariant "venue lies in [SND.UNA, SND.NXT]"
  Dist(snd_una, rcv_nxt) <= Span();

liveness "stream delivered and acknowledged"
  Committed() = STREAM_BYTES & Span() = 0 & rcv_nxt = snd_nxt & !order_busy;

cover "window closed" snd_wnd = 0;
cover "sequence wrapped" Dist(ISS, snd_una) >= SEQ_MOD - ISS;
