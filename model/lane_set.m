-- Lane-set handshake, message level

const
  LANES: 2;
  TAG_MOD: 4;           -- request tags, absolute
  DEPTH: 2;             -- rows in flight per direction
  MAX_FAULTS: 1;        -- lane failures, one direction or both
  MAX_REPAIRS: 1;       -- failed lanes that come back, without commits
  MAX_MANUAL: 1;        -- manual commits, both ends together

  -- Two models in one file. With COMMITS true a run has one manual commit,
  -- from a hot or a cold spare, and no lane failure. With COMMITS false a
  -- run starts with a hot spare and has one failure and one repair, and no
  -- commit. model/run.sh checks both. A model with both did not finish
  -- its liveness check within five minutes.
  COMMITS: true;
  KEYS: 9;              -- 3 to the power LANES

  -- End 0 has the master bit set, so that its automatic requests beat those
  -- of end 1 whatever their tags
  MASTER_AT_0: false;

  -- Without commits, start instead as after lane 1 was dropped from a set of
  -- two: lane 1 is a hot spare that is down at both ends and the committed
  -- size is 2, so the lane rejoins once it is up. Only lane 0 fails then, in
  -- both directions. Checked as its own run, because the failure model with
  -- this start as well did not finish within five minutes.
  REJOIN: false;

  -- Start with a hot spare, allow one manual commit and then one lane
  -- failure, with no repair, so that a failure meets a commit's request.
  -- Checked as its own run with COMMITS false.
  FAIL_IN_COMMIT: false;

  -- LSET rows go on every active and hot lane. Set it false for the variant
  -- in which they go on active lanes only, which fails its liveness check.
  LSET_ON_HOT: true;

  -- Link resets of either end. The far end takes the link-reset flag from
  -- its INIT words before any lane is up again, and its lane set then
  -- returns to the reset table and forgets the far end's last request. Set
  -- FAR_RESET_FORGETS false for the variant in which it keeps its lane set,
  -- which fails its invariant. A lane that failed before the reset is sound
  -- again when the lanes reinitialize, and no lane fails after it.
  MAX_RESETS: 0;
  FAR_RESET_FORGETS: true;

  -- Without commits and with one link reset, let the one failure come only
  -- after the reset, in both directions and on lane 0 while it is not yet
  -- up, as a lane that stays dead through the reset. It is a failure once the
  -- start bound of its end has passed. Checked as its own run, without
  -- repairs and with one row in flight, because larger ones did not finish
  -- within five minutes.
  DEAD_AT_START: false;

type
  Lane: 0..LANES-1;
  Peer: 0..1;
  Tag: 0..TAG_MOD-1;
  Index: 0..DEPTH-1;
  Count: 0..DEPTH;
  Size: 0..LANES;

  -- Off lanes behave as cold spares here, both are powered down
  Role: enum {Active, Hot, Cold};
  Table: array [Lane] of Role;
  LaneMap: array [Lane] of boolean;

  RowKind: enum {Request, Accept, Refuse, Align};

  -- Steps of a manual commit
  JobStep: enum {JobNone, JobWarmRequest, JobWarming, JobFinalDue, JobFinal};

  Row: record
    kind: RowKind;
    tag: Tag;
    table: Table;
    auto: boolean;
    warm: boolean;
    map: LaneMap;
  end;

  Side: record
    -- committed state
    table: Table;
    size: Size;
    tx_map: LaneMap;
    rx_map: LaneMap;
    powered: LaneMap;
    up: LaneMap;
    desk: LaneMap;        -- up and deskewed at this end

    -- lane set in force, named by the tag of its request, whether it is a
    -- warm-up table, and whether the far end's ALIGN rows name the same set
    set_tag: Tag;
    set_warm: boolean;
    synced: boolean;

    -- the own automatic request won a collision for the same table and is
    -- already committed, and it is repeated until the far end accepts it
    confirm: boolean;

    -- own request, tag is the current or last one sent
    pending: boolean;
    tag: Tag;
    request: Table;
    auto: boolean;
    warm: boolean;

    -- manual commit in progress and its warm-up lanes, which were cold
    job: JobStep;
    job_table: Table;
    warm_map: LaneMap;
    restore_due: boolean;

    -- last request from the far end and its answer
    seen: boolean;
    far_tag: Tag;
    far_accepted: boolean;
    answer_due: boolean;

    -- automatic request of the far end held for a joining lane, and whether
    -- the bound of the hold has passed
    held: boolean;
    hold_tag: Tag;
    hold_over: boolean;

    -- lanes not up since the last link reset of either end, which are not
    -- failures until the start bound passes
    fresh: LaneMap;
  end;

var
  side: array [Peer] of Side;

  -- chan[e] carries rows from end e to the other end
  chan: array [Peer] of array [Index] of Row;
  count: array [Peer] of Count;

  -- broken[e][l] is the direction from end e on lane l
  broken: array [Peer] of LaneMap;

  faults: 0..MAX_FAULTS;
  repairs: 0..MAX_REPAIRS;
  manual: 0..MAX_MANUAL;
  calm: boolean;
  cold_start: boolean;
  joints: boolean;      -- two automatic requests were both accepted
  early: boolean;       -- a winner committed its own automatic request at once
  early_manual: boolean; -- the same, over a manual request of the far end
  replaced: boolean;    -- a failure request took the place of a commit's request

  -- link resets, the flag of each end not yet taken by the far end, and
  -- what the far end had in progress when it took one
  resets: 0..MAX_RESETS;
  flag: array [Peer] of boolean;
  reset_met_pending: boolean;
  reset_met_unsynced: boolean;
  reset_met_job: boolean;
  start_bound: boolean;  -- a start bound passed with an active lane not up

-- Helpers

function far(e: Peer): Peer;
begin
  return 1 - e;
end;

function active_count(t: Table): Size;
var
  n: Size;
begin
  n := 0;
  for l: Lane do
    if t[l] = Active then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- The roles word as a number, highest lane first, as the RTL compares it
function table_key(t: Table): 0..KEYS-1;
var
  key: 0..KEYS-1;
begin
  key := 0;
  for l: Lane do
    key := key * 3;
    switch t[LANES - 1 - l]
      case Hot:
        key := key + 1;
      case Cold:
        key := key + 2;
    endswitch;
  endfor;
  return key;
end;

function same_table(a: Table; b: Table): boolean;
begin
  for l: Lane do
    if a[l] != b[l] then
      return false;
    endif;
  endfor;
  return true;
end;

-- Up and deskewed at end e
function ready(e: Peer; l: Lane): boolean;
begin
  return side[e].up[l] & side[e].desk[l];
end;

-- An active lane that has been up since the last link reset, or since the
-- start bound passed, is down
function down(e: Peer; l: Lane): boolean;
begin
  return side[e].table[l] = Active & !side[e].up[l] & !side[e].fresh[l];
end;

function has_down(e: Peer): boolean;
begin
  return exists l: Lane do down(e, l) endexists;
end;

procedure end_hold(e: Peer);
begin
  side[e].held := false;
  side[e].hold_over := false;
  undefine side[e].hold_tag;
end;

function healthy(l: Lane): boolean;
begin
  return !broken[0][l] & !broken[1][l];
end;

-- LSET rows are sent and decoded on these lanes
function carries_lset(r: Role): boolean;
begin
  if LSET_ON_HOT then
    return r = Active | r = Hot;
  else
    return r = Active;
  endif;
end;

-- A row crosses if one copy can. The loss rule covers a copy lost later.
function reaches(e: Peer; kind: RowKind): boolean;
var
  f: Peer;
begin
  f := far(e);
  for l: Lane do
    if side[e].up[l] & ready(f, l) & !broken[e][l] then
      if kind = Align then
        return true;
      elsif carries_lset(side[e].table[l]) & carries_lset(side[f].table[l]) then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- Channel

procedure push(e: Peer; row: Row);
begin
  if reaches(e, row.kind) then
    chan[e][count[e]] := row;
    count[e] := count[e] + 1;
  endif;
end;

procedure drop_row(e: Peer; at: Index);
begin
  for i: Index do
    if i >= at & i + 1 < count[e] then
      chan[e][i] := chan[e][i + 1];
    endif;
  endfor;
  count[e] := count[e] - 1;
  undefine chan[e][count[e]];
end;

procedure send_request(e: Peer);
var
  row: Row;
begin
  undefine row;
  row.kind := Request;
  row.tag := side[e].tag;
  row.table := side[e].request;
  row.auto := side[e].auto;
  row.warm := side[e].warm;
  push(e, row);
end;

procedure send_answer(e: Peer);
var
  row: Row;
begin
  undefine row;
  if side[e].far_accepted then
    row.kind := Accept;
  else
    row.kind := Refuse;
  endif;
  row.tag := side[e].far_tag;
  push(e, row);
end;

-- A copy of the ALIGN row just queued adds nothing
function repeats_align(e: Peer): boolean;
var
  last: Row;
begin
  if count[e] = 0 then
    return false;
  endif;
  last := chan[e][count[e] - 1];
  if last.kind != Align | last.tag != side[e].set_tag then
    return false;
  endif;
  for l: Lane do
    if last.map[l] != (side[e].table[l] = Active) then
      return false;
    endif;
  endfor;
  return true;
end;

procedure send_align(e: Peer);
var
  row: Row;
begin
  undefine row;
  row.kind := Align;
  row.map := side[e].tx_map;
  row.tag := side[e].set_tag;
  push(e, row);
end;

-- Table changes

procedure commit(e: Peer; t: Table; auto: boolean; warm: boolean; tag: Tag);
begin
  side[e].table := t;
  side[e].set_tag := tag;
  side[e].set_warm := warm;
  side[e].synced := false;
  end_hold(e);
  if !auto & !warm then
    side[e].size := active_count(t);
  endif;

  -- Power every active and hot lane at once
  for l: Lane do
    if t[l] != Cold then
      side[e].powered[l] := true;
    endif;
  endfor;
end;

procedure end_job(e: Peer; restore: boolean);
begin
  side[e].job := JobNone;
  undefine side[e].job_table;
  if restore & exists l: Lane do side[e].warm_map[l] endexists then
    side[e].restore_due := true;
  else
    undefine side[e].warm_map;
  endif;
end;

-- The own request ends, answered or beaten in a collision
procedure clear_request(e: Peer; accepted: boolean);
begin
  if !side[e].auto then
    if side[e].job = JobWarmRequest & side[e].warm & accepted then
      side[e].job := JobWarming;
    elsif side[e].job = JobWarmRequest then
      end_job(e, false);
    elsif side[e].job = JobFinal then
      end_job(e, !accepted);
    endif;
  endif;
  side[e].pending := false;
  side[e].confirm := false;
  undefine side[e].request;
  undefine side[e].auto;
  undefine side[e].warm;
end;

procedure start_request(e: Peer; t: Table; auto: boolean; warm: boolean);
begin
  -- A new tag differs from the tag of the set in force
  side[e].pending := true;
  side[e].confirm := false;
  side[e].tag := (side[e].tag + 1) % TAG_MOD;
  if side[e].tag = side[e].set_tag then
    side[e].tag := (side[e].tag + 1) % TAG_MOD;
  endif;
  side[e].request := t;
  side[e].auto := auto;
  side[e].warm := warm;
end;

procedure record_answer(e: Peer; tag: Tag; accepted: boolean);
begin
  side[e].seen := true;
  side[e].far_tag := tag;
  side[e].far_accepted := accepted;
  side[e].answer_due := true;
end;

-- The lane set after a link reset of either end: the table of the reset
-- LANE_CFG under tag 0, no request and nothing known of the far end
procedure reset_lane_set(e: Peer);
begin
  for l: Lane do
    side[e].table[l] := Active;
    side[e].tx_map[l] := true;
    side[e].powered[l] := true;
    side[e].fresh[l] := true;
  endfor;
  side[e].size := LANES;
  side[e].set_tag := 0;
  side[e].set_warm := false;
  side[e].synced := true;
  side[e].pending := false;
  side[e].confirm := false;
  side[e].tag := 0;
  undefine side[e].request;
  undefine side[e].auto;
  undefine side[e].warm;
  side[e].job := JobNone;
  undefine side[e].job_table;
  undefine side[e].warm_map;
  side[e].restore_due := false;
  side[e].seen := false;
  undefine side[e].far_tag;
  undefine side[e].far_accepted;
  side[e].answer_due := false;
  end_hold(e);
end;

-- Start

procedure power_on(second: Role);
begin
  undefine side;
  undefine chan;
  for e: Peer do
    side[e].table[0] := Active;
    side[e].table[1] := second;
    side[e].size := active_count(side[e].table);
    for l: Lane do
      side[e].tx_map[l] := side[e].table[l] = Active;
      side[e].rx_map[l] := side[e].table[l] = Active;
      side[e].powered[l] := true;
      side[e].up[l] := true;
      side[e].desk[l] := true;
      side[e].fresh[l] := false;
      broken[e][l] := false;
    endfor;
    side[e].set_tag := 0;
    side[e].set_warm := false;
    side[e].synced := true;
    side[e].pending := false;
    side[e].confirm := false;
    side[e].job := JobNone;
    side[e].restore_due := false;
    side[e].tag := 0;
    side[e].seen := false;
    side[e].answer_due := false;
    end_hold(e);
    count[e] := 0;
    flag[e] := false;
  endfor;
  resets := 0;
  reset_met_pending := false;
  reset_met_unsynced := false;
  reset_met_job := false;
  start_bound := false;
  faults := 0;
  repairs := 0;
  manual := 0;
  calm := false;
  joints := false;
  early := false;
  early_manual := false;
  replaced := false;
end;

procedure rejoin_start();
begin
  power_on(Hot);
  for e: Peer do
    side[e].size := 2;
    side[e].up[1] := false;
    side[e].desk[1] := false;
  endfor;
end;

startstate "lane 0 active, lane 1 hot spare"
begin
  if REJOIN & !COMMITS then
    rejoin_start();
  else
    power_on(Hot);
  endif;
  cold_start := false;
end;

-- Without commits this is the first start again
startstate "lane 0 active, lane 1 cold spare"
begin
  if COMMITS then
    power_on(Cold);
    cold_start := true;
    for e: Peer do
      side[e].powered[1] := false;
      side[e].up[1] := false;
      side[e].desk[1] := false;
    endfor;
  elsif REJOIN then
    rejoin_start();
    cold_start := false;
  else
    power_on(Hot);
    cold_start := false;
  endif;
end;

-- Requests

ruleset e: Peer; first: Role; second: Role do
  -- Lanes that are cold in force and powered in the table warm up first as
  -- hot spares. A lane outside them that the table makes active must be up.
  rule "manual commit"
    (COMMITS | FAIL_IN_COMMIT) & manual < MAX_MANUAL & faults = 0 & repairs = 0
    & !side[e].pending & side[e].synced & side[e].job = JobNone & !side[e].restore_due
    & !(side[e].held & !side[e].hold_over)
    & (first = Active | second = Active) & first != Cold
    & (first != side[e].table[0] | second != side[e].table[1])
  ==>
  var
    t: Table;
    w: Table;
    warm: LaneMap;
    any_warm: boolean;
    lanes_ok: boolean;
  begin
    t[0] := first;
    t[1] := second;
    w := side[e].table;
    any_warm := false;
    lanes_ok := true;
    for l: Lane do
      warm[l] := side[e].table[l] = Cold & t[l] != Cold;
      if warm[l] then
        w[l] := Hot;
        any_warm := true;
      elsif t[l] = Active & !ready(e, l) then
        lanes_ok := false;
      endif;
    endfor;
    manual := manual + 1;
    if lanes_ok then
      side[e].job_table := t;
      side[e].warm_map := warm;
      if any_warm then
        side[e].job := JobWarmRequest;
        start_request(e, w, false, true);
      else
        side[e].job := JobFinal;
        start_request(e, t, false, false);
      endif;
    endif;
  end;
endruleset;

ruleset e: Peer do
  rule "warm-up lanes up"
    side[e].job = JobWarming & side[e].synced
    & forall l: Lane do !side[e].warm_map[l] | ready(e, l) endforall
  ==>
  begin
    side[e].job := JobFinalDue;
  end;

  -- The bound of the warm-up may pass at any moment
  rule "warm-up times out"
    side[e].job = JobWarming
  ==>
  begin
    end_job(e, true);
  end;

  rule "send the committed table"
    side[e].job = JobFinalDue & !side[e].pending & side[e].synced
    & !exists l: Lane do side[e].table[l] = Active & !ready(e, l) endexists
  ==>
  begin
    side[e].job := JobFinal;
    start_request(e, side[e].job_table, false, false);
  end;

  -- Put the lanes of a failed warm-up back, by an automatic request
  rule "automatic request to restore"
    side[e].restore_due & !side[e].pending & side[e].synced
    & !exists l: Lane do side[e].table[l] = Active & !side[e].up[l] endexists
  ==>
  var
    t: Table;
  begin
    t := side[e].table;
    for l: Lane do
      if side[e].warm_map[l] then
        t[l] := Cold;
      endif;
    endfor;
    side[e].restore_due := false;
    undefine side[e].warm_map;
    if active_count(t) > 0 & !same_table(t, side[e].table) then
      start_request(e, t, true, false);
    endif;
  end;
endruleset;

ruleset e: Peer do
  -- Replace a failed active lane with the lowest hot spare that is up, or
  -- drop it. Either way the failed lane becomes a hot spare. A pending
  -- manual request gives way, and its commit is refused.
  rule "automatic request on an active lane down"
    (!side[e].pending | !side[e].auto) & side[e].synced & has_down(e)
  ==>
  var
    t: Table;
    done: boolean;
  begin
    t := side[e].table;
    done := false;
    for l: Lane do
      if !done & down(e, l) then
        t[l] := Hot;
        done := true;
      endif;
    endfor;
    done := false;
    for l: Lane do
      if !done & side[e].table[l] = Hot & ready(e, l) then
        t[l] := Active;
        done := true;
      endif;
    endfor;

    -- A request that leaves no active lane is not sent
    if active_count(t) > 0 then
      if side[e].pending then
        replaced := true;
        clear_request(e, false);
      endif;
      start_request(e, t, true, false);
    endif;
  end;

  rule "automatic request to rejoin"
    !side[e].pending & side[e].synced & side[e].job = JobNone & !side[e].restore_due
    & !side[e].set_warm & active_count(side[e].table) < side[e].size
    & exists l: Lane do side[e].table[l] = Hot & ready(e, l) endexists
  ==>
  var
    t: Table;
    done: boolean;
  begin
    t := side[e].table;
    done := false;
    for l: Lane do
      if !done & t[l] = Hot & ready(e, l) then
        t[l] := Active;
        done := true;
      endif;
    endfor;
    start_request(e, t, true, false);
  end;

  -- The first send and every repeat
  rule "send request"
    side[e].pending & count[e] < DEPTH
  ==>
  begin
    send_request(e);
  end;

  rule "send answer"
    side[e].answer_due & count[e] < DEPTH
  ==>
  begin
    send_answer(e);
    side[e].answer_due := false;
  end;

  -- Periodic ALIGN rows, and the switch of the transmitter to the table
  rule "send align"
    count[e] < DEPTH & !repeats_align(e)
  ==>
  begin
    for l: Lane do
      side[e].tx_map[l] := side[e].table[l] = Active;
    endfor;
    send_align(e);
  end;
endruleset;

-- Receiving

procedure receive_request(f: Peer; row: Row);
var
  e: Peer;
  far_wins: boolean;
  joint: boolean;
  far_master: boolean;
  own_master: boolean;
  mine: 0..KEYS-1;
  theirs: 0..KEYS-1;
  accept: boolean;
  adds: boolean;
  removes: boolean;
  over: boolean;
begin
  e := far(f);

  -- Repeated tag, same answer
  if side[f].seen & row.tag = side[f].far_tag then
    side[f].answer_due := true;
    return;
  endif;

  -- Collision, automatic first, then the master, then the lower table and
  -- the lower tag. Two automatic requests with equal master bits, one table
  -- and one tag are both accepted.
  joint := false;
  if side[f].pending then
    mine := table_key(side[f].request);
    theirs := table_key(row.table);
    far_master := MASTER_AT_0 & e = 0;
    own_master := MASTER_AT_0 & f = 0;
    joint := row.auto & side[f].auto & theirs = mine & row.tag = side[f].tag
      & far_master = own_master;
    far_wins := (row.auto & !side[f].auto)
      | (row.auto = side[f].auto & far_master != own_master & far_master)
      | (row.auto = side[f].auto & far_master = own_master
         & (theirs < mine | (theirs = mine & row.tag < side[f].tag) | joint));
    if joint then
      joints := true;
    endif;
    if !far_wins then
      record_answer(f, row.tag, false);

      -- A win over a manual request, or over an automatic request for the
      -- same table, that takes an active lane out commits at once, because
      -- the far end accepts the winning request when it arrives. The request
      -- stays pending, and is repeated, until that accept.
      if side[f].auto & (!row.auto | theirs = mine) & !side[f].confirm
         & exists l: Lane do
             side[f].table[l] = Active & side[f].request[l] != Active
           endexists then
        early := true;
        if !row.auto then
          early_manual := true;
        endif;
        commit(f, side[f].request, true, false, side[f].tag);
        side[f].confirm := true;
      endif;
      return;
    endif;
    clear_request(f, false);
  endif;

  -- An automatic request that removes no active lane and adds one not yet
  -- deskewed here is held, and its next copy is judged again. A failure at
  -- this end, or the bound of the hold, ends the wait. Two joint requests
  -- are both accepted at once, because the far end accepts this end's too.
  adds := false;
  removes := false;
  for l: Lane do
    if row.table[l] = Active & side[f].table[l] != Active & !ready(f, l) then
      adds := true;
    endif;
    if side[f].table[l] = Active & row.table[l] != Active then
      removes := true;
    endif;
  endfor;
  over := side[f].held & side[f].hold_over & side[f].hold_tag = row.tag;
  if row.auto & adds & !removes & !has_down(f) & !over & !joint then
    if !side[f].held | side[f].hold_tag != row.tag then
      side[f].held := true;
      side[f].hold_tag := row.tag;
      side[f].hold_over := false;
    endif;
    return;
  endif;
  if row.auto & !removes & !has_down(f) & !over & !joint then
    for l: Lane do
      assert !(row.table[l] = Active & side[f].table[l] != Active) | ready(f, l)
        "automatic request accepted before its joining lane is deskewed";
    endfor;
  endif;
  end_hold(f);

  -- Every lane to be received on must be up and deskewed, unless automatic
  accept := true;
  if !row.auto then
    for l: Lane do
      if row.table[l] = Active & !ready(f, l) then
        accept := false;
      endif;
    endfor;
  endif;
  record_answer(f, row.tag, accept);
  if accept then
    commit(f, row.table, row.auto, row.warm, row.tag);
  endif;
end;

procedure receive_answer(e: Peer; row: Row);
begin
  -- A request committed at once ends only with its accept. A refusal was
  -- decided against an older request of the far end, which answers every
  -- copy of that tag alike, so the request goes again under a new tag and
  -- is committed again when it is accepted.
  if side[e].pending & side[e].confirm & row.kind = Refuse & row.tag = side[e].tag then
    start_request(e, side[e].request, side[e].auto, side[e].warm);
    return;
  endif;
  if side[e].pending & row.tag = side[e].tag then
    if row.kind = Accept & !side[e].confirm then
      commit(e, side[e].request, side[e].auto, side[e].warm, side[e].tag);
    endif;
    clear_request(e, row.kind = Accept);
  endif;
end;

ruleset e: Peer do
  rule "receive row"
    count[e] > 0
  ==>
  var
    f: Peer;
    row: Row;
  begin
    f := far(e);
    row := chan[e][0];
    drop_row(e, 0);
    switch row.kind
      case Align:
        for l: Lane do
          assert !row.map[l] | side[f].powered[l] "ALIGN map names a lane the receiver has powered down";
        endfor;
        side[f].rx_map := row.map;
        side[f].synced := row.tag = side[f].set_tag;
      case Request:
        receive_request(f, row);
      case Accept, Refuse:
        receive_answer(f, row);
    endswitch;
  end;
endruleset;

-- Lanes

ruleset e: Peer; l: Lane do
  -- Only once the far end's ALIGN rows name the committed set
  rule "power lane down"
    side[e].powered[l] & side[e].table[l] = Cold
    & !side[e].tx_map[l] & !side[e].rx_map[l] & side[e].synced
  ==>
  begin
    side[e].powered[l] := false;
    side[e].up[l] := false;
    side[e].desk[l] := false;
  end;

  -- Loss of lock, or the far end gone quiet
  rule "lane disconnect"
    side[e].up[l] & (broken[far(e)][l] | !side[far(e)].up[l])
  ==>
  begin
    side[e].up[l] := false;
    side[e].desk[l] := false;
  end;

  -- The far end's ALIGN pairs deskew the lane, at either end first
  rule "lane deskewed"
    side[e].up[l] & !side[e].desk[l]
  ==>
  begin
    side[e].desk[l] := true;
  end;
endruleset;

ruleset e: Peer do
  -- The bound of a hold may pass at any moment
  rule "hold bound passes"
    side[e].held & !side[e].hold_over
  ==>
  begin
    side[e].hold_over := true;
  end;
endruleset;

ruleset e: Peer do
  -- The start bound runs from the first lane up at an end after a link reset
  -- and may pass at any moment after it. Only the dead-start model lets it
  -- pass, because in the others every lane is sound after the reset and
  -- comes up within the bound.
  rule "start bound passes"
    DEAD_AT_START
    & (exists l: Lane do side[e].fresh[l] endexists)
    & (exists l: Lane do side[e].up[l] endexists)
  ==>
  begin
    if exists l: Lane do side[e].fresh[l] & side[e].table[l] = Active & !side[e].up[l]
       endexists then
      start_bound := true;
    endif;
    for l: Lane do
      side[e].fresh[l] := false;
    endfor;
  end;
endruleset;

ruleset l: Lane do
  rule "lane initialized"
    !side[0].up[l] & !side[1].up[l]
    & side[0].powered[l] & side[1].powered[l] & healthy(l) & !flag[0] & !flag[1]
  ==>
  begin
    side[0].up[l] := true;
    side[1].up[l] := true;
    side[0].fresh[l] := false;
    side[1].fresh[l] := false;
  end;
endruleset;

ruleset e: Peer do
  -- The end's lanes go down at once. Rows in flight to it are lost, and rows
  -- it sent before can still arrive.
  rule "link reset"
    !calm & resets < MAX_RESETS
  ==>
  begin
    resets := resets + 1;
    reset_lane_set(e);
    for l: Lane do
      side[e].rx_map[l] := true;
      side[e].up[l] := false;
      side[e].desk[l] := false;
    endfor;
    flag[e] := true;
    undefine chan[far(e)];
    count[far(e)] := 0;
    for l: Lane do
      broken[0][l] := false;
      broken[1][l] := false;
    endfor;
  end;

  -- The far end's flag arrives while no lane of this end is up. Rows of the
  -- far end still in flight are lost with the lanes.
  rule "far end's link reset seen"
    flag[far(e)] & !exists l: Lane do side[e].up[l] endexists
  ==>
  begin
    flag[far(e)] := false;
    if side[e].pending then
      reset_met_pending := true;
    endif;
    if !side[e].synced then
      reset_met_unsynced := true;
    endif;
    if side[e].job != JobNone then
      reset_met_job := true;
    endif;
    if FAR_RESET_FORGETS then
      reset_lane_set(e);
    endif;
    undefine chan[far(e)];
    count[far(e)] := 0;
  end;
endruleset;

-- Faults

-- A lane fails only while another one can carry LSET rows. Losing every
-- lane is a link reset, outside this model.
-- Some other lane is sound and stays active or hot
function spare_path(l: Lane): boolean;
begin
  return exists k: Lane do
    k != l & healthy(k)
    & side[0].table[k] != Cold & side[1].table[k] != Cold
    & (!side[0].pending | side[0].request[k] != Cold)
    & (!side[1].pending | side[1].request[k] != Cold)
  endexists;
end;

ruleset e: Peer; l: Lane do
  rule "lane fails in one direction"
    !COMMITS & !REJOIN & !calm & faults < MAX_FAULTS & healthy(l) & spare_path(l) & resets = 0
    & !DEAD_AT_START
  ==>
  begin
    broken[e][l] := true;
    faults := faults + 1;
  end;
endruleset;

ruleset l: Lane do
  rule "lane fails in both directions"
    !COMMITS & !calm & faults < MAX_FAULTS & healthy(l) & spare_path(l) & (!REJOIN | l = 0)
    & ((!DEAD_AT_START & resets = 0)
       | (DEAD_AT_START & resets = 1 & l = 0 & side[0].fresh[l] & side[1].fresh[l]
          & !side[0].up[l] & !side[1].up[l]))
  ==>
  begin
    broken[0][l] := true;
    broken[1][l] := true;
    faults := faults + 1;
  end;

  rule "lane repaired"
    !COMMITS & !calm & repairs < MAX_REPAIRS & !healthy(l)
  ==>
  begin
    broken[0][l] := false;
    broken[1][l] := false;
    repairs := repairs + 1;
  end;
endruleset;

ruleset e: Peer; i: Index do
  rule "lose row"
    !calm & i < count[e]
  ==>
  begin
    drop_row(e, i);
  end;
endruleset;

rule "faults stop"
  !calm
==>
begin
  calm := true;
end;

-- Properties

-- Data goes out only on lanes that both ends keep powered
-- An end out of its own link reset sends on every lane, none of them up,
-- until the far end has taken its flag
invariant "data lanes powered at both ends"
  forall e: Peer do forall l: Lane do
    !side[e].tx_map[l] | (side[e].powered[l] & side[far(e)].powered[l]) | flag[e]
  endforall endforall;

invariant "receive map within powered lanes"
  forall e: Peer do forall l: Lane do
    !side[e].rx_map[l] | side[e].powered[l]
  endforall endforall;

-- A failure request that replaced a commit's request the far end had already
-- accepted leaves the far end with the committed size of that commit, so the
-- sizes are compared only in runs without such a replacement
invariant "tables agree when no request is pending"
  side[0].pending | side[1].pending | flag[0] | flag[1]
  | (same_table(side[0].table, side[1].table) & (side[0].size = side[1].size | replaced));

function settled(): boolean;
begin
  if side[0].pending | side[1].pending | !side[0].synced | !side[1].synced then
    return false;
  endif;
  if side[0].job != JobNone | side[1].job != JobNone
     | side[0].restore_due | side[1].restore_due then
    return false;
  endif;
  if !same_table(side[0].table, side[1].table) then
    return false;
  endif;
  for e: Peer do
    for l: Lane do
      if side[e].tx_map[l] != (side[e].table[l] = Active) then
        return false;
      endif;
      if side[far(e)].rx_map[l] != side[e].tx_map[l] then
        return false;
      endif;
      if side[e].table[l] = Active & !ready(e, l) then
        return false;
      endif;
    endfor;
  endfor;
  return true;
end;

liveness "requests answered and lanes settled once faults stop"
  calm & settled();

-- Covers of commits
-- Only a commit makes a cold lane warm, so these follow a cold start
cover "cold spare promoted by one commit"
  settled() & cold_start & side[0].table[1] = Active & side[1].table[1] = Active;

cover "warm-up refused and the lane back to cold"
  settled() & cold_start & manual = 1 & side[0].table[1] = Cold & !side[0].powered[1]
  & !side[1].powered[1];

cover "lane powered down after a switch"
  exists e: Peer do exists l: Lane do
    !side[e].powered[l] & side[far(e)].powered[l]
  endexists endexists;
-- End of the covers of commits

-- Covers of failures
cover "two automatic requests meet"
  side[0].pending & side[1].pending & side[0].auto & side[1].auto;


cover "failed lane back as a hot spare after a repair"
  repairs = 1 & settled() & side[0].table[0] = Hot & side[0].up[0] & side[1].up[0];

cover "spare takes over after lane 0 fails"
  broken[0][0] & broken[1][0] & settled()
  & side[0].table[0] = Hot & side[0].table[1] = Active;
-- End of the covers of failures

-- Covers of joint
cover "two automatic requests both accepted"
  joints & settled();
-- End of the covers of joint

-- Covers of early
-- A winner that commits at once needs two automatic requests for one table
-- with different master bits or tags
cover "collision winner commits its automatic request at once"
  early & settled();
-- End of the covers of early

-- Covers of failcommit
cover "failure request takes the place of a commit's request"
  replaced & settled();

cover "failure request beats a manual request and commits at once"
  early_manual & settled();
-- End of the covers of failcommit

-- Covers of farreset
cover "far end's link reset meets a request of this end"
  reset_met_pending & settled();

cover "far end's link reset meets a switch waiting for its ALIGN rows"
  reset_met_unsynced & settled();
-- End of the covers of farreset

-- Covers of deadstart
cover "lane not up at the start bound and the lanes settled"
  start_bound & broken[0][0] & broken[1][0] & settled() & side[0].table[0] = Hot;
-- End of the covers of deadstart

-- Covers of farresetjob
cover "far end's link reset meets a commit"
  reset_met_job & settled();
-- End of the covers of farresetjob

-- Covers of rejoin
cover "automatic request held for a joining lane"
  exists e: Peer do side[e].held & !side[e].hold_over endexists;

cover "lane 1 rejoins"
  settled() & side[0].table[0] = Active & side[0].table[1] = Active;

cover "held request accepted after the bound"
  exists e: Peer do side[e].held & side[e].hold_over endexists;

cover "held request and a failure at the holding end"
  exists e: Peer do side[e].held & has_down(e) endexists;
-- End of the covers of rejoin
