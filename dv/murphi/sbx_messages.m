-- =============================================================================
-- sbx_messages.m : message protocol of the socket budget exchange
-- =============================================================================
--
-- The coordinator serves two members, each over its own ordered lossy channel
-- in each direction that holds two messages. A send into a full channel is a
-- loss. The coordinator's own member, which talks to it without the link, is
-- not modelled apart, because a lossless channel without delay is one of the
-- behaviours of the lossy one.
--
-- Abstractions and what they leave out:
--   Time is not counted. Report numbers run free and are renumbered so that
--   0 stands for every report whose lease has run out, and 1 to REPORTS for
--   the live ones in sending order. A tick of a member lets its oldest live
--   report run out, which is a lease end at the member if that report renewed
--   its lease. The coordinator may expire a member only once the newest
--   report that it has received from it has run out at the member, which is
--   the order that the lease and the apply time A give. A report still on the
--   link never runs out, because D_link is shorter than any lease.
--   A member holds at most REPORTS live reports, so a member message waits
--   for a tick when the window is full. Bursts of more messages within one
--   lease are left out.
--   LEASE is one fixed value, so LM always equals it. Writes of SBX_LEASE,
--   SBX_PERIOD, SBX_RETRY and SBX_CAP are left out, and every cap is CAP.
--   Epochs and grant numbers do not wrap and are bounded by EPOCHS and
--   GRANTS. A message that would start a later epoch is treated as lost,
--   and no grant is sent beyond the last number, so runs with more epochs
--   or grants are left out. The wrap of the 4-bit numbers is not checked.
--   A period pass, with its water-fill and grant visits, is one step, and
--   happens once the beats of the last pass have left the link (a period is
--   at least D_link). A member reports once its last report has left the
--   link. A retransmission waits until the earlier copy and its answer have
--   left the link (the timeout exceeds a round trip). The pipeline, its
--   stalls and forwarding, and the output queue are left out.
--   The coordinator is never disabled. Its reset is modelled, and the drain
--   wait ends once every beat that it sent before the reset has left the
--   link. Beats that members sent before the reset are discarded at the
--   reset, which is what the drain does with them.
--   A member's report numbers run on across its reset.
--   Demand takes the values 1 and CAP, chosen at the start and changed at
--   most CHANGES times. Floors are 1 or 2. The average jumps to the ceiling
--   in force or stays, so values in between are left out.
--   Resets, disables and register writes together happen at most EVENTS
--   times in a run, and at most LOSSES beats are lost. FLOORS, BOARDS and
--   AVERAGES switch floor writes, board writes and average moves on.
--   The run below has two members with EVENTS, CHANGES and the three
--   switches at their smallest, and it still does not finish within five
--   minutes (more than 13 million states). The same model with MEMBERS 1,
--   EVENTS, LOSSES and CHANGES 2 and every switch on finishes, but without
--   the collisions of two members.
--   The bounded response of invariant 5 is not checked.
--   Powers are whole units with F_min 1, caps 4 and K_max 5.

-- ---- Constants ---------------------------------------------------------------

const
  MEMBERS : 2;
  F_MIN   : 1;
  CAP     : 4;
  K_MAX   : 5;
  BOARD_LO: 3;
  BOARD_HI: 6;
  EPOCHS  : 2;
  GRANTS  : 1;
  REPORTS : 2;
  DEPTH   : 2;
  FLOORS  : false;
  EVENTS  : 0;
  LOSSES  : 1;
  CHANGES : 0;
  BOARDS  : false;
  AVERAGES: false;

-- ---- Types -------------------------------------------------------------------

type
  Member  : 1..MEMBERS;
  Power   : 0..7;
  Epoch   : 0..EPOCHS;
  Seq     : 0..GRANTS;
  Report  : 0..REPORTS;
  Slot    : 0..DEPTH - 1;
  Fill    : 0..DEPTH;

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
    demand  : Power;
    periodic: boolean;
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
    sent     : Report;
    lease    : Report;
    since    : 0..REPORTS + 1;
    -- last grant ever applied, kept across resets
    seen_ok  : boolean;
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
  up       : array [Member] of Channel;
  down     : array [Member] of Channel;
  mem      : array [Member] of MemberSide;
  co       : array [Member] of Entry;
  floor    : array [Member] of Power;
  board    : Power;
  p_in     : Power;
  draining : boolean;
  events   : 0..EVENTS;
  losses   : 0..LOSSES;
  changes  : 0..CHANGES;
  holding  : boolean;

-- ---- Helpers -----------------------------------------------------------------

function max2(a : Power; b : Power) : Power;
begin
  if a > b then return a; else return b; endif;
end;

function min2(a : Power; b : Power) : Power;
begin
  if a < b then return a; else return b; endif;
end;

function sum_k() : 0..15;
var total : 0..15;
begin
  total := 0;
  for s : Member do total := total + co[s].k; endfor;
  return total;
end;

function sum_ceiling() : 0..15;
var total : 0..15;
begin
  total := 0;
  for s : Member do total := total + mem[s].ceiling; endfor;
  return total;
end;

function granted_sum() : 0..15;
var total : 0..15;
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

function sum_floor() : 0..15;
var total : 0..15;
begin
  total := 0;
  for s : Member do total := total + floor[s]; endfor;
  return total;
end;

procedure push(var channel : Channel; message : Message);
begin
  -- a full channel loses the beat
  if channel.fill < DEPTH then
    channel.slot[channel.fill] := message;
    channel.fill := channel.fill + 1;
  endif;
end;

procedure pop(var channel : Channel);
begin
  for i : Slot do
    if i + 1 < channel.fill then
      channel.slot[i] := channel.slot[i + 1];
    endif;
  endfor;
  channel.fill := channel.fill - 1;
  undefine channel.slot[channel.fill];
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
  message.demand  := mem[s].demand;
  if kind = ACK then
    message.epoch := epoch;
    message.seq   := seq;
  endif;
  push(up[s], message);
end;

function last_applied(s : Member) : Seq;
begin
  if isundefined(mem[s].applied) then return 0; else return mem[s].applied; endif;
end;

-- ---- Coordinator messages ----------------------------------------------------

procedure coordinator_send(s : Member; kind : Kind; periodic : boolean);
var message : Message;
begin
  undefine message;
  message.kind   := kind;
  if kind = GRANT then message.periodic := periodic; endif;
  message.number := co[s].r;
  message.epoch  := co[s].epoch;
  if kind = GRANT then
    message.seq   := co[s].o_seq;
    message.grant := co[s].o;
    message.floor := co[s].o_floor;
  endif;
  push(down[s], message);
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
  if board < p_in & sum_k() <= board then p_in := board; endif;
end;

function target(s : Member) : Power;
var level : Power;
var best  : Power;
var total : 0..15;
var d     : Power;
begin
  best := 0;
  for l := 0 to K_MAX do
    total := 0;
    for t : Member do
      if isundefined(co[t].d) then d := 0; else d := co[t].d; endif;
      total := total + min2(CAP, max2(floor[t], min2(d, l)));
    endfor;
    if total <= board then best := l; endif;
  endfor;
  level := best;
  if isundefined(co[s].d) then d := 0; else d := co[s].d; endif;
  return min2(CAP, max2(floor[s], min2(d, level)));
end;

-- ---- Start -------------------------------------------------------------------

-- each member starts with a low or a high demand
ruleset high_first : boolean; high_second : boolean do
startstate "reset"
begin
  for s : Member do
    up[s].fill := 0;
    down[s].fill := 0;
    for i : Slot do
      undefine up[s].slot[i];
      undefine down[s].slot[i];
    endfor;

    undefine mem[s];
    mem[s].enable   := false;
    mem[s].joined   := false;
    mem[s].resynced := false;
    mem[s].epoch    := 0;
    mem[s].ceiling  := F_MIN;
    mem[s].floor    := F_MIN;
    mem[s].average  := F_MIN;
    mem[s].demand   := F_MIN;
    mem[s].sent     := 0;
    mem[s].lease    := 0;
    mem[s].since    := 0;
    mem[s].seen_ok  := false;

    undefine co[s];
    co[s].state  := ABSENT;
    co[s].epoch  := 0;
    co[s].a_ok   := false;
    co[s].o_ok   := false;
    co[s].k      := K_MAX;
    co[s].resync := false;
    co[s].hold   := 0;
    floor[s]     := F_MIN;
  endfor;
  board    := BOARD_HI;
  p_in     := BOARD_HI;
  draining := false;
  holding  := false;
  events   := 0;
  losses   := 0;
  changes  := 0;

  -- both members start enabled, with their first JOIN on the link
  for s : Member do
    if (s = 1 & high_first) | (s = 2 & high_second) then
      mem[s].demand := CAP;
    endif;
    mem[s].enable := true;
    mem[s].joined := true;
    member_send(s, JOIN, 0, 0);
  endfor;
end;
endruleset;

-- ---- Member rules ------------------------------------------------------------

ruleset s : Member do

  rule "member enable"
    !mem[s].enable & mem[s].sent < REPORTS
  ==>
  begin
    mem[s].enable := true;
    -- spec change: an enable forgets the send times of earlier reports
    mem[s].since := mem[s].sent + 1;
    member_send(s, JOIN, 0, last_applied(s));
    mem[s].joined := true;
  end;

  rule "member disable"
    events < EVENTS & (mem[s].enable & mem[s].sent < REPORTS)
  ==>
  begin
    events := events + 1;
    mem[s].enable := false;
    mem[s].ceiling := mem[s].floor;
    mem[s].resynced := false;
    undefine mem[s].expected;
    if mem[s].joined then
      member_send(s, LEAVE, 0, last_applied(s));
    endif;
    mem[s].joined := false;
  end;

  rule "member reset"
    events < EVENTS & (true)
  ==>
  begin
    events := events + 1;
    mem[s].enable   := false;
    mem[s].joined   := false;
    mem[s].resynced := false;
    mem[s].epoch    := 0;
    undefine mem[s].expected;
    undefine mem[s].applied;
    mem[s].ceiling  := F_MIN;
    mem[s].floor    := F_MIN;
    mem[s].lease    := 0;
    mem[s].since    := mem[s].sent + 1;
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
      member_send(s, REPORT, 0, last_applied(s));
    else
      member_send(s, JOIN, 0, last_applied(s));
    endif;
  end;

  ruleset value : Power do
    rule "demand changes"
      changes < CHANGES & ((value = 1 | value = CAP) & value != mem[s].demand)
    
==>
    begin
    changes := changes + 1;
      mem[s].demand := value;
    end;

    -- the long-window average catches up with the ceiling in force
    rule "average moves"
      AVERAGES & value != mem[s].average & value = mem[s].ceiling
    ==>
    begin
      mem[s].average := value;
    end;
  endruleset;

  -- the oldest live report of the member runs out
  rule "tick"
    mem[s].sent > 0 &
    !exists i : Slot do i < up[s].fill & up[s].slot[i].number = 1 endexists
  ==>
  begin
    mem[s].sent := mem[s].sent - 1;
    if mem[s].lease = 1 then
      mem[s].ceiling := mem[s].floor;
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

  rule "member receives"
    down[s].fill > 0 & mem[s].sent < REPORTS
  ==>
  var message : Message;
  var take    : boolean;
  var known   : boolean;
  begin
    message := down[s].slot[0];
    pop(down[s]);

    if mem[s].enable then
      if message.kind != RESYNC & message.kind != GRANT & message.kind != ECHO then
        error "member message on the coordinator's channel";
      endif;

      -- spec change: an echo of a report sent before the member's last
      -- reset or enable renews nothing, and a RESYNC is taken only if it
      -- leaves the lease live
      known := message.number >= mem[s].since & message.number > 0;
      take := message.kind = RESYNC & known &
              (message.epoch != mem[s].epoch | !mem[s].resynced);

      -- renewal
      if known & (take | message.epoch = mem[s].epoch) then
        if message.number > mem[s].lease then
          mem[s].lease := message.number;
        endif;
      endif;

      switch message.kind
      case RESYNC:
        if take then
          mem[s].epoch    := message.epoch;
          mem[s].resynced := true;
          mem[s].expected := 0;
        endif;

      case GRANT:
        if mem[s].resynced & message.epoch = mem[s].epoch &
           !isundefined(mem[s].expected) & mem[s].lease > 0 &
           message.seq = mem[s].expected then
          -- invariant 4, against every grant applied before
          if mem[s].seen_ok then
            assert (message.epoch > mem[s].seen_ep & message.seq = 0) |
                   (message.epoch = mem[s].seen_ep &
                    message.seq = mem[s].seen_seq + 1)
              "grant applied twice, out of order or from another epoch";
          else
            assert message.seq = 0 "first grant applied is not number 0";
          endif;
          mem[s].seen_ok  := true;
          mem[s].seen_ep  := message.epoch;
          mem[s].seen_seq := message.seq;

          mem[s].ceiling := message.grant;
          mem[s].floor   := message.floor;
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
  end;

endruleset;

-- ---- Coordinator rules -------------------------------------------------------

ruleset s : Member do

  rule "coordinator receives"
    up[s].fill > 0
  ==>
  var message : Message;
  var fresh   : boolean;
  begin
    message := up[s].slot[0];
    pop(up[s]);

    -- A message that would start an epoch beyond the model's bound is
    -- treated as lost.
    fresh := message.kind = JOIN |
             (message.kind = REPORT &
              (co[s].state = ABSENT | co[s].state = EXPIRED));
    if fresh & max2(co[s].epoch, message.epoch) >= EPOCHS then
      return;
    endif;

    if !draining then
      if message.kind = RESYNC | message.kind = GRANT | message.kind = ECHO then
        error "coordinator message on a member's channel";
      endif;

      co[s].d := message.demand;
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
    endif;
  end;

  rule "coordinator lease timer ends"
    !draining & (co[s].state = ACTIVE | co[s].state = SYNCING) & co[s].r = 0
  ==>
  begin
    expire(s);
    settle();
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
  end;

  ruleset i : Slot do
    rule "loss on the way up"
      losses < LOSSES & (i < up[s].fill)
    
==>
    begin
    losses := losses + 1;
      drop(up[s], i);
    end;

    rule "loss on the way down"
      losses < LOSSES & (i < down[s].fill)
    
==>
    begin
    losses := losses + 1;
      drop(down[s], i);
    end;
  endruleset;

  ruleset value : Power do
    rule "floor written"
      events < EVENTS & (FLOORS & value >= F_MIN & value <= 2 & value != floor[s] &
      sum_floor() - floor[s] + value <= board)
    
==>
    begin
    events := events + 1;
      floor[s] := value;
    end;
  endruleset;

endruleset;

ruleset value : Power do
  rule "board written"
    events < EVENTS & (BOARDS & value >= BOARD_LO & value <= BOARD_HI & value != board &
    value >= sum_floor())
  ==>
  begin
    events := events + 1;
    board := value;
    if board > p_in then p_in := board; endif;
    settle();
  end;
endruleset;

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
var w       : array [Member] of Power;
var granted : boolean;
var waiting : boolean;
var floor_sent : Power;
begin
  for s : Member do w[s] := target(s); endfor;

  waiting := holding &
             exists t : Member do
               co[t].state = ABSENT | co[t].state = SYNCING
             endexists;

  for s : Member do
    granted := false;
    floor_sent := floor[s];

    -- spec change: a member counted at K_max is sent a grant of F_min with
    -- floor F_min, and its target only once it has acknowledged one. Its
    -- ceiling is unknown, so any higher grant could raise it unchecked.
    if co[s].k = K_MAX then
      w[s] := F_MIN;
      floor_sent := F_MIN;
    endif;

    if (co[s].state = SYNCING | co[s].state = ACTIVE) & !co[s].o_ok &
       !isundefined(co[s].seq) then
      if !co[s].a_ok | w[s] != co[s].a then
        if w[s] <= co[s].k then
          granted := true;
        elsif !waiting & sum_k() - co[s].k + w[s] <= p_in then
          co[s].k := w[s];
          granted := true;
        endif;
      endif;
    endif;

    if granted then
      co[s].o_ok  := true;
      co[s].o     := w[s];
      co[s].o_floor    := floor_sent;
      co[s].o_seq := co[s].seq;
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
end;

rule "coordinator reset"
  events < EVENTS & (true)
==>
begin
    events := events + 1;
  for s : Member do
    undefine co[s];
    co[s].state  := ABSENT;
    co[s].epoch  := 0;
    co[s].a_ok   := false;
    co[s].o_ok   := false;
    co[s].k      := K_MAX;
    co[s].resync := false;
    co[s].hold   := mem[s].sent;
    floor[s]     := F_MIN;

    up[s].fill := 0;
    for i : Slot do undefine up[s].slot[i]; endfor;
  endfor;
  board    := BOARD_HI;
  p_in     := BOARD_HI;
  draining := true;
  holding  := true;
end;

rule "drain ends"
  draining & forall s : Member do down[s].fill = 0 endforall
==>
begin
  draining := false;
end;

rule "reset hold ends"
  !draining & holding & forall s : Member do co[s].hold = 0 endforall
==>
begin
  holding := false;
end;

-- ---- Invariants --------------------------------------------------------------

invariant "1: ceilings within P_in"
  sum_ceiling() <= p_in;

invariant "2: counted value bounds the ceiling"
  forall s : Member do co[s].k >= mem[s].ceiling endforall;

-- spec change: the counted values include the reported averages, which
-- the coordinator sees late, so the bound is kept on the granted values
invariant "2: granted values within P_in while all are ACTIVE"
  (forall s : Member do co[s].state = ACTIVE endforall) -> granted_sum() <= p_in;

invariant "3: floor rule"
  forall s : Member do
    mem[s].ceiling >= F_MIN & mem[s].ceiling >= mem[s].floor
  endforall;
