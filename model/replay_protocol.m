-- Replay protocol of Redgum-LL, message level, one direction of data.
--
-- Sender S keeps replay rows, the side store, the selective resend queue and
-- the go-back-N pointer. Receiver R keeps the release pointer, hold slots
-- tagged by sequence number and the nak state. R returns link payloads
-- (cumulative ack plus one message) on the reverse channel. Both channels are
-- FIFO, bounded and lossy. A bad forward flit is a lost one, followed by a
-- nak of the expected number, which the receiver may send at any time.
--
-- Scaled from the design: 4-bit sequence numbers instead of 10, R = 4 replay
-- rows, H = 4 hold slots, span limit 8 instead of 512.
--
-- Each data flit carries a ghost tag, its absolute number modulo 2*SEQ, and a
-- ghost age, the number of sender link-downs since it was sent. The receiver
-- sees only tag % SEQ. Delivery checks the tag against a delivered-count ghost,
-- so a flit from an earlier wrap or an earlier session is caught.
--
-- DATA_LIMIT bounds the new flits per session and MAX_DOWNS the spontaneous
-- link-downs, so that a run ends within five minutes (README.rst).
--
-- DISTANCE_RULE = false removes the hold-slot distance rule and gives the
-- counterexample recorded in README.rst: a held-range ack frees a held flit
-- at the sender, the flit H numbers after it arrives and takes its slot, and
-- a flit that no end keeps is still needed.
--
-- ACK_COMMIT = true makes the cumulative ack the commit point, the first
-- number after the release pointer that is neither delivered nor held, so it
-- runs ahead of the release pointer during a release backlog, and measures
-- the duplicate test from it, the point from which the sender's span is
-- measured. A held range names the commit point or the highest missing
-- number, with the last of the run of held numbers after it, and the sender
-- resends a missing number so named that is neither queued nor in the side
-- store, which repairs a lost nak. ACK_COMMIT = false is the earlier rule:
-- the ack is the release pointer and a held range names only it.
--
-- EPOCH_RULE = false goes back to a one-bit heard flag in init and to taking
-- any good non-init flit after a good init flit as the partner's answer, and
-- gives counterexamples 1 and 2 of README.rst.

const
  SEQ: 16;                -- sequence space
  HALF: 8;                -- duplicate test window
  TAGS: 32;               -- ghost data tags
  R_ROWS: 4;              -- replay rows, indexed by sequence % R_ROWS
  H_SLOTS: 4;             -- hold slots, indexed by sequence % H_SLOTS
  SPAN: 8;                -- newest - oldest unacknowledged < SPAN
  SIDE: 2;                -- side store entries
  QLEN: 2;                -- selective resend queue
  FCH: 2;                 -- forward channel length
  RCH: 2;                 -- reverse channel length
  HOLD_ROOM: 2;           -- free slots needed to hold a flit above the range
  DATA_LIMIT: 3;          -- new flits per session, 0 for no limit
  MAX_DOWNS: 1;           -- spontaneous link-downs (reset, init timeout)
  AGE_MAX: 3;             -- 2 * MAX_DOWNS + 1
  DISTANCE_RULE: true;    -- hold only if distance from release pointer < H
  EPOCH_RULE: true;       -- init answer must echo the current init epoch
  ACK_COMMIT: true;       -- ack and held range start at the first number not held
  CHECK_LIVENESS: false;  -- false leaves only rumur's deadlock check

type
  seq_t: 0..SEQ-1;
  tag_t: 0..TAGS-1;
  dist_t: 0..SEQ-1;
  age_t: 0..AGE_MAX;
  link_t: enum { L_INIT, L_ACTIVE };
  fkind_t: enum { F_INIT, F_DATA, F_NOP };
  pkind_t: enum { P_INIT, P_LP };
  msg_t: enum { M_NONE, M_SEL, M_GBN, M_HELD };

  flit_t: record
    kind: fkind_t;
    heard: boolean;       -- init only
    imsg: boolean;        -- non-init flit carries a link-init message
    ep: boolean;          -- init message: sender's epoch
    echo: boolean;        -- init message: partner epoch heard, with heard
    tag: tag_t;           -- data only, R reads tag % SEQ
    age: age_t;           -- ghost
  end;

  lp_t: record
    kind: pkind_t;
    heard: boolean;       -- init only
    imsg: boolean;        -- non-init payload carries a link-init message
    ep: boolean;          -- init message
    echo: boolean;        -- init message, with heard
    ack: seq_t;           -- next expected
    msg: msg_t;
    a: seq_t;             -- nak number, or held-range missing number
    b: seq_t;             -- held-range highest held
    age: age_t;           -- ghost, sender sessions since R paired
  end;

  sender_t: record
    link: link_t;
    ep: boolean;          -- toggles on every entry into init
    heard: boolean;
    pep: boolean;         -- partner epoch, with heard
    seen: boolean;        -- first good non-init flit arrived since active
    next: tag_t;
    base: tag_t;          -- oldest unacknowledged
    row: array[0..R_ROWS-1] of tag_t;      -- undefined when free
    side: array[0..SIDE-1] of tag_t;       -- undefined when free
    q: array[0..QLEN-1] of seq_t;
    qn: 0..QLEN;
    gbn_on: boolean;
    gbn_ptr: tag_t;
  end;

  receiver_t: record
    link: link_t;
    ep: boolean;
    heard: boolean;
    pep: boolean;
    seen: boolean;
    deliv: tag_t;         -- ghost delivered count, rp = deliv % SEQ
    slot: array[0..H_SLOTS-1] of tag_t;    -- undefined when empty
    dropped: boolean;     -- a newer flit was dropped, go-back-N nak due
    peer_age: age_t;      -- ghost, undefined until paired
  end;

var
  S: sender_t;
  Rx: receiver_t;
  fch: array[0..FCH-1] of flit_t;
  fn: 0..FCH;
  rch: array[0..RCH-1] of lp_t;
  rn: 0..RCH;
  downs: 0..MAX_DOWNS;    -- ghost budget
  delivered_now: boolean; -- ghost, last rule delivered a flit
  newcount: 0..DATA_LIMIT;  -- ghost, new flits this session
  -- Both ends number from zero after init. Between the first and the second
  -- end's reset, zero holds where that shared zero lies in the rotated frame.
  zero: tag_t;
  zs: boolean;
  zr: boolean;

-- ARITHMETIC
function sq(t: tag_t): seq_t;
begin
  return t % SEQ;
end;

function dseq(x: seq_t; y: seq_t): dist_t;
begin
  return (x - y + SEQ) % SEQ;
end;

function dtag(x: tag_t; y: tag_t): tag_t;
begin
  return (x - y + TAGS) % TAGS;
end;

function addt(x: tag_t; k: 0..TAGS): tag_t;
begin
  return (x + k) % TAGS;
end;

-- SENDER HELPERS
function s_stored(t: tag_t): boolean;
begin
  if !isundefined(S.row[t % R_ROWS]) then
    if S.row[t % R_ROWS] = t then
      return true;
    endif;
  endif;
  for i: 0..SIDE-1 do
    if !isundefined(S.side[i]) then
      if S.side[i] = t then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- tag of a received sequence number, relative to the oldest unacknowledged
function s_tag(s: seq_t): tag_t;
begin
  return addt(S.base, dseq(s, sq(S.base)));
end;

function s_outstanding(): tag_t;
begin
  return dtag(S.next, S.base);
end;

-- RECEIVER HELPERS
function r_rp(): seq_t;
begin
  return sq(Rx.deliv);
end;

-- slot at distance d from the release pointer holds that number
function r_has(d: dist_t): boolean;
var s: seq_t;
begin
  s := (r_rp() + d) % SEQ;
  if isundefined(Rx.slot[s % H_SLOTS]) then
    return false;
  endif;
  return sq(Rx.slot[s % H_SLOTS]) = s;
end;

-- distance of the commit point from the release pointer
function r_commit(): dist_t;
var c: dist_t;
begin
  c := 0;
  if ACK_COMMIT then
    while c + 1 < HALF & r_has(c) do
      c := c + 1;
    endwhile;
  endif;
  return c;
end;

function r_holding(): boolean;
begin
  for i: 0..H_SLOTS-1 do
    if !isundefined(Rx.slot[i]) then
      return true;
    endif;
  endfor;
  return false;
end;

function r_free(): 0..H_SLOTS;
var n: 0..H_SLOTS;
begin
  n := 0;
  for i: 0..H_SLOTS-1 do
    if isundefined(Rx.slot[i]) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- one past the highest held distance
function r_hi(): dist_t;
var h: dist_t;
    d: dist_t;
begin
  h := 0;
  for i: 0..H_SLOTS-1 do
    if !isundefined(Rx.slot[i]) then
      d := dseq(sq(Rx.slot[i]), r_rp());
      if d + 1 > h then
        h := d + 1;
      endif;
    endif;
  endfor;
  return h;
end;

-- committed at the receiver: delivered or held
function r_committed(t: tag_t): boolean;
var back: tag_t;
begin
  back := dtag(Rx.deliv, t);
  if back >= 1 & back <= SPAN then
    return true;
  endif;
  if !isundefined(Rx.slot[sq(t) % H_SLOTS]) then
    return Rx.slot[sq(t) % H_SLOTS] = t;
  endif;
  return false;
end;

-- receiver paired with the sender's current session
function r_paired(): boolean;
begin
  if Rx.link != L_ACTIVE | !Rx.seen | S.link != L_ACTIVE then
    return false;
  endif;
  return Rx.peer_age = 0;
end;

-- CHANNELS
procedure fpush(f: flit_t);
begin
  fch[fn] := f;
  fn := fn + 1;
end;

procedure fpop();
begin
  for i: 0..FCH-1 do
    if i + 1 < FCH then
      fch[i] := fch[i+1];
    endif;
  endfor;
  undefine fch[FCH-1];
  fn := fn - 1;
end;

procedure rpush(p: lp_t);
begin
  rch[rn] := p;
  rn := rn + 1;
end;

procedure rpop();
begin
  for i: 0..RCH-1 do
    if i + 1 < RCH then
      rch[i] := rch[i+1];
    endif;
  endfor;
  undefine rch[RCH-1];
  rn := rn - 1;
end;

-- LINK DOWN
procedure s_reset();
begin
  S.link := L_INIT;
  S.ep := !S.ep;
  S.heard := false;
  undefine S.pep;
  undefine S.seen;
  S.next := 0;
  S.base := 0;
  undefine S.row;
  undefine S.side;
  undefine S.q;
  S.qn := 0;
  S.gbn_on := false;
  undefine S.gbn_ptr;
end;

procedure r_reset();
begin
  Rx.link := L_INIT;
  Rx.ep := !Rx.ep;
  Rx.heard := false;
  undefine Rx.pep;
  undefine Rx.seen;
  Rx.deliv := 0;
  undefine Rx.slot;
  Rx.dropped := false;
  undefine Rx.peer_age;
end;

-- every flit and payload in flight, and R's pairing, is one session older
procedure s_down();
var v: tag_t;
begin
  if isundefined(zero) then
    v := S.base;
  else
    v := zero;
  endif;
  s_reset();
  S.next := v;
  S.base := v;
  zero := v;
  zs := true;
  if zr then
    undefine zero;
    zs := false;
    zr := false;
  endif;
  newcount := 0;
  for i: 0..FCH-1 do
    if !isundefined(fch[i].age) then
      if fch[i].age = AGE_MAX then
        Error "age bound too small";
      endif;
      fch[i].age := fch[i].age + 1;
    endif;
  endfor;
  for i: 0..RCH-1 do
    if !isundefined(rch[i].age) then
      if rch[i].age = AGE_MAX then
        Error "age bound too small";
      endif;
      rch[i].age := rch[i].age + 1;
    endif;
  endfor;
  if !isundefined(Rx.peer_age) then
    if Rx.peer_age = AGE_MAX then
      Error "age bound too small";
    endif;
    Rx.peer_age := Rx.peer_age + 1;
  endif;
end;

procedure r_down();
var v: tag_t;
begin
  if isundefined(zero) then
    v := Rx.deliv;
  else
    v := zero;
  endif;
  r_reset();
  Rx.deliv := v;
  zero := v;
  zr := true;
  if zs then
    undefine zero;
    zs := false;
    zr := false;
  endif;
end;

-- SENDER FREE
procedure s_free(t: tag_t);
begin
  if r_paired() then
    Assert r_committed(t) "row freed before the receiver committed its flit";
  endif;
  if !isundefined(S.row[t % R_ROWS]) then
    if S.row[t % R_ROWS] = t then
      undefine S.row[t % R_ROWS];
    endif;
  endif;
  for i: 0..SIDE-1 do
    if !isundefined(S.side[i]) then
      if S.side[i] = t then
        undefine S.side[i];
      endif;
    endif;
  endfor;
end;

procedure s_init_msg(var f: flit_t);
begin
  f.imsg := !S.seen;
  if !S.seen then
    f.ep := S.ep;
    f.echo := S.pep;
  endif;
end;

procedure s_send_data(t: tag_t);
var f: flit_t;
begin
  undefine f;
  s_init_msg(f);
  f.kind := F_DATA;
  f.tag := t;
  f.age := 0;
  fpush(f);
end;

-- SENDER RECEIVES A LINK PAYLOAD
procedure s_take_lp(p: lp_t);
var da: dist_t;
    dn: tag_t;
    d1: dist_t;
    d2: dist_t;
    t: tag_t;
    inq: boolean;
begin
  dn := s_outstanding();

  -- cumulative ack
  da := dseq(p.ack, sq(S.base));
  if da > dn then
    Error "ack beyond the newest flit sent";
  endif;
  for k: 0..SPAN-1 do
    if k < da then
      s_free(addt(S.base, k));
    endif;
  endfor;
  if da > 0 then
    S.base := addt(S.base, da);
  endif;
  dn := s_outstanding();

  switch p.msg
  case M_SEL:
    d1 := dseq(p.a, sq(S.base));
    if d1 < dn then
      t := addt(S.base, d1);
      inq := false;
      for i: 0..QLEN-1 do
        if i < S.qn then
          if S.q[i] = p.a then
            inq := true;
          endif;
        endif;
      endfor;
      -- a full queue drops the request, the receiver repeats it
      if s_stored(t) & !inq & S.qn < QLEN then
        S.q[S.qn] := p.a;
        S.qn := S.qn + 1;
      endif;
    endif;
  case M_GBN:
    d1 := dseq(p.a, sq(S.base));
    if d1 < dn then
      if !S.gbn_on then
        S.gbn_on := true;
        S.gbn_ptr := addt(S.base, d1);
      elsif dtag(S.gbn_ptr, S.base) > d1 then
        S.gbn_ptr := addt(S.base, d1);
      endif;
    endif;
  case M_HELD:
    d1 := dseq(p.a, sq(S.base));
    d2 := dseq(p.b, sq(S.base));
    if !ACK_COMMIT & d1 != 0 then
      Error "held-range missing number is not the cumulative ack";
    endif;
    if d2 <= d1 | d2 >= dn then
      Error "held range beyond the newest flit sent";
    endif;
    for k: 1..SPAN-1 do
      if k > d1 & k <= d2 then
        s_free(addt(S.base, k));
      endif;
    endfor;
    -- a missing flit neither queued nor in the side store had its nak
    -- lost; the design does this for the oldest unacknowledged flit only
    if ACK_COMMIT then
      t := addt(S.base, d1);
      inq := false;
      for i: 0..QLEN-1 do
        if i < S.qn then
          if S.q[i] = p.a then
            inq := true;
          endif;
        endif;
      endfor;
      for i: 0..SIDE-1 do
        if !isundefined(S.side[i]) then
          if S.side[i] = t then
            inq := true;
          endif;
        endif;
      endfor;
      if s_stored(t) & !inq & S.qn < QLEN then
        S.q[S.qn] := p.a;
        S.qn := S.qn + 1;
      endif;
    endif;
  else
  endswitch;
end;

-- RECEIVER DELIVERY
procedure r_deliver(t: tag_t);
begin
  Assert t = Rx.deliv "delivered out of order, twice or from another wrap";
  Rx.deliv := addt(Rx.deliv, 1);
  delivered_now := true;
end;

-- RECEIVER TAKES A GOOD DATA FLIT
procedure r_take_data(f: flit_t);
var s: seq_t;
    d: dist_t;
    i: 0..H_SLOTS-1;
    hd: dist_t;
    ok: boolean;
begin
  s := sq(f.tag);
  d := dseq(s, r_rp());
  -- older than the commit point, duplicate; a flit of this session must
  -- really be delivered or held
  if dseq(s, (r_rp() + r_commit()) % SEQ) >= HALF then
    if r_paired() & f.age = Rx.peer_age then
      Assert r_committed(f.tag) "new flit taken for a duplicate";
    endif;
    return;
  endif;
  Assert f.age = Rx.peer_age "flit from another session taken";
  if d = 0 & !r_holding() then
    r_deliver(f.tag);
    return;
  endif;
  hd := r_hi();

  -- distance test first: the slot of a flit H or more ahead can be the
  -- release-pending slot of the expected number
  if DISTANCE_RULE & d >= H_SLOTS then
    Rx.dropped := true;
    return;
  endif;

  i := s % H_SLOTS;
  if !isundefined(Rx.slot[i]) then
    if sq(Rx.slot[i]) = s then
      Assert Rx.slot[i] = f.tag "duplicate carries other data";
      return;               -- already held, duplicate
    endif;
    if DISTANCE_RULE then
      Error "arrival finds its hold slot taken by another number";
    endif;
    -- without the distance rule a slot is found by index alone, and the
    -- arrival takes it
    Rx.slot[i] := f.tag;
    return;
  endif;
  if d = 0 | d < hd then
    ok := true;             -- fills a hole
  else
    ok := r_free() >= HOLD_ROOM;
  endif;
  if ok then
    Rx.slot[i] := f.tag;
  else
    Rx.dropped := true;
  endif;
end;

-- RECEIVER LINK PAYLOAD
procedure r_build_lp(var p: lp_t);
var k: dist_t;
    c: dist_t;
begin
  undefine p;
  c := r_commit();
  p.kind := P_LP;
  p.ack := (r_rp() + c) % SEQ;
  p.msg := M_NONE;
  p.imsg := !Rx.seen;
  if Rx.seen then
    p.age := Rx.peer_age;
  else
    -- the link-init message takes the message field
    p.ep := Rx.ep;
    p.echo := Rx.pep;
    return;
  endif;
end;

-- distance of the first held number after the highest missing one, 0 if
-- nothing is missing below the highest held number
function r_top(): dist_t;
var t: dist_t;
begin
  t := 0;
  for d: 1..HALF-1 do
    if d < r_hi() & !r_has(d - 1) then
      t := d;
    endif;
  endfor;
  return t;
end;

-- held range after the missing number at distance g from the release
-- pointer, up to the last of the run of held numbers after it
function r_gap_ok(g: dist_t): boolean;
begin
  if !Rx.seen | g + 1 >= HALF then
    return false;
  endif;
  if !ACK_COMMIT & g != 0 then
    return false;
  endif;
  if r_has(g) | !r_has(g + 1) then
    return false;
  endif;
  -- the design names the commit point or the highest missing number
  return g = r_commit() | g + 1 = r_top();
end;

procedure r_add_held(var p: lp_t; g: dist_t);
var k: dist_t;
begin
  k := g + 1;
  while k + 1 < HALF & r_has(k + 1) do
    k := k + 1;
  endwhile;
  p.msg := M_HELD;
  p.a := (r_rp() + g) % SEQ;
  p.b := (r_rp() + k) % SEQ;
end;

-- Queued naks for flits already acknowledged are dropped from the state,
-- because the scheduler skips them without using a slot.
procedure s_scrub();
var n: 0..QLEN;
    nq: array[0..QLEN-1] of seq_t;
    d: dist_t;
begin
  n := 0;
  undefine nq;
  for i: 0..QLEN-1 do
    if i < S.qn then
      d := dseq(S.q[i], sq(S.base));
      if d < s_outstanding() then
        if s_stored(addt(S.base, d)) then
          nq[n] := S.q[i];
          n := n + 1;
        endif;
      endif;
    endif;
  endfor;
  S.q := nq;
  S.qn := n;
end;

-- SYMMETRY
-- The protocol depends only on differences of numbers, so every state is
-- rotated to put the sender's oldest unacknowledged number at zero.
function rot_t(x: tag_t; k: tag_t): tag_t;
begin
  return (x - k + TAGS) % TAGS;
end;

function rot_s(x: seq_t; k: tag_t): seq_t;
begin
  return (x - (k % SEQ) + SEQ) % SEQ;
end;

procedure normalize();
var k: tag_t;
    rows: array[0..R_ROWS-1] of tag_t;
    slots: array[0..H_SLOTS-1] of tag_t;
begin
  k := S.base;
  if k = 0 then
    return;
  endif;
  S.base := 0;
  if !isundefined(zero) then
    zero := rot_t(zero, k);
  endif;
  S.next := rot_t(S.next, k);
  -- rows and slots are indexed by number, so they move with it
  undefine rows;
  for i: 0..R_ROWS-1 do
    if !isundefined(S.row[i]) then
      rows[(i - (k % R_ROWS) + R_ROWS) % R_ROWS] := rot_t(S.row[i], k);
    endif;
  endfor;
  S.row := rows;
  for i: 0..SIDE-1 do
    if !isundefined(S.side[i]) then
      S.side[i] := rot_t(S.side[i], k);
    endif;
  endfor;
  for i: 0..QLEN-1 do
    if !isundefined(S.q[i]) then
      S.q[i] := rot_s(S.q[i], k);
    endif;
  endfor;
  if !isundefined(S.gbn_ptr) then
    S.gbn_ptr := rot_t(S.gbn_ptr, k);
  endif;
  Rx.deliv := rot_t(Rx.deliv, k);
  undefine slots;
  for i: 0..H_SLOTS-1 do
    if !isundefined(Rx.slot[i]) then
      slots[(i - (k % H_SLOTS) + H_SLOTS) % H_SLOTS] := rot_t(Rx.slot[i], k);
    endif;
  endfor;
  Rx.slot := slots;
  for i: 0..FCH-1 do
    if !isundefined(fch[i].tag) then
      fch[i].tag := rot_t(fch[i].tag, k);
    endif;
  endfor;
  for i: 0..RCH-1 do
    if !isundefined(rch[i].ack) then
      rch[i].ack := rot_s(rch[i].ack, k);
    endif;
    if !isundefined(rch[i].a) then
      rch[i].a := rot_s(rch[i].a, k);
    endif;
    if !isundefined(rch[i].b) then
      rch[i].b := rot_s(rch[i].b, k);
    endif;
  endfor;
end;

-- INIT
startstate
begin
  S.ep := true;
  Rx.ep := true;
  s_reset();
  r_reset();
  undefine fch;
  fn := 0;
  undefine rch;
  rn := 0;
  downs := 0;
  delivered_now := false;
  newcount := 0;
  undefine zero;
  zs := false;
  zr := false;
end;

-- SENDER RULES
rule "S sends init"
  S.link = L_INIT & fn < FCH
==>
var f: flit_t;
begin
  delivered_now := false;
  undefine f;
  f.kind := F_INIT;
  f.heard := S.heard;
  f.ep := S.ep;
  if S.heard then
    f.echo := S.pep;
  endif;
  f.age := 0;
  fpush(f);
  normalize();
  s_scrub();
end;

rule "S slot: selective resend or go-back-N"
  S.link = L_ACTIVE & fn < FCH & (S.qn > 0 | S.gbn_on)
==>
var t: tag_t;
    s: seq_t;
    sent: boolean;
    inside: boolean;
    placed: boolean;
begin
  delivered_now := false;
  sent := false;

  -- selective resend queue, entries acknowledged meanwhile are skipped
  while S.qn > 0 & !sent do
    s := S.q[0];
    for i: 0..QLEN-2 do
      if i + 1 < S.qn then
        S.q[i] := S.q[i+1];
      else
        undefine S.q[i];
      endif;
    endfor;
    undefine S.q[QLEN-1];
    S.qn := S.qn - 1;
    if dseq(s, sq(S.base)) < s_outstanding() then
      t := s_tag(s);
      if s_stored(t) then
        inside := false;
        for i: 0..SIDE-1 do
          if !isundefined(S.side[i]) then
            if S.side[i] = t then
              inside := true;
            endif;
          endif;
        endfor;
        if !inside then
          -- copy to the side store, which frees the row
          placed := false;
          for i: 0..SIDE-1 do
            if !placed & isundefined(S.side[i]) then
              S.side[i] := t;
              undefine S.row[t % R_ROWS];
              placed := true;
            endif;
          endfor;
        endif;
        s_send_data(t);
        sent := true;
      endif;
    endif;
  endwhile;

  -- go-back-N, skipping flits already acknowledged
  if !sent & S.gbn_on then
    while S.gbn_on & !s_stored(S.gbn_ptr) do
      S.gbn_ptr := addt(S.gbn_ptr, 1);
      if S.gbn_ptr = S.next then
        S.gbn_on := false;
        undefine S.gbn_ptr;
      endif;
    endwhile;
    if S.gbn_on then
      s_send_data(S.gbn_ptr);
      S.gbn_ptr := addt(S.gbn_ptr, 1);
      if S.gbn_ptr = S.next then
        S.gbn_on := false;
        undefine S.gbn_ptr;
      endif;
    endif;
  endif;
  normalize();
  s_scrub();
end;

rule "S slot: new flit"
  S.link = L_ACTIVE & fn < FCH & S.qn = 0 & !S.gbn_on
  & isundefined(S.row[S.next % R_ROWS]) & s_outstanding() < SPAN
  & (DATA_LIMIT = 0 | newcount < DATA_LIMIT)
==>
begin
  delivered_now := false;
  if DATA_LIMIT > 0 then
    newcount := newcount + 1;
  endif;
  S.row[S.next % R_ROWS] := S.next;
  s_send_data(S.next);
  S.next := addt(S.next, 1);
  normalize();
  s_scrub();
end;

-- NOPs matter here only as the answer to init: later ones carry nothing
-- for this direction of data
rule "S slot: NOP"
  S.link = L_ACTIVE & fn < FCH & S.qn = 0 & !S.gbn_on & !S.seen
==>
var f: flit_t;
begin
  delivered_now := false;
  undefine f;
  s_init_msg(f);
  f.kind := F_NOP;
  f.age := 0;
  fpush(f);
  normalize();
  s_scrub();
end;

rule "S replay timer expires"
  S.link = L_ACTIVE & S.base != S.next
==>
begin
  delivered_now := false;
  S.gbn_on := true;
  S.gbn_ptr := S.base;
  normalize();
  s_scrub();
end;

-- retrain: the channel loses everything in flight
rule "S replay count reaches its limit"
  S.link = L_ACTIVE & S.base != S.next
==>
begin
  delivered_now := false;
  S.gbn_on := true;
  S.gbn_ptr := S.base;
  undefine fch;
  fn := 0;
  undefine rch;
  rn := 0;
  normalize();
  s_scrub();
end;

rule "S receives"
  rn > 0
==>
var p: lp_t;
begin
  delivered_now := false;
  p := rch[0];
  rpop();
  if S.link = L_INIT then
    if p.kind = P_INIT then
      S.heard := true;
      S.pep := p.ep;
      if p.heard & (!EPOCH_RULE | p.echo = S.ep) then
        S.link := L_ACTIVE;
        S.seen := false;
      endif;
    elsif (EPOCH_RULE & p.imsg & p.echo = S.ep)
        | (!EPOCH_RULE & S.heard) then
      -- the partner's answer
      S.heard := true;
      if p.imsg then
        S.pep := p.ep;
      endif;
      S.link := L_ACTIVE;
      S.seen := true;
      s_take_lp(p);
    endif;
  else
    if p.kind = P_INIT then
      if S.seen then
        s_down();         -- partner was reset
      endif;
    else
      S.seen := true;
      s_take_lp(p);
    endif;
  endif;
  normalize();
  s_scrub();
end;

rule "S init timeout"
  S.link = L_ACTIVE & !S.seen & downs < MAX_DOWNS
==>
begin
  delivered_now := false;
  downs := downs + 1;
  s_down();
  normalize();
  s_scrub();
end;

rule "S reset"
  downs < MAX_DOWNS
==>
begin
  delivered_now := false;
  downs := downs + 1;
  s_down();
  normalize();
  s_scrub();
end;

-- RECEIVER RULES
rule "R sends init"
  Rx.link = L_INIT & rn < RCH
==>
var p: lp_t;
begin
  delivered_now := false;
  undefine p;
  p.kind := P_INIT;
  p.heard := Rx.heard;
  p.ep := Rx.ep;
  if Rx.heard then
    p.echo := Rx.pep;
  endif;
  rpush(p);
  normalize();
  s_scrub();
end;

-- g = H_SLOTS sends the ack alone, as most flits do between held ranges
ruleset g: 0..H_SLOTS do
  rule "R sends ack"
    Rx.link = L_ACTIVE & rn < RCH & (g = H_SLOTS | r_gap_ok(g))
  ==>
  var p: lp_t;
  begin
    delivered_now := false;
    r_build_lp(p);
    if g < H_SLOTS then
      r_add_held(p, g);
    endif;
    rpush(p);
    normalize();
    s_scrub();
  end;
endruleset;

-- A selective nak for any missing number below the highest held, or for the
-- expected number (a bad flit can arrive at any time). Sending again at any
-- time stands for the nak retry interval.
ruleset d: 0..H_SLOTS-1 do
  rule "R sends selective nak"
    Rx.link = L_ACTIVE & Rx.seen & rn < RCH & (d = 0 | d < r_hi()) & !r_has(d)
  ==>
  var p: lp_t;
  begin
    delivered_now := false;
    r_build_lp(p);
    p.msg := M_SEL;
    p.a := (r_rp() + d) % SEQ;
    undefine p.b;
    rpush(p);
    normalize();
    s_scrub();
  s_scrub();
  end;
endruleset;

-- go-back-N from the first number above the held range
rule "R sends go-back-N nak"
  Rx.link = L_ACTIVE & Rx.seen & rn < RCH & Rx.dropped
==>
var p: lp_t;
begin
  delivered_now := false;
  r_build_lp(p);
  p.msg := M_GBN;
  p.a := (r_rp() + r_hi()) % SEQ;
  undefine p.b;
  rpush(p);
  Rx.dropped := false;
  normalize();
  s_scrub();
end;

rule "R receives"
  fn > 0
==>
var f: flit_t;
begin
  delivered_now := false;
  f := fch[0];
  fpop();
  if Rx.link = L_INIT then
    if f.kind = F_INIT then
      Rx.heard := true;
      Rx.pep := f.ep;
      if f.heard & (!EPOCH_RULE | f.echo = Rx.ep) then
        Rx.link := L_ACTIVE;
        Rx.seen := false;
      endif;
    elsif (EPOCH_RULE & f.imsg & f.echo = Rx.ep)
        | (!EPOCH_RULE & Rx.heard) then
      -- the partner's answer
      Rx.heard := true;
      if f.imsg then
        Rx.pep := f.ep;
      endif;
      Rx.link := L_ACTIVE;
      Rx.seen := true;
      Rx.peer_age := f.age;
      if f.kind = F_DATA then
        r_take_data(f);
      endif;
    endif;
  else
    if f.kind = F_INIT then
      if Rx.seen then
        r_down();         -- partner was reset
      endif;
    else
      if !Rx.seen then
        Rx.seen := true;
        Rx.peer_age := f.age;
      endif;
      if f.kind = F_DATA then
        r_take_data(f);
      endif;
    endif;
  endif;
  normalize();
  s_scrub();
end;

rule "R releases a held flit"
  Rx.link = L_ACTIVE & r_has(0)
==>
var i: 0..H_SLOTS-1;
    t: tag_t;
begin
  delivered_now := false;
  i := r_rp() % H_SLOTS;
  t := Rx.slot[i];
  undefine Rx.slot[i];
  r_deliver(t);
  normalize();
  s_scrub();
end;

rule "R init timeout"
  Rx.link = L_ACTIVE & !Rx.seen & downs < MAX_DOWNS
==>
begin
  delivered_now := false;
  downs := downs + 1;
  r_down();
  normalize();
  s_scrub();
end;

rule "R reset"
  downs < MAX_DOWNS
==>
begin
  delivered_now := false;
  downs := downs + 1;
  r_down();
  normalize();
  s_scrub();
end;

-- CHANNEL RULES
-- Loss and corruption act on the head only. A flit lost further back is the
-- same as one lost on reaching the head, apart from the channel bound.
rule "forward flit lost"
  fn > 0
==>
begin
  delivered_now := false;
  fpop();
  normalize();
  s_scrub();
end;

rule "link payload lost"
  rn > 0
==>
begin
  delivered_now := false;
  rpop();
  normalize();
  s_scrub();
end;

-- PROPERTIES
invariant "span below the limit"
  S.link = L_ACTIVE -> s_outstanding() <= SPAN;

invariant "rows hold their own unacknowledged flits"
  forall i: 0..R_ROWS-1 do
    !isundefined(S.row[i]) ->
      (S.row[i] % R_ROWS = i & dtag(S.row[i], S.base) < s_outstanding())
  endforall;

-- the ack the receiver would send lies in the sender's span
invariant "receiver never ahead of the sender"
  r_paired() ->
    (dtag(addt(Rx.deliv, r_commit()), S.base) <= s_outstanding());

-- data ownership: every flit the receiver still needs is held or stored
invariant "needed flits are held or stored"
  r_paired() ->
    forall k: 0..SPAN-1 do
      (k < dtag(S.next, Rx.deliv)) ->
        (r_committed(addt(Rx.deliv, k)) | s_stored(addt(Rx.deliv, k)))
    endforall;

invariant "hold slots within distance"
  (Rx.link = L_ACTIVE & DISTANCE_RULE) ->
    forall i: 0..H_SLOTS-1 do
      !isundefined(Rx.slot[i]) -> dseq(sq(Rx.slot[i]), r_rp()) < H_SLOTS
    endforall;

-- progress: from every reachable state a delivery can still be reached, or,
-- with DATA_LIMIT, the receiver has delivered every flit of the session
liveness "a delivery is always reachable"
  !CHECK_LIVENESS | delivered_now
  | (DATA_LIMIT > 0 & newcount = DATA_LIMIT & r_paired() & Rx.deliv = S.next);
