-- ============================================================================
-- sbx_pipeline.m    Coordinator pipeline of the budget exchange
-- ============================================================================
--
-- One rule step is one cycle of the coordinator, with two members. The model
-- leaves out the following, because none of it writes the member table.
--   the output queue past cycle w+1, RESYNC, ECHO and retransmit beats
--   the receive checks and the drop count
--   report numbers, lease timers and LM (an expiry is a free event)
--   the link drain after reset, and any reset or enable after the start
-- It also narrows the values. L has 2 bits, so the pass takes 2 x 2 + 2
-- cycles. Every floor is 1 and every cap 3, K_max is 7, DEMAND is 1 or 3 and
-- SBX_BOARD is written with 3, 4 or 6. The average V is taken to stay at or
-- below the floor, so K in ACTIVE is the higher of A and O. A member sends at
-- most BUDGET messages from a period boundary to the last grant visit, which
-- stands for the protocol rates. Epochs and grant numbers have 2 bits. An ACK
-- of the outstanding grant comes two cycles after cycle w at the earliest.
-- DEMAND changes only with a JOIN or REPORT. Leases expire and SBX_BOARD is
-- written only between the last grant visit and the next period boundary,
-- and no message arrives in the bisection cycles of the pass, whose only
-- read is DEMAND. The model starts after the reset hold H.
-- Progress is checked by the cycle bound of the pass and visits and by the
-- deadlock check, and a liveness property was left out because its proof
-- took past five minutes.

const
  MEMBERS     : 2;
  LBITS       : 2;
  LMAX        : 3;
  FLOOR       : 1;
  CAP         : 3;
  KMAX        : 7;
  PMIN        : 3;
  PMAX        : 6;
  NUMBERS     : 4;
  BUDGET      : 1;
  PASS_CYCLES : 6;          -- LBITS x MEMBERS + 2
  MESSAGES    : 18;         -- choices of one member's message

  -- Spec changes, 1 applies the change
  FWD_ENTRY   : 1;
  FWD_UPDATE  : 1;
  FWD_EXPIRY  : 1;
  SK_BYPASS   : 1;
  PIN_NEXT    : 1;
  SYNC_FIT    : 1;
  SERIAL_MAX  : 1;
  STALL_BOUND : 1;

  -- Epochs and numbers of a member are kept relative to its entry, which is
  -- exact only with the serial order above
  NORMALIZE   : SERIAL_MAX;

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
  delta_t  : -KMAX..KMAX;

  entry_t : record
    state   : state_t;
    epoch   : number_t;
    seq     : number_t;
    a_valid : boolean;
    a       : value_t;
    o_valid : boolean;
    o       : value_t;
    d       : value_t;
    k       : count_t;
  end;

  table_t : array [member_t] of entry_t;

  update_t : record
    valid  : boolean;
    member : member_t;
    kind   : kind_t;
    epoch  : number_t;
    seq    : number_t;
    d      : value_t;
    entry  : entry_t;
  end;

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
  hold         : boolean;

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
  stalls       : 0..MEMBERS*BUDGET;
  budget       : array [member_t] of budget_t;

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

function target(d : value_t; l : level_t) : value_t;
var t : 0..LMAX;
begin
  t := d;
  if l < t then t := l; endif;
  if t < FLOOR then t := FLOOR; endif;
  if t > CAP then t := CAP; endif;
  return t;
end;

function counted(e : entry_t) : count_t;
var k : count_t;
begin
  switch e.state
  case ABSENT, SYNCING:
    return KMAX;
  case ACTIVE:
    k := 0;
    if e.a_valid then k := e.a; endif;
    if e.o_valid & e.o > k then k := e.o; endif;
    return k;
  case EXPIRED:
    -- FB, every floor being FLOOR
    if e.a_valid then return FLOOR; endif;
    return KMAX;
  endswitch;
end;

function total(t : table_t) : 0..MEMBERS*KMAX;
var n : 0..MEMBERS*KMAX;
begin
  n := 0;
  for s : member_t do n := n + t[s].k; endfor;
  return n;
end;

function unsettled(t : table_t) : boolean;
begin
  return exists s : member_t do t[s].state = ABSENT | t[s].state = SYNCING endexists;
end;

-- Serial order over the wrapping numbers, a later than b
function later(a : number_t; b : number_t) : boolean;
begin
  return (a + NUMBERS - b) % NUMBERS >= 1 & (a + NUMBERS - b) % NUMBERS < NUMBERS / 2;
end;

-- SBX_BOARD values written, 3, 4 and 6
function board(n : 3..5) : power_t;
begin
  if n = 5 then return 6; endif;
  return n;
end;

-- Message choices, per member JOIN 0-3, REPORT 4-7, LEAVE 8-9, ACK 10-17
function msg_member(n : 0..MEMBERS*MESSAGES) : pick_t;
begin
  return n / MESSAGES;
end;

function msg_kind(n : 0..MEMBERS*MESSAGES) : kind_t;
var r : 0..MESSAGES-1;
begin
  r := n % MESSAGES;
  if r < 4 then return JOIN; endif;
  if r < 8 then return REPORT; endif;
  if r < 10 then return LEAVE; endif;
  return ACK;
end;

function msg_field(n : 0..MEMBERS*MESSAGES) : 0..7;
var r : 0..MESSAGES-1;
begin
  r := n % MESSAGES;
  if r < 4 then return r; endif;
  if r < 8 then return r - 4; endif;
  if r < 10 then return r - 8; endif;
  return r - 10;
end;

procedure start_epoch(var e : entry_t; msg_epoch : number_t);
var base : number_t;
begin
  if e.state = ABSENT then
    base := msg_epoch;
  elsif SERIAL_MAX = 1 then
    -- spec change: "higher" of two epochs is taken in serial order, so a
    -- JOIN of the epoch before the stored one still starts a new epoch
    base := e.epoch;
    if later(msg_epoch, e.epoch) then base := msg_epoch; endif;
  else
    base := e.epoch;
    if msg_epoch > base then base := msg_epoch; endif;
  endif;
  assert e.state = ABSENT | (base + 1) % NUMBERS != e.epoch
    "new epoch equals the stored epoch";
  e.epoch := (base + 1) % NUMBERS;
  e.state := SYNCING;
  e.seq := 0;
  e.a_valid := false;
  undefine e.a;
  e.o_valid := false;
  undefine e.o;
end;

procedure normalize();
var de : number_t;
var ds : number_t;
begin
  for s : member_t do
    de := tab[s].epoch;
    ds := tab[s].seq;
    tab[s].epoch := 0;
    tab[s].seq := 0;
    if upd.valid & upd.member = s then
      upd.epoch := (upd.epoch + NUMBERS - de) % NUMBERS;
      if upd.kind = ACK then upd.seq := (upd.seq + NUMBERS - ds) % NUMBERS; endif;
      upd.entry.epoch := (upd.entry.epoch + NUMBERS - de) % NUMBERS;
      upd.entry.seq := (upd.entry.seq + NUMBERS - ds) % NUMBERS;
    endif;
    if grant_q.valid & grant_q.member = s then
      grant_q.epoch := (grant_q.epoch + NUMBERS - de) % NUMBERS;
      grant_q.seq := (grant_q.seq + NUMBERS - ds) % NUMBERS;
    endif;
    -- the record of grants issued is dropped with the epoch they belong to
    if !isundefined(issued_epoch[s]) then
      if issued_epoch[s] = de then
        issued_epoch[s] := 0;
        issued_next[s] := (issued_next[s] + NUMBERS - ds) % NUMBERS;
      else
        undefine issued_epoch[s];
        undefine issued_next[s];
      endif;
    endif;
  endfor;
end;

-- ============================================================================
-- Start state
-- ============================================================================

ruleset b : 3..5 do
startstate "reset"
  for s : member_t do
    tab[s].state := ABSENT;
    tab[s].epoch := 0;
    tab[s].seq := 0;
    tab[s].a_valid := false;
    undefine tab[s].a;
    tab[s].o_valid := false;
    undefine tab[s].o;
    tab[s].d := FLOOR;
    tab[s].k := KMAX;
    budget[s] := 0;
    undefine issued_epoch[s];
    undefine issued_next[s];
  endfor;
  sk := MEMBERS * KMAX;
  p_req := board(b);
  p_in := board(b);
  hold := false;
  upd.valid := false;
  undefine upd.member;
  undefine upd.kind;
  undefine upd.epoch;
  undefine upd.seq;
  undefine upd.d;
  undefine upd.entry;
  grant_q.valid := false;
  undefine grant_q.member;
  undefine grant_q.epoch;
  undefine grant_q.seq;
  undefine grant_q.grant;
  phase := IDLE;
  undefine cycles;
  undefine bit;
  undefine fill_member;
  undefine level;
  undefine partial;
  undefine p_fill;
  undefine visit;
  undefine stalls;
endstartstate;
endruleset;

-- ============================================================================
-- One cycle
-- ============================================================================
--
-- msg is the member message taken in cycle m, or none. Its field bit 0 picks
-- DEMAND, bit 1 an epoch one behind and bit 2 an ACK of the grant before the
-- last one. lapse is a member whose lease timer runs out, and event is none
-- (0), the period boundary (1), the end of the reset hold (2) or a write of
-- SBX_BOARD (3 to 5).

ruleset msg : 0..MEMBERS*MESSAGES; lapse : pick_t; event : 0..5 do
alias
  src   : msg_member(msg);
  kind  : msg_kind(msg);
  field : msg_field(msg)
do
rule "cycle"
  (src != MEMBERS ->
       (phase != IDLE -> budget[src] < BUDGET)
     -- an ACK of the outstanding grant only once its beat has left
     & ((kind = ACK & field < 2 & tab[src].o_valid)
        -> !(grant_q.valid & grant_q.member = src)))
  & (lapse != MEMBERS ->
       ((tab[lapse].state = ACTIVE | tab[lapse].state = SYNCING)
        & !(upd.valid & upd.member = lapse)))
  & (event = 1 -> phase = IDLE)
  & (event = 2 -> hold)
  & (phase = FILL -> src = MEMBERS)
  & (phase != IDLE -> (lapse = MEMBERS & event = 0))
  & ((kind = ACK | kind = LEAVE) -> field % 2 = 0)
==>
var
  old        : table_t;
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
  by_lapse   : array [member_t] of boolean;
  stalled    : boolean;
  issue      : boolean;
  raise      : boolean;
  fit        : boolean;
  sk_check   : -MEMBERS*KMAX..2*MEMBERS*KMAX;
  sk_next    : -3*KMAX..MEMBERS*KMAX+3*KMAX;
  pin_next   : power_t;
  next_q     : queued_t;
  others     : 0..MEMBERS*KMAX;
  trial      : level_t;
  sum        : 0..MEMBERS*CAP;
  snapshot   : entry_t;
  msg_epoch  : number_t;
  msg_seq    : number_t;
begin
  old := tab;
  upd_delta := 0;
  vis_delta := 0;
  lap_delta := 0;
  for m : member_t do
    by_update[m] := false;
    by_visit[m] := false;
    by_lapse[m] := false;
  endfor;
  issue := false;
  raise := false;
  fit := false;
  stalled := false;
  next_q.valid := false;
  undefine next_q.member;
  undefine next_q.epoch;
  undefine next_q.seq;
  undefine next_q.grant;

  -- Message update, cycle m+1
  if upd.valid then
    s := upd.member;
    e := upd.entry;
    k_old := e.k;
    e.d := upd.d;
    switch upd.kind
    case JOIN:
      start_epoch(e, upd.epoch);
    case REPORT:
      if e.state = ABSENT | e.state = EXPIRED then
        start_epoch(e, upd.epoch);
      endif;
    case ACK:
      if e.o_valid & upd.epoch = e.epoch & upd.seq = prev(e.seq) then
        e.a_valid := true;
        e.a := e.o;
        e.o_valid := false;
        undefine e.o;
        e.state := ACTIVE;
      endif;
    case LEAVE:
      e.state := EXPIRED;
      e.o_valid := false;
      undefine e.o;
    endswitch;
    e.k := counted(e);
    upd_delta := e.k - k_old;
    tab[s] := e;
    by_update[s] := true;
  endif;

  -- Grant visit, cycle w
  if phase = VISIT then
    v := visit;
    stalled := upd.valid & upd.member = v;
    if !stalled then
      e := old[v];
      w := target(e.d, level);
      if (e.state = SYNCING | e.state = ACTIVE) & !e.o_valid
         & (!e.a_valid | w != e.a) then
        sk_check := sk;
        if SK_BYPASS = 1 then
          -- spec change: the raise check reads SK as updated by a message of
          -- another member in cycle m+1 of the same cycle
          sk_check := sk + upd_delta;
        endif;
        if w < e.k then
          issue := true;
          if SYNC_FIT = 1 & e.k = KMAX then
            -- spec change: a member counted at K_max gets W[s] only if it
            -- fits beside the others, and its floor otherwise, because its
            -- ACK takes K[s] down to the grant without a check
            if sk_check - e.k + w > p_in then
              w := FLOOR;
            else
              fit := true;
              cover w > FLOOR "grant above the floor to a member at K_max";
            endif;
          endif;
        elsif w > e.k then
          if !(hold & unsettled(old)) & sk_check - e.k + w <= p_in then
            issue := true;
            raise := true;
            cover true "raise";
          endif;
        endif;
        if issue then
          if !isundefined(issued_epoch[v]) then
            if issued_epoch[v] = e.epoch then
              assert e.seq = issued_next[v] "grant number issued twice in one epoch";
            endif;
          endif;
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
            vis_delta := w - e.k;
            e.k := w;
          endif;
          tab[v] := e;
          by_visit[v] := true;
        endif;
      endif;
    endif;
  endif;

  -- Lease expiry, deferred while the entry is written in this cycle
  if lapse != MEMBERS then
    if !by_update[lapse] & !by_visit[lapse] then
      e := tab[lapse];
      k_old := e.k;
      e.state := EXPIRED;
      e.o_valid := false;
      undefine e.o;
      e.k := counted(e);
      lap_delta := e.k - k_old;
      tab[lapse] := e;
      by_lapse[lapse] := true;
    endif;
  endif;

  -- SK, with every change of the cycle
  sk_next := sk + upd_delta + vis_delta + lap_delta;
  assert sk_next >= 0 & sk_next <= MEMBERS * KMAX "SK out of range";

  -- P_board
  pin_next := p_in;
  if PIN_NEXT = 1 then
    -- spec change: a lower P_board goes in force on the SK written in the
    -- same cycle, so a raise of that cycle is included
    if p_req < p_in & sk_next <= p_req then pin_next := p_req; endif;
  else
    if p_req < p_in & sk <= p_req then pin_next := p_req; endif;
  endif;
  if event >= 3 then
    p_req := board(event);
    if p_req > p_in then pin_next := p_req; endif;
  endif;

  -- Check of the grant against the table it is applied to
  if raise | fit then
    others := 0;
    for m : member_t do
      if m != visit then others := others + tab[m].k; endif;
    endfor;
    assert others + w <= pin_next "grant applied to a state it was not checked against";
  endif;

  if pin_next < p_in then
    cover true "P_in lowered";
  endif;
  sk := sk_next;
  p_in := pin_next;

  -- Grant beat, cycle w+1
  grant_q := next_q;

  -- Message taken, cycle m
  if src != MEMBERS then
    snapshot := old[src];
    if by_visit[src] then
      cover true "message taken in the cycle of its member's visit";
      snapshot.k := tab[src].k;
      if FWD_ENTRY = 1 then
        -- spec change: O and SEQ written by the grant visit are forwarded too
        snapshot := tab[src];
      endif;
    endif;
    if by_update[src] then
      cover true "messages of one member back to back";
    endif;
    if by_lapse[src] then
      cover true "message taken in the cycle of its member's expiry";
    endif;
    if by_update[src] & FWD_UPDATE = 1 then
      -- spec change: the update of the member's previous message is forwarded
      snapshot := tab[src];
    endif;
    if by_lapse[src] & FWD_EXPIRY = 1 then
      -- spec change: a lease expiry in cycle m is forwarded like a visit
      snapshot := tab[src];
    endif;
    msg_epoch := old[src].epoch;
    if field % 4 >= 2 then msg_epoch := prev(msg_epoch); endif;
    msg_seq := prev(old[src].seq);
    if field >= 4 then msg_seq := prev(msg_seq); endif;
    upd.valid := true;
    upd.member := src;
    upd.kind := kind;
    upd.epoch := msg_epoch;
    if kind = ACK then
      upd.seq := msg_seq;
    else
      undefine upd.seq;
    endif;
    if kind = ACK | kind = LEAVE then
      upd.d := old[src].d;
    elsif field % 2 = 0 then
      upd.d := 1;
    else
      upd.d := 3;
    endif;
    upd.entry := snapshot;
    if phase != IDLE then budget[src] := budget[src] + 1; endif;
  else
    upd.valid := false;
    undefine upd.member;
    undefine upd.kind;
    undefine upd.epoch;
    undefine upd.seq;
    undefine upd.d;
    undefine upd.entry;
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
    sum := partial + target(old[fill_member].d, trial);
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
    undefine p_fill;
    phase := VISIT;
    visit := 0;
    stalls := 0;
  case VISIT:
    cycles := cycles + 1;
    if stalled then
      cover true "visit stalled";
      stalls := stalls + 1;
    elsif visit = MEMBERS - 1 then
      if STALL_BOUND = 1 then
        -- spec change: the visits take N cycles plus one per message of the
        -- visited member in cycle m+1, bounded by the member message rates
        assert cycles <= PASS_CYCLES + MEMBERS + MEMBERS * BUDGET
          "pass and visits over their cycle bound";
      else
        assert cycles <= PASS_CYCLES + MEMBERS "pass and visits over their cycle bound";
      endif;
      phase := IDLE;
      undefine cycles;
      undefine bit;
      undefine fill_member;
      undefine level;
      undefine partial;
      undefine p_fill;
      undefine visit;
      undefine stalls;
      for m : member_t do budget[m] := 0; endfor;
    else
      visit := visit + 1;
    endif;
  endswitch;

  -- A is dead once EXPIRED, only its flag selects FB
  for m : member_t do
    if tab[m].state = EXPIRED & tab[m].a_valid then undefine tab[m].a; endif;
  endfor;

  if NORMALIZE = 1 then
    normalize();
  endif;
end;
endalias;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "SK equals the sum of K"
  sk = total(tab);

invariant "SK within P_in while every member is ACTIVE"
  (forall s : member_t do tab[s].state = ACTIVE endforall) -> sk <= p_in;

invariant "K at least the counted value"
  forall s : member_t do tab[s].k >= counted(tab[s]) endforall;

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
