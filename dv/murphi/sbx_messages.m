-- =============================================================================
-- sbx_messages.m : message protocol of the socket budget exchange
-- =============================================================================
--
-- The coordinator serves two members, each over its own ordered lossy channel
-- in each direction. The coordinator's own member, which talks to it without the link, is
-- not modelled apart, because a lossless channel without delay is one of the
-- behaviours of the lossy one. Members are a scalarset, so states that differ
-- only by the numbering of the members are explored once.
--
-- Time:
--   Time is not counted. Report numbers run free and are renumbered so that
--   0 stands for every report whose lease has run out, and 1 to REPORTS for
--   the live ones in sending order. A tick of a member lets its oldest live
--   report run out, which is a lease end at the member if that report set
--   its lease. The coordinator may expire a member only once the newest
--   report that it has received from it has run out at the member, which is
--   the order that its receipt time, 2^LM and A give. A report still on the
--   link never runs out, because D_link is shorter than any lease.
--   A member holds at most REPORTS live reports, so a member message waits
--   for a tick when the window is full. This stands for the spacing of
--   2^(LEASE-4) cycles between member messages (a member never sends 16
--   messages within one lease); bursts of more than REPORTS messages within
--   one lease are left out.
--   A period pass, with its water-fill and grant visits, is one step, and
--   happens once the periodic beats of the last pass have left the link (a
--   period is at least D_link). A member reports once its last report has
--   left the link. A retransmission waits until the earlier copy and its
--   answer have left the link (the timeout exceeds a round trip).
--   The bounded response of invariant 5 needs time and is not modelled.
--   Invariant 6 is the deadlock check; because the bounds below stop
--   epochs and grants, it shows only that ticks and periods go on.
--
-- What the model leaves out:
--   LEASE is one fixed value, so LM always equals it. Writes of SBX_LEASE,
--   SBX_PERIOD, SBX_RETRY, SBX_CAP and SBX_FLOOR are left out: every cap is
--   CAP and every floor F[s] is FLOOR, above F_min so that the floor of a
--   grant differs from the F_min of a first grant.
--   Epochs and grant numbers do not wrap. At most EPOCHS epochs per member
--   and RENEWALS epochs above the first over the whole run are started,
--   and grant numbers stop at GRANTS. A JOIN or REPORT that would start a
--   later epoch leaves the entry ABSENT (counted at K_max, sent nothing),
--   so the runs after it are left out. With EPOCHS 1 the run has one epoch
--   per member and coordinator reset. The wrap of the 4-bit numbers and the
--   wrapping order of epochs are not checked (the later epoch is the
--   larger).
--   A live report that nothing refers to any more runs out at once (see
--   canon), which only renames reports and frees the window earlier.
--   The pipeline, its stalls and forwarding, and the output queue with its
--   replacement of older messages are left out (sbx_pipeline.m covers the
--   pipeline); a grant visit never coincides with a message update.
--   The receive checks and CRC are left out (a dropped beat is a loss).
--   Channels hold DEPTH_UP member messages and DEPTH_DOWN coordinator
--   messages; a send into a full channel is lost, beyond the counted loss.
--   Demand is 1 or CAP per member, chosen at the start, and does not change.
--   The coordinator reads it from the member's latest message. With
--   AVERAGES the average jumps to the ceiling in force or stays (values in
--   between are left out); without it the average stays at F_min, so V
--   never raises K.
--   At most one beat is lost on the way up and one on the way down, over
--   both members. The coordinator is reset at most once (CO_RESETS), each
--   member at most once (MEMBER_RESETS); a member's disable and enable are
--   switched by DISABLES. SBX_BOARD is written at most once lower (to
--   BOARD_LO) and once higher (back to BOARD_HI, its reset value, so a
--   reset never lowers P_in), and not after a coordinator reset.
--   The coordinator is never disabled. Its drain wait ends once every beat
--   that it sent before the reset has left the link; beats that members
--   sent before the reset, or during the wait, are discarded. The reset of
--   the coordinator's own member is a member reset.
--   Powers are whole units with F_min 1, floors 2, caps 4 and K_max 5.
--
-- The run of `make model` has two members, EPOCHS 1, REPORTS 2, DEPTH_UP 2,
-- DEPTH_DOWN 1, CO_RESETS and BOARDS on, and MEMBER_RESETS, DISABLES and
-- AVERAGES off: about 3.9 million states, under two minutes on two threads.
-- Member resets, averages, a second epoch (EPOCHS 2), three live reports
-- and two coordinator messages in flight were checked by hand at one
-- member (MEMBERS 1, REPORTS 3, DEPTH_DOWN 2, EPOCHS 2, MEMBER_RESETS and
-- AVERAGES on): about 3.9 million states, no error. With two members these
-- do not finish within five minutes.
--
-- Reading of the specification: an echo renews only if it is of a live
-- report sent since the last reset or enable, and a RESYNC is taken only
-- with such an echo. The grants of invariant 2 are, per member, the higher
-- of A and O. Invariant 3's floor rule is checked for every member.
--
-- Checked: invariants 1, 2 (both halves, and the per-member bound K[s] >=
-- C_in of the Protocol section), 3, 4 (against every grant applied since
-- the start, across member resets, with the coordinator's reset count as
-- the most significant part of a grant's identity) and 6 (deadlock), and
-- cover properties that a raise is checked and applied, a member's lease
-- runs out, the coordinator's lease timer ends, LOST expires an ACTIVE
-- member, an epoch is taken after a JOIN and a lower P_board is put in
-- force. Invariant 5 (bounded response) needs time and is not modelled.
-- One spec change remains (LOST_REPORTS, in "coordinator receives").

-- ---- Constants ---------------------------------------------------------------

const
  MEMBERS      : 2;
  F_MIN        : 1;
  FLOOR        : 2;
  CAP          : 4;
  K_MAX        : 5;
  BOARD_LO     : 4;
  BOARD_HI     : 6;
  EPOCHS       : 1;
  GRANTS       : 2;
  REPORTS      : 2;
  DEPTH_UP     : 2;
  DEPTH_DOWN   : 1;
  RENEWALS     : 1;
  MEMBER_RESETS: false;
  CO_RESETS    : true;
  DISABLES     : false;
  AVERAGES     : false;
  BOARDS       : true;
  LOST_REPORTS : true;

-- ---- Types -------------------------------------------------------------------

type
  Member  : scalarset(MEMBERS);
  Power   : 0..7;
  Total   : 0..15;
  Epoch   : 0..EPOCHS;
  Seq     : 0..GRANTS;
  Report  : 0..REPORTS;
  Slot    : 0..1;
  Fill    : 0..2;
  Gen     : 0..1;

  Kind    : enum { JOIN, LEAVE, REPORT, ACK, RESYNC, GRANT, ECHO };
  State   : enum { ABSENT, SYNCING, ACTIVE, EXPIRED };

  Message : record
    kind    : Kind;
    number  : Report;
    epoch   : Epoch;
    seq     : Seq;
    grant   : Power;
    floor   : Power;
    average : Power;
    lost    : boolean;
    periodic: boolean;
    gen     : Gen;
  end;

  Channel : record
    fill    : Fill;
    slot    : array [Slot] of Message;
  end;

  MemberSide : record
    enable   : boolean;
    joined   : boolean;
    resynced : boolean;
    epoch    : Epoch;
    expected : Seq;
    applied  : Seq;
    ceiling  : Power;
    floor    : Power;
    average  : Power;
    demand   : Power;
    lost     : boolean;
    sent     : Report;
    lease    : Report;
    since    : 0..REPORTS + 1;
    reset    : boolean;
    -- the last grant ever applied, kept across resets
    seen_ok  : boolean;
    seen_gen : Gen;
    seen_ep  : Epoch;
    seen_seq : Seq;
  end;

  Entry : record
    state    : State;
    epoch    : Epoch;
    seq      : Seq;
    a_ok     : boolean;
    a        : Power;
    af       : Power;
    o_ok     : boolean;
    o        : Power;
    o_seq    : Seq;
    o_floor  : Power;
    d        : Power;
    v        : Power;
    r        : Report;
    k        : Power;
    resync   : boolean;
    hold     : Report;
  end;

-- ---- State -------------------------------------------------------------------

var
  up        : array [Member] of Channel;
  down      : array [Member] of Channel;
  mem       : array [Member] of MemberSide;
  co        : array [Member] of Entry;
  board     : Power;
  p_in      : Power;
  gen       : Gen;
  draining  : boolean;
  holding   : boolean;
  lost_up   : boolean;
  lost_down : boolean;
  lowered   : boolean;
  renewals  : 0..RENEWALS;
  raised    : boolean;

-- ---- Helpers -----------------------------------------------------------------

function max2(a : Power; b : Power) : Power;
begin
  if a > b then return a; else return b; endif;
end;

function min2(a : Power; b : Power) : Power;
begin
  if a < b then return a; else return b; endif;
end;

function sum_k() : Total;
var total : Total;
begin
  total := 0;
  for s : Member do total := total + co[s].k; endfor;
  return total;
end;

function sum_ceiling() : Total;
var total : Total;
begin
  total := 0;
  for s : Member do total := total + mem[s].ceiling; endfor;
  return total;
end;

-- the acknowledged or outstanding grant of each member, without V
function granted_sum() : Total;
var total : Total;
begin
  total := 0;
  for s : Member do
    if co[s].o_ok then
      total := total + max2(co[s].a, co[s].o);
    else
      total := total + co[s].a;
    endif;
  endfor;
  return total;
end;

procedure push(var channel : Channel; message : Message; depth : Fill);
begin
  -- a full channel loses the beat
  if channel.fill < depth then
    channel.slot[channel.fill] := message;
    channel.fill := channel.fill + 1;
  endif;
end;

procedure drop(var channel : Channel; index : Slot);
begin
  for i : Slot do
    if i >= index & i + 1 < channel.fill then
      channel.slot[i] := channel.slot[i + 1];
    endif;
  endfor;
  channel.fill := channel.fill - 1;
  undefine channel.slot[channel.fill];
end;

procedure clear_channel(var channel : Channel);
begin
  channel.fill := 0;
  for i : Slot do undefine channel.slot[i]; endfor;
end;

-- ---- Member messages ---------------------------------------------------------

procedure member_send(s : Member; kind : Kind; epoch : Epoch; seq : Seq);
var message : Message;
begin
  assert mem[s].sent < REPORTS "report window overrun";
  mem[s].sent := mem[s].sent + 1;
  undefine message;
  message.kind    := kind;
  message.number  := mem[s].sent;
  message.epoch   := mem[s].epoch;
  message.average := mem[s].average;
  message.lost    := mem[s].lost;
  if kind = ACK then
    message.epoch := epoch;
    message.seq   := seq;
  endif;
  push(up[s], message, DEPTH_UP);
end;

-- ---- Coordinator messages ----------------------------------------------------

procedure coordinator_send(s : Member; kind : Kind; periodic : boolean);
var message : Message;
begin
  undefine message;
  message.kind   := kind;
  message.number := co[s].r;
  message.epoch  := co[s].epoch;
  message.gen    := gen;
  if kind = GRANT then
    message.periodic := periodic;
    message.seq      := co[s].o_seq;
    message.grant    := co[s].o;
    message.floor    := co[s].o_floor;
  endif;
  push(down[s], message, DEPTH_DOWN);
end;

function floor_bound(s : Member) : Power;
var bound : Power;
begin
  bound := co[s].af;
  if co[s].o_ok then bound := max2(bound, co[s].o_floor); endif;
  return bound;
end;

procedure recount(s : Member);
begin
  switch co[s].state
  case ABSENT, SYNCING:
    co[s].k := K_MAX;
  case ACTIVE:
    co[s].k := max2(co[s].a, co[s].v);
    if co[s].o_ok then co[s].k := max2(co[s].k, co[s].o); endif;
  case EXPIRED:
    if co[s].a_ok then co[s].k := co[s].af; else co[s].k := K_MAX; endif;
  endswitch;

  -- an entry without an epoch keeps no report
  if co[s].state = ABSENT | co[s].state = EXPIRED then
    undefine co[s].v;
    undefine co[s].r;
  endif;
end;

procedure clear_outstanding(s : Member);
begin
  co[s].o_ok := false;
  undefine co[s].o;
  undefine co[s].o_seq;
  undefine co[s].o_floor;
end;

procedure expire(s : Member);
begin
  if co[s].state = EXPIRED then return; endif;
  if co[s].a_ok then co[s].af := floor_bound(s); endif;
  co[s].state := EXPIRED;
  co[s].resync := false;
  undefine co[s].r;
  clear_outstanding(s);
  undefine co[s].a;
  undefine co[s].seq;
  recount(s);
end;

-- the entry of a member whose next epoch is beyond the model's bound
procedure park(s : Member);
begin
  co[s].state  := ABSENT;
  co[s].a_ok   := false;
  undefine co[s].a;
  undefine co[s].af;
  undefine co[s].seq;
  undefine co[s].d;
  clear_outstanding(s);
  co[s].resync := false;
  recount(s);
end;

procedure new_epoch(s : Member; epoch : Epoch);
begin
  co[s].epoch  := epoch;
  co[s].seq    := 0;
  co[s].state  := SYNCING;
  co[s].a_ok   := false;
  undefine co[s].a;
  undefine co[s].af;
  clear_outstanding(s);
  co[s].resync := true;
  recount(s);
  coordinator_send(s, RESYNC, false);
end;

-- a lower SBX_BOARD goes into force once the counted values fit it
procedure settle();
begin
  if board < p_in & sum_k() <= board then
    p_in := board;
    cover true "a lower P_board is put in force";
  endif;
end;

function target(s : Member) : Power;
var best  : Power;
var total : Total;
var d     : Power;
begin
  best := 0;
  for l := 0 to K_MAX do
    total := 0;
    for t : Member do
      if isundefined(co[t].d) then d := 0; else d := co[t].d; endif;
      total := total + min2(CAP, max2(FLOOR, min2(d, l)));
    endfor;
    if total <= board then best := l; endif;
  endfor;
  if isundefined(co[s].d) then d := 0; else d := co[s].d; endif;
  return min2(CAP, max2(FLOOR, min2(d, best)));
end;

procedure clear_entry(s : Member);
begin
  undefine co[s];
  co[s].state  := ABSENT;
  co[s].epoch  := 0;
  co[s].a_ok   := false;
  co[s].o_ok   := false;
  co[s].k      := K_MAX;
  co[s].resync := false;
  co[s].hold   := 0;
end;

-- ---- Time ------------------------------------------------------------------

-- the oldest live report of member s runs out
procedure tick(s : Member);
begin
  mem[s].sent := mem[s].sent - 1;
  if mem[s].lease = 1 then
    mem[s].ceiling := mem[s].floor;
    mem[s].lost := true;
    cover true "a member's lease runs out";
  endif;
  if mem[s].lease > 0 then mem[s].lease := mem[s].lease - 1; endif;
  if mem[s].since > 0 then mem[s].since := mem[s].since - 1; endif;
  if !isundefined(co[s].r) then
    if co[s].r > 0 then co[s].r := co[s].r - 1; endif;
  endif;
  if co[s].hold > 0 then co[s].hold := co[s].hold - 1; endif;
  for i : Slot do
    if i < up[s].fill then
      up[s].slot[i].number := up[s].slot[i].number - 1;
    endif;
    if i < down[s].fill then
      if down[s].slot[i].number > 0 then
        down[s].slot[i].number := down[s].slot[i].number - 1;
      endif;
    endif;
  endfor;
end;


-- A live report that nothing refers to (not on the link, not the member's
-- lease, not the newest report received, not echoed by a beat in flight)
-- runs out at once. It can never be referred to again, so this only
-- renames the reports and frees the member's window earlier.
function unreferenced(s : Member) : boolean;
begin
  return mem[s].sent > 0 & mem[s].lease != 1 &
         (isundefined(co[s].r) | co[s].r != 1) &
         !exists i : Slot do
           (i < up[s].fill & up[s].slot[i].number = 1) |
           (i < down[s].fill & down[s].slot[i].number = 1)
         endexists;
end;

procedure canon();
begin
  for s : Member do
    while unreferenced(s) do tick(s); endwhile;
  endfor;
end;

-- ---- Start -------------------------------------------------------------------

-- each member starts with a low or a high demand
ruleset high_first : boolean; high_second : boolean do
startstate "reset"
var first : boolean;
begin
  first := true;
  for s : Member do
    clear_channel(up[s]);
    clear_channel(down[s]);

    undefine mem[s];
    mem[s].enable   := true;
    mem[s].joined   := false;
    mem[s].resynced := false;
    mem[s].epoch    := 0;
    mem[s].ceiling  := F_MIN;
    mem[s].floor    := F_MIN;
    mem[s].average  := F_MIN;
    if (first & high_first) | (!first & high_second) then
      mem[s].demand := CAP;
    else
      mem[s].demand := 1;
    endif;
    first := false;
    mem[s].lost     := false;
    mem[s].sent     := 0;
    mem[s].lease    := 0;
    mem[s].since    := 0;
    mem[s].reset    := false;
    mem[s].seen_ok  := false;

    clear_entry(s);
  endfor;
  board     := BOARD_HI;
  p_in      := BOARD_HI;
  gen       := 0;
  draining  := false;
  holding   := false;
  lost_up   := false;
  lost_down := false;
  lowered   := false;
  renewals  := 0;
  raised    := false;

  -- both members start enabled, with their first JOIN on the link
  for s : Member do
    mem[s].joined := true;
    member_send(s, JOIN, 0, 0);
  endfor;
  canon();
end;
endruleset;

-- ---- Member rules ------------------------------------------------------------

ruleset s : Member do

  rule "member enable"
    !mem[s].enable & mem[s].sent < REPORTS
  ==>
  begin
    mem[s].enable := true;
    -- an enable forgets the send times of earlier reports
    mem[s].since := mem[s].sent + 1;
    member_send(s, JOIN, 0, 0);
    mem[s].joined := true;
    canon();
  end;

  rule "member disable"
    DISABLES & mem[s].enable & mem[s].sent < REPORTS
  ==>
  begin
    mem[s].enable := false;
    mem[s].ceiling := mem[s].floor;
    mem[s].resynced := false;
    undefine mem[s].expected;
    if mem[s].joined then
      member_send(s, LEAVE, 0, 0);
    endif;
    mem[s].joined := false;
    canon();
  end;

  -- a reset leaves ENABLE clear; the enable rule sets it again
  rule "member reset"
    MEMBER_RESETS & !mem[s].reset
  ==>
  begin
    mem[s].reset    := true;
    mem[s].enable   := false;
    mem[s].joined   := false;
    mem[s].resynced := false;
    mem[s].epoch    := 0;
    undefine mem[s].expected;
    undefine mem[s].applied;
    mem[s].ceiling  := F_MIN;
    mem[s].floor    := F_MIN;
    mem[s].average  := F_MIN;
    mem[s].lost     := false;
    mem[s].lease    := 0;
    mem[s].since    := mem[s].sent + 1;
    canon();
  end;

  -- the report or JOIN of the last period has left the link
  rule "member period"
    mem[s].enable & mem[s].sent < REPORTS &
    !exists i : Slot do
      i < up[s].fill & (up[s].slot[i].kind = REPORT | up[s].slot[i].kind = JOIN)
    endexists
  ==>
  begin
    if mem[s].resynced then
      member_send(s, REPORT, 0, 0);
    else
      member_send(s, JOIN, 0, 0);
    endif;
    canon();
  end;

  -- the long-window average catches up with the ceiling in force
  rule "average moves"
    AVERAGES & mem[s].average != mem[s].ceiling
  ==>
  begin
    mem[s].average := mem[s].ceiling;
    canon();
  end;

  -- the oldest live report of the member runs out
  rule "tick"
    mem[s].sent > 0 &
    !exists i : Slot do i < up[s].fill & up[s].slot[i].number = 1 endexists
  ==>
  begin
    tick(s);
    canon();
  end;

  rule "member receives"
    down[s].fill > 0 & mem[s].sent < REPORTS
  ==>
  var message : Message;
  var take    : boolean;
  var known   : boolean;
  begin
    message := down[s].slot[0];
    drop(down[s], 0);

    if mem[s].enable then
      if message.kind != RESYNC & message.kind != GRANT & message.kind != ECHO then
        error "member message on the coordinator's channel";
      endif;

      -- the echo is of a live report sent since the last reset or enable
      known := message.number >= mem[s].since & message.number > 0;
      take := message.kind = RESYNC & known &
              (message.epoch != mem[s].epoch | !mem[s].resynced);

      -- renewal: a RESYNC taken sets the lease end, any other message of
      -- the member's epoch moves it to the later of the two
      if take then
        mem[s].lease := message.number;
      elsif known & message.epoch = mem[s].epoch & message.number > mem[s].lease then
        mem[s].lease := message.number;
      endif;

      switch message.kind
      case RESYNC:
        if take then
          mem[s].epoch    := message.epoch;
          mem[s].resynced := true;
          mem[s].expected := 0;
          cover true "a member takes an epoch after a JOIN";
        endif;

      case GRANT:
        if mem[s].resynced & message.epoch = mem[s].epoch &
           !isundefined(mem[s].expected) & mem[s].lease > 0 &
           message.seq = mem[s].expected then
          -- invariant 4, against every grant applied before
          if mem[s].seen_ok then
            assert message.gen > mem[s].seen_gen |
                   (message.gen = mem[s].seen_gen &
                    ((message.epoch > mem[s].seen_ep & message.seq = 0) |
                     (message.epoch = mem[s].seen_ep &
                      message.seq = mem[s].seen_seq + 1)))
              "4: grant applied twice, out of order or from another epoch";
          else
            assert message.seq = 0 "4: first grant applied is not number 0";
          endif;
          mem[s].seen_ok  := true;
          mem[s].seen_gen := message.gen;
          mem[s].seen_ep  := message.epoch;
          mem[s].seen_seq := message.seq;

          if message.seq = 0 then
            mem[s].ceiling := min2(message.grant, mem[s].ceiling);
          else
            mem[s].ceiling := message.grant;
            cover true "a grant of W is applied";
            cover message.grant > FLOOR "a raise above the floor is applied";
          endif;
          mem[s].floor   := min2(max2(message.floor, F_MIN), mem[s].ceiling);
          mem[s].lost    := false;
          mem[s].applied := message.seq;
          if message.seq < GRANTS then
            mem[s].expected := message.seq + 1;
          else
            undefine mem[s].expected;
          endif;
          member_send(s, ACK, message.epoch, message.seq);
        elsif message.epoch = mem[s].epoch & !isundefined(mem[s].applied) &
              message.seq = mem[s].applied then
          member_send(s, ACK, message.epoch, message.seq);
        endif;

      case ECHO:
      endswitch;
    endif;
    canon();
  end;

endruleset;

-- ---- Coordinator rules -------------------------------------------------------

ruleset s : Member do

  rule "coordinator receives"
    up[s].fill > 0
  ==>
  var message : Message;
  var fresh   : boolean;
  var expiry  : boolean;
  begin
    message := up[s].slot[0];
    drop(up[s], 0);

    if draining then canon(); return; endif;

    if message.kind = RESYNC | message.kind = GRANT | message.kind = ECHO then
      error "coordinator message on a member's channel";
    endif;

    -- LOST from an ACTIVE member is a lease expiry; in SYNCING it is ignored.
    -- spec change: only a REPORT (or a JOIN) with LOST is an expiry, and it
    -- starts the new epoch in the same step. An ACK carries LOST when it
    -- answers a repeat of the grant last applied after a lease loss; taken
    -- as an expiry it can arrive after the member has applied a later grant
    -- (whose echo is of a report sent after the loss), and the coordinator
    -- then counts the member at FB below that grant.
    expiry := message.lost & co[s].state = ACTIVE &
              (!LOST_REPORTS | message.kind = REPORT | message.kind = JOIN);

    if expiry then
      cover true "LOST from an ACTIVE member expires it";
    endif;

    -- A new epoch beyond the model's bound is not started. The entry is
    -- left ABSENT instead, counted at K_max and sent nothing, which bounds
    -- the member whatever it runs at.
    fresh := message.kind = JOIN |
             (message.kind = REPORT &
              (expiry | co[s].state = ABSENT | co[s].state = EXPIRED));
    if fresh & max2(co[s].epoch, message.epoch) >= 1 then
      if max2(co[s].epoch, message.epoch) >= EPOCHS | renewals = RENEWALS then
        park(s);
        settle();
        canon(); return;
      endif;
      renewals := renewals + 1;
    endif;

    if expiry then expire(s); endif;

    co[s].d := mem[s].demand;
    co[s].v := message.average;
    co[s].r := message.number;
    if message.epoch = co[s].epoch then co[s].resync := false; endif;

    switch message.kind
    case JOIN:
      new_epoch(s, max2(co[s].epoch, message.epoch) + 1);

    case REPORT:
      if co[s].state = ABSENT | co[s].state = EXPIRED then
        new_epoch(s, max2(co[s].epoch, message.epoch) + 1);
      endif;

    case ACK:
      if co[s].o_ok & message.epoch = co[s].epoch &
         message.seq = co[s].o_seq then
        co[s].a_ok  := true;
        co[s].a     := co[s].o;
        co[s].af    := co[s].o_floor;
        clear_outstanding(s);
        co[s].state := ACTIVE;
      endif;

    case LEAVE:
      expire(s);
    endswitch;

    recount(s);
    settle();
    canon();
  end;

  rule "coordinator lease timer ends"
    !draining & (co[s].state = ACTIVE | co[s].state = SYNCING) & co[s].r = 0
  ==>
  begin
    expire(s);
    cover true "the coordinator's lease timer ends";
    settle();
    canon();
  end;

  -- The retransmit timeout is longer than a round trip, so every earlier
  -- copy and its ACK have left the link by then.
  rule "grant retransmitted"
    !draining & (co[s].state = ACTIVE | co[s].state = SYNCING) & co[s].o_ok &
    !exists i : Slot do i < down[s].fill & down[s].slot[i].kind = GRANT endexists &
    !exists i : Slot do i < up[s].fill & up[s].slot[i].kind = ACK endexists
  ==>
  begin
    coordinator_send(s, GRANT, false);
    canon();
  end;

  rule "resync retransmitted"
    !draining & co[s].resync &
    !exists i : Slot do i < down[s].fill & down[s].slot[i].kind = RESYNC endexists &
    !exists i : Slot do
      i < up[s].fill & up[s].slot[i].epoch = co[s].epoch
    endexists
  ==>
  begin
    coordinator_send(s, RESYNC, false);
    canon();
  end;

  ruleset i : Slot do
    rule "loss on the way up"
      !lost_up & i < up[s].fill
    ==>
    begin
      lost_up := true;
      drop(up[s], i);
      canon();
    end;

    rule "loss on the way down"
      !lost_down & i < down[s].fill
    ==>
    begin
      lost_down := true;
      drop(down[s], i);
      canon();
    end;
  endruleset;

endruleset;

rule "board written lower"
  BOARDS & !lowered & board = BOARD_HI
==>
begin
  lowered := true;
  board := BOARD_LO;
  settle();
  canon();
end;

rule "board written higher"
  BOARDS & !raised & board = BOARD_LO
==>
begin
  raised := true;
  board := BOARD_HI;
  if board > p_in then p_in := board; endif;
  canon();
end;

-- A period is longer than D_link, so the beats of the last pass have left
-- the link.
rule "period pass"
  !draining &
  forall s : Member do
    !exists i : Slot do
      i < down[s].fill &
      (down[s].slot[i].kind = ECHO |
       (down[s].slot[i].kind = GRANT & down[s].slot[i].periodic))
    endexists
  endforall
==>
var w          : array [Member] of Power;
var floor_sent : Power;
var granted    : boolean;
var waiting    : boolean;
begin
  for s : Member do w[s] := target(s); endfor;

  waiting := holding &
             exists t : Member do
               co[t].state = ABSENT | co[t].state = SYNCING
             endexists;

  for s : Member do
    granted := false;
    floor_sent := FLOOR;

    -- the first grant of an epoch carries F_min as GRANT and FLOOR
    if co[s].state = SYNCING then
      w[s] := F_MIN;
      floor_sent := F_MIN;
    endif;

    if (co[s].state = SYNCING | co[s].state = ACTIVE) & !co[s].o_ok &
       !isundefined(co[s].seq) then
      -- after the ACK of the first grant, W is sent even if it equals A
      if !co[s].a_ok | w[s] != co[s].a | co[s].seq = 1 then
        if w[s] <= co[s].k then
          granted := true;
        elsif !waiting & sum_k() - co[s].k + w[s] <= p_in then
          co[s].k := w[s];
          granted := true;
          cover true "a raise is checked and sent";
        endif;
      endif;
    endif;

    if granted then
      co[s].o_ok    := true;
      co[s].o       := w[s];
      co[s].o_floor := floor_sent;
      co[s].o_seq   := co[s].seq;
      if co[s].seq < GRANTS then
        co[s].seq := co[s].seq + 1;
      else
        undefine co[s].seq;
      endif;
      recount(s);
      coordinator_send(s, GRANT, true);
    elsif co[s].state = SYNCING | co[s].state = ACTIVE then
      coordinator_send(s, ECHO, true);
    endif;
  endfor;
  settle();
  canon();
end;

rule "coordinator reset"
  CO_RESETS & gen = 0
==>
begin
  gen := 1;
  for s : Member do
    clear_entry(s);
    co[s].hold := mem[s].sent;
    clear_channel(up[s]);
  endfor;
  board    := BOARD_HI;
  p_in     := BOARD_HI;
  lowered  := true;
  raised   := true;
  draining := true;
  holding  := true;
  canon();
end;

rule "drain ends"
  draining & forall s : Member do down[s].fill = 0 endforall
==>
begin
  draining := false;
  canon();
end;

rule "reset hold ends"
  !draining & holding & forall s : Member do co[s].hold = 0 endforall
==>
begin
  holding := false;
  canon();
end;

-- ---- Invariants --------------------------------------------------------------

invariant "1: ceilings within P_in"
  sum_ceiling() <= p_in;

invariant "2: SK at least the sum of the ceilings"
  sum_k() >= sum_ceiling();

invariant "2: grants within P_in while every member is ACTIVE"
  (forall s : Member do co[s].state = ACTIVE endforall) -> granted_sum() <= p_in;

invariant "Protocol: the counted value bounds the member's ceiling"
  forall s : Member do co[s].k >= mem[s].ceiling endforall;

invariant "3: floor rule"
  forall s : Member do
    mem[s].ceiling >= F_MIN & mem[s].ceiling >= mem[s].floor
  endforall;
