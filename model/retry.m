-- Retry protocol, message level

const
  WINDOW: 2;            -- retry slots and unacknowledged frames
  SEQ_MOD: 8;           -- sequence number modulus
  RECOVERY_MOD: 4;      -- recovery number, 4 bits in the link
  PAYLOAD_MOD: 16;      -- payload ids, wider than SEQ_MOD to catch aliasing
  DEPTH: 2;             -- messages in flight per direction
  MAX_RESETS: 1;

  -- Rotate sequence, payload and recovery numbers to a canonical base after
  -- every rule. The protocol only compares differences, so the reduction is
  -- exact. Set it false to read traces with absolute numbers.
  NORMALIZE: true;

type
  Seq: 0..SEQ_MOD-1;
  Span: 0..SEQ_MOD-1;
  Slot: 0..WINDOW-1;
  Recovery: 0..RECOVERY_MOD-1;
  Payload: 0..PAYLOAD_MOD-1;
  Index: 0..DEPTH-1;
  Count: 0..DEPTH;

  -- Bad has a readable header, Garbled has not
  FrameKind: enum {Good, Bad, Garbled};
  ControlKind: enum {Ack, Nack};

  Frame: record
    kind: FrameKind;
    seq: Seq;
    payload: Payload;
    open: boolean;
  end;

  Control: record
    kind: ControlKind;
    seq: Seq;
    recovery: Recovery;
  end;

  RetrySlot: record
    valid: boolean;
    seq: Seq;
    payload: Payload;
  end;

var
  -- transmitter
  tx_oldest: Seq;
  tx_next: Seq;
  tx_send: Seq;
  tx_open: boolean;
  tx_last_recovery: Recovery;
  tx_payload: Payload;
  tx_slot: array [Slot] of RetrySlot;

  -- receiver
  rx_expected: Seq;
  rx_recovering: boolean;
  rx_recovery: Recovery;
  rx_ack_due: boolean;
  rx_payload: Payload;

  -- channels
  fwd: array [Index] of Frame;
  fwd_count: Count;
  rev: array [Index] of Control;
  rev_count: Count;

  -- environment
  calm: boolean;
  resets: 0..MAX_RESETS;

-- Modular helpers

function distance(origin: Seq; target: Seq): Span;
begin
  return (target - origin + SEQ_MOD) % SEQ_MOD;
end;

function inc_seq(s: Seq): Seq;
begin
  return (s + 1) % SEQ_MOD;
end;

function in_window(s: Seq): boolean;
begin
  return distance(tx_oldest, s) <= distance(tx_oldest, tx_next);
end;

function is_duplicate(s: Seq): boolean;
begin
  return distance(s, rx_expected) >= 1 & distance(s, rx_expected) <= WINDOW;
end;

-- Canonical form

procedure normalize();
var
  seq_base: Seq;
  payload_base: Payload;
  recovery_base: Recovery;
  rotated: array [Slot] of RetrySlot;
begin
  if NORMALIZE then
    seq_base := tx_oldest;
    payload_base := rx_payload;
    recovery_base := rx_recovery;

    -- Shift sequence numbers
    tx_oldest := 0;
    tx_next := distance(seq_base, tx_next);
    tx_send := distance(seq_base, tx_send);
    rx_expected := distance(seq_base, rx_expected);
    for i: Index do
      if i < fwd_count & fwd[i].kind != Garbled then
        fwd[i].seq := distance(seq_base, fwd[i].seq);
      endif;
      if i < rev_count then
        rev[i].seq := distance(seq_base, rev[i].seq);
      endif;
    endfor;

    -- Rotate retry slots with them
    for j: Slot do
      rotated[j] := tx_slot[(j + seq_base) % WINDOW];
      if rotated[j].valid then
        rotated[j].seq := distance(seq_base, rotated[j].seq);
        rotated[j].payload := (rotated[j].payload - payload_base + PAYLOAD_MOD) % PAYLOAD_MOD;
      endif;
    endfor;
    tx_slot := rotated;

    -- Shift payload ids
    rx_payload := 0;
    tx_payload := (tx_payload - payload_base + PAYLOAD_MOD) % PAYLOAD_MOD;
    for i: Index do
      if i < fwd_count & fwd[i].kind = Good then
        fwd[i].payload := (fwd[i].payload - payload_base + PAYLOAD_MOD) % PAYLOAD_MOD;
      endif;
    endfor;

    -- Shift recovery numbers
    rx_recovery := 0;
    tx_last_recovery := (tx_last_recovery - recovery_base + RECOVERY_MOD) % RECOVERY_MOD;
    for i: Index do
      if i < rev_count & rev[i].kind = Nack then
        rev[i].recovery := (rev[i].recovery - recovery_base + RECOVERY_MOD) % RECOVERY_MOD;
      endif;
    endfor;
  endif;
end;

-- Channel queues

procedure push_frame(kind: FrameKind; seq: Seq; payload: Payload);
begin
  fwd[fwd_count].kind := kind;
  fwd[fwd_count].seq := seq;
  fwd[fwd_count].payload := payload;
  fwd[fwd_count].open := true;
  fwd_count := fwd_count + 1;
end;

procedure drop_frame(at: Index);
begin
  for i: Index do
    if i >= at & i + 1 < fwd_count then
      fwd[i] := fwd[i + 1];
    endif;
  endfor;
  fwd_count := fwd_count - 1;
  undefine fwd[fwd_count];
end;

procedure push_control(kind: ControlKind; seq: Seq; recovery: Recovery);
begin
  rev[rev_count].kind := kind;
  rev[rev_count].seq := seq;
  if kind = Nack then
    rev[rev_count].recovery := recovery;
  endif;
  rev_count := rev_count + 1;
end;

procedure drop_control(at: Index);
begin
  for i: Index do
    if i >= at & i + 1 < rev_count then
      rev[i] := rev[i + 1];
    endif;
  endfor;
  rev_count := rev_count - 1;
  undefine rev[rev_count];
end;

-- Link reset

procedure link_reset();
begin
  tx_oldest := 0;
  tx_next := 0;
  tx_send := 0;
  tx_open := false;
  tx_last_recovery := 0;
  for j: Slot do
    tx_slot[j].valid := false;
    undefine tx_slot[j].seq;
    undefine tx_slot[j].payload;
  endfor;

  rx_expected := 0;
  rx_recovering := false;
  rx_recovery := 0;
  rx_ack_due := false;

  -- Frames still in the window are lost, so the receiver's next payload is
  -- the first one the transmitter has not taken yet.
  rx_payload := tx_payload;

  fwd_count := 0;
  undefine fwd;
  rev_count := 0;
  undefine rev;
end;

startstate "power on"
begin
  tx_payload := 0;
  link_reset();
  calm := false;
  resets := 0;
end;

-- Transmitter

procedure release_to(s: Seq);
var
  acked: Span;
begin
  acked := distance(tx_oldest, s);

  -- Move the replay pointer past frames that are now acknowledged
  if distance(tx_oldest, tx_send) < acked then
    tx_send := s;
  endif;

  while tx_oldest != s do
    tx_slot[tx_oldest % WINDOW].valid := false;
    undefine tx_slot[tx_oldest % WINDOW].seq;
    undefine tx_slot[tx_oldest % WINDOW].payload;
    tx_oldest := inc_seq(tx_oldest);
  endwhile;
end;

procedure abandon_frame();
begin
  -- The receiver sees a cut frame as ending at the next SOF
  if tx_open & fwd_count > 0 then
    if fwd[fwd_count - 1].open then
      fwd[fwd_count - 1].open := false;
      if fwd[fwd_count - 1].kind = Good then
        fwd[fwd_count - 1].kind := Bad;
        undefine fwd[fwd_count - 1].payload;
      endif;
    endif;
  endif;
  tx_open := false;
end;

rule "send new frame"
  !tx_open & fwd_count < DEPTH & tx_send = tx_next
  & distance(tx_oldest, tx_next) < WINDOW
==>
begin
  assert !tx_slot[tx_next % WINDOW].valid "new frame overwrites an unacknowledged retry slot";
  tx_slot[tx_next % WINDOW].valid := true;
  tx_slot[tx_next % WINDOW].seq := tx_next;
  tx_slot[tx_next % WINDOW].payload := tx_payload;
  push_frame(Good, tx_next, tx_payload);
  tx_payload := (tx_payload + 1) % PAYLOAD_MOD;
  tx_next := inc_seq(tx_next);
  tx_send := tx_next;
  tx_open := true;
  normalize();
end;

rule "replay frame"
  !tx_open & fwd_count < DEPTH & tx_send != tx_next
==>
begin
  assert tx_slot[tx_send % WINDOW].valid "replay reads a released retry slot";
  assert tx_slot[tx_send % WINDOW].seq = tx_send "replay reads a slot of another frame";
  push_frame(Good, tx_send, tx_slot[tx_send % WINDOW].payload);
  tx_send := inc_seq(tx_send);
  tx_open := true;
  normalize();
end;

rule "finish frame"
  tx_open
==>
begin
  if fwd_count > 0 then
    fwd[fwd_count - 1].open := false;
  endif;
  tx_open := false;
  normalize();
end;

rule "ack timeout"
  !tx_open & tx_oldest != tx_next
==>
begin
  tx_send := tx_oldest;
  normalize();
end;

rule "receive ack or nack"
  rev_count > 0
==>
var
  kind: ControlKind;
  seq: Seq;
  recovery: Recovery;
  fresh: boolean;
begin
  kind := rev[0].kind;
  seq := rev[0].seq;
  if kind = Ack then
    assert in_window(seq) "ACK outside the transmitter window";
    drop_control(0);
    release_to(seq);
  else
    recovery := rev[0].recovery;
    drop_control(0);
    fresh := recovery != tx_last_recovery;
    tx_last_recovery := recovery;
    if fresh & in_window(seq) then
      release_to(seq);
      abandon_frame();
      tx_send := seq;
    endif;
  endif;
  normalize();
end;

-- Receiver

procedure start_recovery();
begin
  rx_recovering := true;
  rx_recovery := (rx_recovery + 1) % RECOVERY_MOD;
end;

procedure deliver(payload: Payload);
begin
  assert payload = rx_payload "frame delivered out of order, twice or skipped";
  rx_payload := (rx_payload + 1) % PAYLOAD_MOD;
  rx_expected := inc_seq(rx_expected);
  rx_recovering := false;
  rx_ack_due := true;
end;

rule "receive frame"
  fwd_count > 0 & !fwd[0].open
==>
var
  kind: FrameKind;
  seq: Seq;
  payload: Payload;
begin
  kind := fwd[0].kind;
  if kind != Garbled then
    seq := fwd[0].seq;
  endif;
  if kind = Good then
    payload := fwd[0].payload;
  endif;
  drop_frame(0);

  if kind = Good & seq = rx_expected then
    deliver(payload);
  elsif rx_recovering then
    -- Only the awaited frame arriving damaged restarts recovery
    if kind = Bad & seq = rx_expected then
      start_recovery();
    endif;
  elsif kind = Good & is_duplicate(seq) then
    rx_ack_due := true;
  else
    start_recovery();
  endif;
  normalize();
end;

rule "send ack"
  rx_ack_due & rev_count < DEPTH
==>
begin
  push_control(Ack, rx_expected, 0);
  rx_ack_due := false;
  normalize();
end;

-- The first NACK and its repeats alike
rule "send nack"
  rx_recovering & rev_count < DEPTH
==>
begin
  push_control(Nack, rx_expected, rx_recovery);
  normalize();
end;

rule "recovery timeout"
  rx_recovering
==>
begin
  start_recovery();
  normalize();
end;

-- Faults

ruleset i: Index do
  rule "lose frame"
    !calm & i < fwd_count
  ==>
  begin
    drop_frame(i);
    normalize();
  end;

  rule "damage frame"
    !calm & i < fwd_count & fwd[i].kind = Good
  ==>
  begin
    fwd[i].kind := Bad;
    undefine fwd[i].payload;
    normalize();
  end;

  rule "garble frame header"
    !calm & i < fwd_count & fwd[i].kind != Garbled
  ==>
  begin
    fwd[i].kind := Garbled;
    undefine fwd[i].seq;
    undefine fwd[i].payload;
    normalize();
  end;

  rule "lose ack or nack"
    !calm & i < rev_count
  ==>
  begin
    drop_control(i);
    normalize();
  end;
endruleset;

rule "link reset"
  !calm & resets < MAX_RESETS
==>
begin
  link_reset();
  resets := resets + 1;
  normalize();
end;

rule "faults stop"
  !calm
==>
begin
  calm := true;
end;

-- Properties

invariant "window within retry buffer"
  distance(tx_oldest, tx_next) <= WINDOW;

invariant "replay pointer inside window"
  in_window(tx_send);

invariant "receiver within window of transmitter"
  in_window(rx_expected);

-- The transmitter drops such a NACK, but it never occurs
invariant "fresh nack inside window"
  rev_count = 0 | rev[0].kind = Ack | rev[0].recovery = tx_last_recovery
  | in_window(rev[0].seq);

liveness "every frame acknowledged once faults stop"
  calm & tx_oldest = tx_next & fwd_count = 0 & !rx_recovering;

-- Reachability of the cases the specification names
cover "stale nack dropped"
  rev_count > 0 & rev[0].kind = Nack & rev[0].recovery = tx_last_recovery;

cover "window full"
  distance(tx_oldest, tx_next) = WINDOW;

cover "recovery number wrapped onto last received"
  rx_recovering & tx_last_recovery = rx_recovery & rev_count = 0;
