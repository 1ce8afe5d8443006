-- ============================================================================
-- sbx_pipeline.m    Coordinator pipeline of the budget exchange
-- ============================================================================
--
-- One rule step is one cycle of the coordinator, with two members, following
-- section "Coordinator pipeline" of doc/spec/sbx.rst:
--   cycle m    a member message is taken and registered, no entry is read
--   cycle m+1  the member's entry is read, updated and written
--   cycle w    a grant visit reads the entry, checks a raise against SK and
--              P_in and writes O, SEQ and K[s]; it waits while any member
--              message is in cycle m+1
--   cycle w+1  the grant is in the output stage
-- SK is formed in every cycle from the K values written in it. A lease
-- expiry waits for a cycle in which neither a message nor a visit writes the
-- member's entry. A lower P_board is put in force only in a cycle with no
-- member message in cycle m+1, and only while SK is at most that value.
--
-- Checked: SK equals the sum of K after every cycle; K[s] equals the
-- counted-value table; a raise reads the SK and P_in of the cycle in which it
-- writes K, and SK after that cycle is within P_in when no other K rose in
-- it; the sum of the acknowledged and outstanding grants (the higher of A and
-- O per member) is within P_in while every member is ACTIVE; no grant number
-- is issued twice in one epoch and a new epoch differs from the stored one;
-- the grant in the output stage is the outstanding grant; the pass and
-- visits end within LBITS x N + 2 + N cycles of the boundary plus one per
-- member message taken meanwhile; no state is without a next step (Rumur's
-- stuttering deadlock check). Every cover below must be hit, or the run
-- fails, so none of these checks is vacuous.
--
-- Left out, because none of it writes the member table or SK:
--   the output queue past cycle w+1, RESYNC and ECHO beats and retransmits
--   the receive checks and the drop count
--   report numbers, R, T_R, lease timers and LM: an expiry of an ACTIVE or
--   SYNCING member is a free event of any cycle outside the bisection
--   the link and the member side; a message may carry any of the choices
--   below in any state, which covers every order the link allows
--   the reset hold H, the link drain after reset, and any reset or enable
--   of the coordinator after the start; the model starts after the hold
--   writes of SBX_FLOOR and SBX_CAP
-- The target W[s] of a visit is formed from L and the DEMAND stored at the
-- visit, which a message after the pass may have changed. The forwarding and
-- ordering switches of the earlier draft are gone: the entry is read and
-- written in the same cycle m+1, and a visit never meets a message write.
--
-- Cuts that keep the run within five minutes on two threads:
--   L has LBITS = 2 bits, so the pass takes 2 x 2 + 2 = 6 cycles
--   every floor is F_min = 1 and every cap 3, K_max is 7, so FB is F_min
--   DEMAND is 1 or 3 and changes only with a JOIN or REPORT; an ACK or LEAVE
--   carries the stored demand
--   the average V is 1 or 3, and is offered only where it is read (ACTIVE,
--   or an ACK that makes the member ACTIVE); AVERAGES = false keeps it at 1
--   SBX_BOARD takes 3, 4 or 6 (the floors sum to 2); with demands of 3 and
--   a board of 3 or 4 the two members' raises collide
--   no message is taken in the bisection cycles, whose only read is DEMAND
--   each member sends at most BUDGET = 1 message from the cycle after the
--   period boundary to the last grant visit, which stands for the member
--   spacing; between the visits and the next boundary messages are free
--   SBX_BOARD is written only between the last visit and the next boundary,
--   in a cycle that takes no message and has no expiry; a lower value may
--   go in force later in any cycle
--   a lease expiry happens only in a cycle that takes no new message (it
--   may still meet a message of either member in cycle m+1 and a visit)
--   the contents of a message are chosen in cycle m+1, where they are first
--   read; cycle m registers only the member, and whether its last grant was
--   still in the output stage, which an ACK needs
--   epochs and grant numbers have 2 bits and are kept relative to the
--   stored entry (renumbered after each cycle), so an epoch is compared only
--   with the ones still held in the pipeline
--   a JOIN carries the stored epoch or the one after it (a member's reset
--   epoch may be any value); a REPORT carries the stored epoch; an ACK
--   acknowledges the grant last issued, and is taken two cycles after its
--   visit at the earliest; an ACK of an older grant or epoch is left out,
--   because it only updates V, as a REPORT of the stored DEMAND does
--   LOST is offered on REPORT and ACK, and only to an ACTIVE member: with
--   fixed floors a JOIN or LEAVE with LOST ends in the same entry as without
--
-- Switches. Each is at a proposed change of the specification, because the
-- text as it stands fails the checks; 0 gives the text as it stands.
--   PIN_FORMED 1     A lower P_board is compared with the SK formed in the
--                    cycle, with that cycle's writes included. With 0 (SK
--                    as it stood at the start of the cycle) a grant visit
--                    raises K[s] against the old P_in in the cycle in which
--                    the lower P_board goes in force, and SK and the grants
--                    end above the new P_in.
--   RAISE_ABOVE_A 1  A grant to an ACTIVE member above its A is a raise, and
--                    is sent only if SK - K[s] + max(K[s], W[s]) <= P_in;
--                    K[s] becomes max(K[s], W[s]). With 0 (a raise is a
--                    W[s] above K[s]) a reported V that holds K[s] at or
--                    above W[s] lets the ceiling rise from A to W[s] with no
--                    check while SK is over P_in, and the grants exceed P_in.

const
  MEMBERS     : 2;
  LBITS       : 2;
  LMAX        : 3;
  F_MIN       : 1;
  CAP         : 3;
  KMAX        : 7;
  PMIN        : 3;
  PMAX        : 6;
  NUMBERS     : 4;
  BUDGET      : 1;
  PASS_CYCLES : 6;          -- LBITS x MEMBERS + 2
  MESSAGES    : 14;         -- choices of one member's message
  AVERAGES    : true;

  PIN_FORMED    : 1;
  RAISE_ABOVE_A : 1;

type
  member_t : 0..MEMBERS-1;
  pick_t   : 0..MEMBERS;
  state_t  : enum { ABSENT, SYNCING, ACTIVE, EXPIRED };
  kind_t   : enum { JOIN, LEAVE, REPORT, ACK };
  phase_t  : enum { IDLE, FILL, FILL_END, VISIT };
  value_t  : 0..CAP;
  level_t  : 0..LMAX;
  count_t  : 0..KMAX;
  sum_t    : 0..MEMBERS*KMAX;
  power_t  : PMIN..PMAX;
  number_t : 0..NUMBERS-1;
  cycle_t  : 0..PASS_CYCLES+MEMBERS+MEMBERS*BUDGET+1;
  budget_t : 0..BUDGET;
  taken_t  : 0..MEMBERS*BUDGET;
  delta_t  : -KMAX..KMAX;

  entry_t : record
    state   : state_t;
    epoch   : number_t;
    seq     : number_t;
    a_valid : boolean;
    a       : value_t;
    a_first : boolean;      -- A is the first grant of the epoch, at F_min
    o_valid : boolean;
    o       : value_t;
    d       : value_t;
    v       : value_t;
    k       : count_t;
  end;

  table_t : array [member_t] of entry_t;

  -- a member message registered in cycle m; its contents are chosen in
  -- cycle m+1, where they are first read
  update_t : record
    valid  : boolean;
    member : member_t;
    ack_ok : boolean;       -- no grant of the member in its output stage at m
  end;

  -- the grant of cycle w, in its output stage w+1
  queued_t : record
    valid  : boolean;
    member : member_t;
    epoch  : number_t;
    seq    : number_t;
    grant  : value_t;
  end;

var
  tab          : table_t;
  sk           : sum_t;
  p_req        : power_t;
  p_in         : power_t;

  upd          : update_t;
  grant_q      : queued_t;

  phase        : phase_t;
  cycles       : cycle_t;
  bit          : 0..LBITS-1;
  fill_member  : member_t;
  level        : level_t;
  partial      : 0..MEMBERS*CAP;
  p_fill       : power_t;
  visit        : member_t;
  taken        : taken_t;
  budget       : array [member_t] of budget_t;

  -- the epoch of the last grant issued to a member and the number after it
  issued_valid : array [member_t] of boolean;
  issued_epoch : array [member_t] of number_t;
  issued_next  : array [member_t] of number_t;

-- ============================================================================
-- Helpers
-- ============================================================================

function prev(n : number_t) : number_t;
begin
  return (n + NUMBERS - 1) % NUMBERS;
end;

function power2(b : 0..LBITS-1) : level_t;
var n : level_t;
var i : 0..LBITS;
begin
  n := 1;
  i := 0;
  while i < b do
    n := n * 2;
    i := i + 1;
  endwhile;
  return n;
end;

-- W = min(C, max(F, min(D, L)))
function target(d : value_t; l : level_t) : value_t;
var t : 0..LMAX;
begin
  t := d;
  if l < t then t := l; endif;
  if t < F_MIN then t := F_MIN; endif;
  if t > CAP then t := CAP; endif;
  return t;
end;

-- The counted-value table of section "Counted value"
function counted(e : entry_t) : count_t;
var k : count_t;
begin
  switch e.state
  case ABSENT, SYNCING:
    return KMAX;
  case ACTIVE:
    k := e.v;
    if e.a_valid & e.a > k then k := e.a; endif;
    if e.o_valid & e.o > k then k := e.o; endif;
    return k;
  case EXPIRED:
    -- FB, every floor being F_min
    if e.a_valid then return F_MIN; endif;
    return KMAX;
  endswitch;
end;

function max_k(a : count_t; b : count_t) : count_t;
begin
  if a > b then return a; endif;
  return b;
end;

function total(t : table_t) : 0..MEMBERS*KMAX;
var n : 0..MEMBERS*KMAX;
begin
  n := 0;
  for s : member_t do n := n + t[s].k; endfor;
  return n;
end;

-- the higher of A and O, the grant a member may be running at
function granted(e : entry_t) : value_t;
var g : value_t;
begin
  g := 0;
  if e.a_valid then g := e.a; endif;
  if e.o_valid & e.o > g then g := e.o; endif;
  return g;
end;

function sum_granted(t : table_t) : 0..MEMBERS*CAP;
var n : 0..MEMBERS*CAP;
begin
  n := 0;
  for s : member_t do n := n + granted(t[s]); endfor;
  return n;
end;

-- Wrapping order, a later than b: a difference below NUMBERS/2
function later(a : number_t; b : number_t) : boolean;
begin
  return (a + NUMBERS - b) % NUMBERS >= 1 & (a + NUMBERS - b) % NUMBERS < NUMBERS / 2;
end;

-- SBX_BOARD values written, 3, 4 and 6
function board(n : 2..4) : power_t;
begin
  if n = 4 then return 6; endif;
  return n + 1;
end;

-- Message choices of one member (field in brackets):
--   0-3   JOIN   [0-3], bit 0 DEMAND 3, bit 1 the epoch after the stored one
--   4-7   REPORT [0-3], bit 0 DEMAND 3, bit 1 V 3
--   8-9   REPORT [4-5] with LOST, bit 0 DEMAND 3
--   10-11 ACK    [0-1] of the grant last issued, bit 0 V 3
--   12    ACK    [4] with LOST
--   13    LEAVE  [0]
-- With LOST the member is EXPIRED before the action, so V is not read.
-- An ACK of an older grant or epoch is left out: it changes only V, as a
-- REPORT of the stored DEMAND does, and after a new epoch it never matches.
function msg_kind(n : 0..MESSAGES) : kind_t;
var r : 0..MESSAGES-1;
begin
  r := n % MESSAGES;
  if r < 4 then return JOIN; endif;
  if r < 10 then return REPORT; endif;
  if r < 13 then return ACK; endif;
  return LEAVE;
end;

function msg_field(n : 0..MESSAGES) : 0..7;
var r : 0..MESSAGES-1;
begin
  r := n % MESSAGES;
  if r < 4 then return r; endif;
  if r < 8 then return r - 4; endif;
  if r < 10 then return r - 4; endif;
  if r < 12 then return r - 10; endif;
  if r < 13 then return 4; endif;
  return 0;
end;

procedure clear_a(var e : entry_t);
begin
  e.a_valid := false;
  e.a := 0;
  e.a_first := false;
end;

procedure clear_o(var e : entry_t);
begin
  e.o_valid := false;
  e.o := 0;
end;

procedure start_epoch(var e : entry_t; msg_epoch : number_t);
var base : number_t;
begin
  base := e.epoch;
  if e.state = ABSENT | later(msg_epoch, e.epoch) then base := msg_epoch; endif;
  assert e.state = ABSENT | (base + 1) % NUMBERS != e.epoch
    "new epoch equals the stored epoch";
  e.epoch := (base + 1) % NUMBERS;
  e.state := SYNCING;
  e.seq := 0;
  clear_a(e);
  clear_o(e);
end;

-- Lease expiry of section "Lease expiry": FB is taken before O is cleared
procedure expire(var e : entry_t);
begin
  e.state := EXPIRED;
  clear_o(e);
end;

-- Fields that are not read in the entry's state get one value
procedure canonical(var e : entry_t);
begin
  if e.state != ACTIVE then e.v := F_MIN; endif;
  if e.state = EXPIRED then e.a := 0; e.a_first := false; endif;
end;

-- Epochs and numbers relative to each member's entry
procedure normalize();
var de : number_t;
var ds : number_t;
begin
  for s : member_t do
    de := tab[s].epoch;
    ds := tab[s].seq;
    tab[s].epoch := 0;
    tab[s].seq := 0;
    if grant_q.valid & grant_q.member = s then
      grant_q.epoch := (grant_q.epoch + NUMBERS - de) % NUMBERS;
      grant_q.seq := (grant_q.seq + NUMBERS - ds) % NUMBERS;
    endif;
    -- the record of grants issued is kept only for the stored epoch
    if issued_valid[s] then
      if issued_epoch[s] = de then
        issued_epoch[s] := 0;
        issued_next[s] := (issued_next[s] + NUMBERS - ds) % NUMBERS;
      else
        issued_valid[s] := false;
        issued_epoch[s] := 0;
        issued_next[s] := 0;
      endif;
    endif;
  endfor;
end;

procedure clear_upd();
begin
  upd.valid := false;
  upd.member := 0;
  upd.ack_ok := false;
end;

procedure clear_pass();
begin
  cycles := 0;
  bit := 0;
  fill_member := 0;
  level := 0;
  partial := 0;
  p_fill := PMIN;
  visit := 0;
  taken := 0;
  for m : member_t do budget[m] := 0; endfor;
end;

-- ============================================================================
-- Start state, after the reset hold
-- ============================================================================

ruleset b : 2..4 do
startstate "reset"
  for s : member_t do
    tab[s].state := ABSENT;
    tab[s].epoch := 0;
    tab[s].seq := 0;
    clear_a(tab[s]);
    clear_o(tab[s]);
    tab[s].d := F_MIN;
    tab[s].v := F_MIN;
    tab[s].k := KMAX;
    issued_valid[s] := false;
    issued_epoch[s] := 0;
    issued_next[s] := 0;
  endfor;
  sk := MEMBERS * KMAX;
  p_req := board(b);
  p_in := board(b);
  clear_upd();
  grant_q.valid := false;
  grant_q.member := 0;
  grant_q.epoch := 0;
  grant_q.seq := 0;
  grant_q.grant := 0;
  phase := IDLE;
  clear_pass();
endstartstate;
endruleset;

-- ============================================================================
-- One cycle
-- ============================================================================
--
-- msg is the contents of the member message in cycle m+1 (MESSAGES if
-- none), take the member whose message is taken in cycle m, or none. lapse
-- is a member whose lease runs out at the coordinator, or none. event is none
-- (0), the period boundary (1) or a write of SBX_BOARD (2 to 4).

-- The guard of one cycle, for the choices below
function enabled(msg : 0..MESSAGES; take : pick_t; lapse : pick_t;
                 event : 0..4) : boolean;
var kind  : kind_t;
var field : 0..7;
begin
  kind := msg_kind(msg);
  field := msg_field(msg);
  return
  (upd.valid = (msg != MESSAGES))
  & (msg != MESSAGES ->
       (AVERAGES | !((kind = REPORT & field < 4 & field >= 2)
                     | (kind = ACK & field = 1)))
     -- LOST and V are offered only where they are read; elsewhere the
     -- choice ends in the same state as the one without them
     & (field >= 4 -> tab[upd.member].state = ACTIVE)
     & (((kind = REPORT & (field = 2 | field = 3)) | (kind = ACK & field = 1))
        -> (tab[upd.member].state = ACTIVE
            | (kind = ACK & tab[upd.member].o_valid)))
     -- the ACK of the outstanding grant is taken two cycles after its
     -- visit at the earliest
     & ((kind = ACK & tab[upd.member].o_valid)
        -> (upd.ack_ok & !(grant_q.valid & grant_q.member = upd.member))))
  & (take != MEMBERS ->
       phase != FILL
     & (phase != IDLE -> budget[take] < BUDGET))
  & (lapse != MEMBERS ->
       phase != FILL
     & take = MEMBERS
     & (tab[lapse].state = ACTIVE | tab[lapse].state = SYNCING))
  & (event != 0 -> (phase = IDLE & lapse = MEMBERS))
  & (event >= 2 -> (take = MEMBERS & board(event) != p_req));
end;

procedure cycle(msg : 0..MESSAGES; take : pick_t; lapse : pick_t;
                event : 0..4);
var
  kind       : kind_t;
  field      : 0..7;
  e          : entry_t;
  s          : member_t;
  v          : member_t;
  w          : value_t;
  k_old      : count_t;
  upd_delta  : delta_t;
  vis_delta  : delta_t;
  lap_delta  : delta_t;
  by_update  : array [member_t] of boolean;
  by_visit   : array [member_t] of boolean;
  stalled    : boolean;
  issue      : boolean;
  above      : boolean;
  raise      : boolean;
  other_rise : boolean;
  sk_next    : -3*KMAX..MEMBERS*KMAX+3*KMAX;
  sk_cmp     : -3*KMAX..MEMBERS*KMAX+3*KMAX;
  pin_next   : power_t;
  next_q     : queued_t;
  trial      : level_t;
  msg_epoch  : number_t;
  ack_ok     : boolean;
  sum        : 0..MEMBERS*CAP;
begin
  kind := msg_kind(msg);
  field := msg_field(msg);
  ack_ok := take != MEMBERS & !(grant_q.valid & grant_q.member = take);
  upd_delta := 0;
  vis_delta := 0;
  lap_delta := 0;
  for m : member_t do
    by_update[m] := false;
    by_visit[m] := false;
  endfor;
  issue := false;
  raise := false;
  other_rise := false;
  stalled := false;
  w := 0;
  v := 0;
  next_q.valid := false;
  next_q.member := 0;
  next_q.epoch := 0;
  next_q.seq := 0;
  next_q.grant := 0;

  -- Cycle m+1 of the registered message: the entry is read, updated and
  -- written in this cycle, so it sees every earlier write
  if upd.valid then
    s := upd.member;
    e := tab[s];
    k_old := e.k;
    -- DEMAND and V; an ACK or LEAVE carries the stored DEMAND
    if kind = JOIN | kind = REPORT then
      if field % 2 = 1 then e.d := CAP; else e.d := F_MIN; endif;
    endif;
    e.v := F_MIN;
    if (kind = REPORT & (field = 2 | field = 3)) | (kind = ACK & field = 1) then
      e.v := CAP;
    endif;
    if field >= 4 & e.state = ACTIVE then
      cover true "message with LOST handled as an expiry";
      expire(e);
    endif;
    switch kind
    case JOIN:
      -- the stored epoch or the one after it
      msg_epoch := e.epoch;
      if field >= 2 then msg_epoch := (msg_epoch + 1) % NUMBERS; endif;
      start_epoch(e, msg_epoch);
    case REPORT:
      if e.state = ABSENT | e.state = EXPIRED then
        start_epoch(e, e.epoch);
      endif;
    case ACK:
      -- of the grant last issued; it matches only the outstanding grant
      if e.o_valid then
        e.a_first := e.state = SYNCING;
        e.a_valid := true;
        e.a := e.o;
        clear_o(e);
        e.state := ACTIVE;
      endif;
    case LEAVE:
      expire(e);
    endswitch;
    canonical(e);
    e.k := counted(e);
    upd_delta := e.k - k_old;
    if upd_delta > 0 then other_rise := true; endif;
    tab[s] := e;
    by_update[s] := true;
  endif;

  -- Grant visit, cycle w: it waits while any member message is in m+1
  if phase = VISIT then
    v := visit;
    stalled := upd.valid;
    if stalled then
      cover true "visit stalled behind a message";
    else
      e := tab[v];
      w := target(e.d, level);
      if e.state = SYNCING then
        -- the first grant of the epoch carries F_min
        w := F_MIN;
      endif;
      if (e.state = SYNCING | e.state = ACTIVE) & !e.o_valid
         & (!e.a_valid | e.a_first | w != e.a) then
        if e.state = ACTIVE & RAISE_ABOVE_A = 1 then
          -- spec change: a grant above A raises the member's ceiling even
          -- when V holds K[s] at or above it, so it is checked as a raise
          above := w > e.a;
        else
          above := w > e.k;
        endif;
        if !above then
          issue := true;
          if e.state = SYNCING then
            cover true "first grant of an epoch at F_min";
          endif;
          if e.a_first & w = e.a then
            cover true "grant after the first one equal to A";
          endif;
        elsif sk - e.k + max_k(e.k, w) <= p_in then
          issue := true;
          raise := true;
          assert sk = total(tab) "raise checked against an SK that is not the table's";
          cover true "raise issued";
          if w <= e.k then
            cover true "raise above A with K[s] held up by V";
          endif;
        else
          cover true "raise waits for the next period";
        endif;
        if issue then
          if issued_valid[v] & issued_epoch[v] = e.epoch then
            assert e.seq = issued_next[v] "grant number issued twice in one epoch";
          endif;
          issued_valid[v] := true;
          issued_epoch[v] := e.epoch;
          issued_next[v] := (e.seq + 1) % NUMBERS;
          next_q.valid := true;
          next_q.member := v;
          next_q.epoch := e.epoch;
          next_q.seq := e.seq;
          next_q.grant := w;
          e.o_valid := true;
          e.o := w;
          e.seq := (e.seq + 1) % NUMBERS;
          if raise then
            vis_delta := max_k(e.k, w) - e.k;
            e.k := max_k(e.k, w);
          endif;
          tab[v] := e;
          by_visit[v] := true;
        endif;
      endif;
    endif;
  endif;

  -- Lease expiry, waiting while a message or a visit writes the entry
  if lapse != MEMBERS then
    if by_update[lapse] | by_visit[lapse] then
      cover true "expiry waits for a write of the entry";
    else
      e := tab[lapse];
      k_old := e.k;
      expire(e);
      canonical(e);
      e.k := counted(e);
      lap_delta := e.k - k_old;
      if lap_delta > 0 then other_rise := true; endif;
      tab[lapse] := e;
      cover true "lease expiry";
      if by_update[(lapse + 1) % MEMBERS] then
        cover true "expiry beside a message of the other member";
      endif;
      if by_visit[(lapse + 1) % MEMBERS] then
        cover true "expiry beside a grant of the other member";
      endif;
    endif;
  endif;

  -- SK, formed from the K values written in this cycle
  sk_next := sk + upd_delta + vis_delta + lap_delta;
  assert sk_next >= 0 & sk_next <= MEMBERS * KMAX "SK out of range";

  -- P_board: a lower value goes in force only in a cycle with no message in
  -- m+1 and only while SK is at most that value; a higher one at once
  pin_next := p_in;
  sk_cmp := sk;
  if PIN_FORMED = 1 then sk_cmp := sk_next; endif;
  if !upd.valid & p_req < p_in & sk_cmp <= p_req then
    pin_next := p_req;
    cover true "lower P_board put in force";
    if raise then
      cover true "lower P_board put in force in the cycle of a raise";
    endif;
  endif;
  if event >= 2 then
    p_req := board(event);
    if p_req > pin_next then pin_next := p_req; endif;
  endif;

  -- The raise against the cycle it is written in
  if raise then
    assert !other_rise -> sk_next <= pin_next
      "SK over P_in after the cycle of a raise";
  endif;
  sk := sk_next;
  p_in := pin_next;

  -- Output stage, cycle w+1
  grant_q := next_q;

  -- Cycle m: a passing member message is registered, nothing is read
  if take != MEMBERS then
    upd.valid := true;
    upd.member := take;
    upd.ack_ok := ack_ok;
    if phase != IDLE then
      budget[take] := budget[take] + 1;
      taken := taken + 1;
    endif;
  else
    clear_upd();
  endif;

  -- Water-fill and visits
  switch phase
  case IDLE:
    if event = 1 then
      phase := FILL;
      cycles := 1;
      p_fill := p_req;
      level := 0;
      partial := 0;
      bit := LBITS - 1;
      fill_member := 0;
    endif;
  case FILL:
    cycles := cycles + 1;
    trial := level + power2(bit);
    sum := partial + target(tab[fill_member].d, trial);
    if fill_member = MEMBERS - 1 then
      if sum <= p_fill then level := trial; endif;
      partial := 0;
      fill_member := 0;
      if bit = 0 then
        phase := FILL_END;
      else
        bit := bit - 1;
      endif;
    else
      partial := sum;
      fill_member := fill_member + 1;
    endif;
  case FILL_END:
    cycles := cycles + 1;
    p_fill := PMIN;
    phase := VISIT;
    visit := 0;
  case VISIT:
    cycles := cycles + 1;
    if !stalled then
      if visit = MEMBERS - 1 then
        assert cycles <= PASS_CYCLES + MEMBERS + taken
          "pass and visits over their cycle bound";
        phase := IDLE;
        clear_pass();
      else
        visit := visit + 1;
      endif;
    endif;
  endswitch;

  normalize();
end;

-- msg is the contents of the member message in cycle m+1, MESSAGES if none

ruleset msg : 0..MESSAGES; take : pick_t; boundary : boolean do
rule "cycle"
  enabled(msg, take, MEMBERS, (boundary ? 1 : 0))
==>
begin
  cycle(msg, take, MEMBERS, (boundary ? 1 : 0));
end;
endruleset;

ruleset msg : 0..MESSAGES; lapse : member_t do
rule "cycle with a lease expiry"
  enabled(msg, MEMBERS, lapse, 0)
==>
begin
  cycle(msg, MEMBERS, lapse, 0);
end;
endruleset;

ruleset msg : 0..MESSAGES; value : 2..4 do
rule "cycle with a write of SBX_BOARD"
  enabled(msg, MEMBERS, MEMBERS, value)
==>
begin
  cycle(msg, MEMBERS, MEMBERS, value);
end;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "SK equals the sum of K"
  sk = total(tab);

invariant "K follows the counted-value table"
  forall s : member_t do tab[s].k = counted(tab[s]) endforall;

invariant "acknowledged and outstanding grants within P_in while every member is ACTIVE"
  (forall s : member_t do tab[s].state = ACTIVE endforall) ->
    (sum_granted(tab) <= p_in);

invariant "a grant in the output stage is the outstanding grant"
  grant_q.valid ->
    (tab[grant_q.member].epoch != grant_q.epoch
     | tab[grant_q.member].state = EXPIRED
     | (tab[grant_q.member].o_valid
        & tab[grant_q.member].o = grant_q.grant
        & prev(tab[grant_q.member].seq) = grant_q.seq
        & tab[grant_q.member].k >= grant_q.grant));

cover "every member ACTIVE"
  forall s : member_t do tab[s].state = ACTIVE endforall;

cover "every member ACTIVE with a raise outstanding"
  forall s : member_t do tab[s].state = ACTIVE endforall
  & exists s : member_t do tab[s].o_valid & tab[s].o > tab[s].a endexists;
