-- Cycle-level model of the transmit slot scheduler and of the receive
-- sequencer pipeline of Redgum-LL. One rule is one clock cycle; the inputs of
-- the cycle are the ruleset parameters.
--
-- PART = 1 checks the transmit scheduler, PART = 2 the receive sequencer.
-- The two share nothing, so they are checked apart to keep the state small.
--
-- Transmit: a slot is decided at T1 (selective resend, then go-back-N, then
-- new data, then NOP). At T2 the replay row of the slot is either written
-- (new flit) or read (resend). Read data comes back at T3, where the flit
-- leaves and a selective resend is copied into the side store. Acks and naks
-- from the receive path land at the end of any cycle.
--
-- Receive: a flit arrives at R1, its words reach the unpacker input at R2 and
-- the sequencer decides at R4, when the CRC result and the sequence number
-- are known. While any hold slot is valid or a release is pending, the
-- unpacker input takes released flits instead of arrivals, and every good
-- arrival goes to its slot. The hold buffer has two single-port banks by
-- sequence parity and a one-flit write delay register. A release reads one
-- slot per cycle; the data reaches the unpacker input one cycle later and
-- its deliver decision two cycles after that.
--
-- The receive half also keeps the commit point (the ack: every number from
-- the release pointer up to it is held), the held-range run after it, and
-- the highest gap, with the register updates of the design: walks of one
-- number a cycle and jumps taken from the valid-slot count. Each held range
-- the design can build must name only held numbers, and the duplicate test,
-- measured from the commit point, must drop only flits already delivered,
-- held or on their way out.
--
-- DRAIN_FIRST = false lets a release read win its bank over the parked
-- write, as first planned; two same-parity holds in a row during a release
-- then find neither a bank nor the delay register (README.rst).

const
  PART: 1;
  SEQ: 16;
  HALF: 8;
  TAGS: 32;
  R_ROWS: 4;
  SIDE: 2;
  QLEN: 2;
  SPAN: 8;
  H_SLOTS: 4;
  HOLD_ROOM: 1;
  DRAIN_FIRST: true;      -- a parked write wins its bank over a release read
  CHECK_LIVENESS: false;  -- false leaves only rumur's deadlock check

type
  seq_t: 0..SEQ-1;
  tag_t: 0..TAGS-1;
  dist_t: 0..TAGS-1;
  slotk_t: enum { K_NONE, K_NOP, K_NEW, K_SEL, K_GBN };
  ev_t: enum { E_NONE, E_ACK, E_HELD, E_SEL, E_GBN };

  stage_t: record
    kind: slotk_t;
    tag: tag_t;           -- flit of the slot
    side: boolean;        -- source is the side store
    copy: 0..SIDE-1;      -- side entry that takes the read data
    src: 0..SIDE-1;       -- side entry read by a resend from the side store
    rdata: tag_t;         -- T3, data read at T2
  end;

  rxf_t: record
    good: boolean;
    tag: tag_t;           -- ghost data, the receiver sees tag % SEQ
    upk: boolean;         -- words went to the unpacker at R2
  end;

  rel_t: record
    tag: tag_t;           -- expected flit
    data: tag_t;          -- data read from the hold buffer
  end;

var
  -- TRANSMIT
  row_own: array[0..R_ROWS-1] of tag_t;   -- undefined when free
  ram: array[0..R_ROWS-1] of tag_t;       -- replay row contents
  side_own: array[0..SIDE-1] of tag_t;
  side_data: array[0..SIDE-1] of tag_t;
  next: tag_t;
  base: tag_t;
  q: array[0..QLEN-1] of tag_t;
  qn: 0..QLEN;
  gbn_on: boolean;
  gbn_ptr: tag_t;
  t2: stage_t;
  t3: stage_t;
  sent_new: boolean;      -- ghost, a new flit left this cycle
  hacked: array[0..SPAN-1] of boolean;  -- ghost, freed by a held range, from base
  sent: tag_t;            -- ghost, first flit not yet out of T3

  -- RECEIVE
  r1: rxf_t;              -- arrival
  r2: rxf_t;
  r3: rxf_t;
  r4: rxf_t;              -- decision
  deliv: tag_t;           -- delivered count, ghost data check
  rel_ptr: tag_t;         -- next number to release
  slot_valid: array[0..H_SLOTS-1] of tag_t;  -- tag held, undefined when empty
  bank: array[0..1] of array[0..H_SLOTS/2-1] of tag_t;
  wdelay: tag_t;          -- delayed write, undefined when empty
  rd: rel_t;              -- read issued last cycle, data this cycle
  u3: rel_t;              -- released flit at R3
  u4: rel_t;              -- released flit at R4
  uin: boolean;           -- ghost, the R2 unpacker input held a release
  commit: tag_t;          -- first number after rel_ptr not held
  run: tag_t;             -- last of the run of held numbers after commit
  top_valid: boolean;
  top_gap: tag_t;         -- highest missing number below the highest held
  hi0: dist_t;            -- highest held distance at the start of the cycle
  dnow: boolean;          -- an arrival was delivered this cycle
  hold_tag: tag_t;        -- flit held this cycle, undefined if none
  hold_beyond: boolean;   -- it opened a new gap above the highest held
  rel_now: tag_t;         -- flit read for release this cycle, if any
  dropped: boolean;
  delivered_now: boolean;

-- ARITHMETIC
function dtag(x: tag_t; y: tag_t): dist_t;
begin
  return (x - y + TAGS) % TAGS;
end;

function addt(x: tag_t; k: 0..TAGS): tag_t;
begin
  return (x + k) % TAGS;
end;

function sq(t: tag_t): seq_t;
begin
  return t % SEQ;
end;

-- TRANSMIT HELPERS
function in_side(t: tag_t): boolean;
begin
  for i: 0..SIDE-1 do
    if !isundefined(side_own[i]) then
      if side_own[i] = t then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function stored(t: tag_t): boolean;
begin
  if !isundefined(row_own[t % R_ROWS]) then
    if row_own[t % R_ROWS] = t then
      return true;
    endif;
  endif;
  return in_side(t);
end;

function outstanding(): dist_t;
begin
  return dtag(next, base);
end;

procedure free_flit(t: tag_t);
begin
  if !isundefined(row_own[t % R_ROWS]) then
    if row_own[t % R_ROWS] = t then
      undefine row_own[t % R_ROWS];
    endif;
  endif;
  for i: 0..SIDE-1 do
    if !isundefined(side_own[i]) then
      if side_own[i] = t then
        -- data flops keep their value, a slot already decided reads them
        undefine side_own[i];
      endif;
    endif;
  endfor;
end;

-- rotate so that base is zero
procedure tx_normalize();
var k: tag_t;
    own: array[0..R_ROWS-1] of tag_t;
    dat: array[0..R_ROWS-1] of tag_t;
    j: 0..R_ROWS-1;
begin
  k := base;
  if k = 0 then
    return;
  endif;
  base := 0;
  for j2: 0..SPAN-1 do
    if j2 + k < SPAN then
      hacked[j2] := hacked[j2 + k];
    else
      hacked[j2] := false;
    endif;
  endfor;
  next := dtag(next, k);
  sent := dtag(sent, k);
  undefine own;
  undefine dat;
  for i: 0..R_ROWS-1 do
    j := (i - (k % R_ROWS) + R_ROWS) % R_ROWS;
    if !isundefined(row_own[i]) then
      own[j] := dtag(row_own[i], k);
    endif;
    if !isundefined(ram[i]) then
      dat[j] := dtag(ram[i], k);
    endif;
  endfor;
  row_own := own;
  ram := dat;
  for i: 0..SIDE-1 do
    if !isundefined(side_own[i]) then
      side_own[i] := dtag(side_own[i], k);
    endif;
    if !isundefined(side_data[i]) then
      side_data[i] := dtag(side_data[i], k);
    endif;
  endfor;
  for i: 0..QLEN-1 do
    if !isundefined(q[i]) then
      q[i] := dtag(q[i], k);
    endif;
  endfor;
  if !isundefined(gbn_ptr) then
    gbn_ptr := dtag(gbn_ptr, k);
  endif;
  if !isundefined(t2.tag) then
    t2.tag := dtag(t2.tag, k);
  endif;
  if !isundefined(t3.tag) then
    t3.tag := dtag(t3.tag, k);
  endif;
  if !isundefined(t3.rdata) then
    t3.rdata := dtag(t3.rdata, k);
  endif;
end;

-- side entry holding a flit, for a resend from the side store
function side_entry(t: tag_t): 0..SIDE-1;
begin
  for i: 0..SIDE-1 do
    if !isundefined(side_own[i]) then
      if side_own[i] = t then
        return i;
      endif;
    endif;
  endfor;
  Error "side store entry gone";
  return 0;
end;

-- Contents that no later cycle can read are dropped from the state: a free
-- row with no read decided, a free side entry with no read or copy decided,
-- and queued naks for flits already acknowledged (T1 skips them anyway).
procedure tx_scrub();
var keep: boolean;
    n: 0..QLEN;
    nq: array[0..QLEN-1] of tag_t;
begin
  for i: 0..R_ROWS-1 do
    if isundefined(row_own[i]) then
      keep := false;
      if t2.kind = K_SEL | t2.kind = K_GBN then
        if !t2.side & t2.tag % R_ROWS = i then
          keep := true;
        endif;
      endif;
      if !keep then
        undefine ram[i];
      endif;
    endif;
  endfor;
  for i: 0..SIDE-1 do
    if isundefined(side_own[i]) then
      keep := false;
      if t2.kind = K_SEL | t2.kind = K_GBN then
        if t2.side then
          if t2.src = i then
            keep := true;
          endif;
        endif;
      endif;
      if !isundefined(t2.copy) then
        if t2.copy = i then
          keep := true;
        endif;
      endif;
      if !isundefined(t3.copy) then
        if t3.copy = i then
          keep := true;
        endif;
      endif;
      if !keep then
        undefine side_data[i];
      endif;
    endif;
  endfor;
  n := 0;
  undefine nq;
  for i: 0..QLEN-1 do
    if i < qn then
      if dtag(q[i], base) < outstanding() & stored(q[i]) then
        nq[n] := q[i];
        n := n + 1;
      endif;
    endif;
  endfor;
  q := nq;
  qn := n;
  for j: 0..SPAN-1 do
    if j >= outstanding() then
      hacked[j] := false;
    endif;
  endfor;
end;

-- T1 decision
procedure tx_decide(newdata: boolean);
var t: tag_t;
    done: boolean;
    placed: boolean;
begin
  undefine t2;
  t2.kind := K_NOP;
  done := false;

  -- selective resend
  while qn > 0 & !done do
    t := q[0];
    for i: 0..QLEN-1 do
      if i + 1 < qn then
        q[i] := q[i+1];
      else
        undefine q[i];
      endif;
    endfor;
    qn := qn - 1;
    if dtag(t, base) < outstanding() & stored(t) then
      t2.kind := K_SEL;
      t2.tag := t;
      t2.side := in_side(t);
      if t2.side then
        t2.src := side_entry(t);
      else
        placed := false;
        for i: 0..SIDE-1 do
          if !placed & isundefined(side_own[i]) then
            -- reserve the entry now, its data lands at T3
            side_own[i] := t;
            undefine side_data[i];
            t2.copy := i;
            placed := true;
            undefine row_own[t % R_ROWS];
          endif;
        endfor;
      endif;
      done := true;
    endif;
  endwhile;

  -- go-back-N: the pointer passes freed numbers without spending the slot,
  -- and a go-back-N with nothing left to resend ends and gives the slot away
  if !done & gbn_on then
    while gbn_on & !stored(gbn_ptr) do
      if gbn_ptr = next then
        gbn_on := false;
        undefine gbn_ptr;
      else
        gbn_ptr := addt(gbn_ptr, 1);
      endif;
    endwhile;
    if gbn_on then
      t2.kind := K_GBN;
      t2.tag := gbn_ptr;
      t2.side := in_side(gbn_ptr);
      if t2.side then
        t2.src := side_entry(gbn_ptr);
      endif;
      done := true;
      gbn_ptr := addt(gbn_ptr, 1);
      if gbn_ptr = next then
        gbn_on := false;
        undefine gbn_ptr;
      endif;
    endif;
  endif;

  -- new data
  if !done & newdata & isundefined(row_own[next % R_ROWS])
     & outstanding() < SPAN then
    t2.kind := K_NEW;
    t2.tag := next;
    row_own[next % R_ROWS] := next;
    next := addt(next, 1);
  endif;
end;

procedure tx_event(ev: ev_t; k: 0..3);
var t: tag_t;
    present: boolean;
begin
  switch ev
  case E_ACK:
    -- cumulative ack advancing by k + 1
    if k + 1 <= dtag(sent, base) then
      for j: 0..3 do
        if j <= k then
          free_flit(addt(base, j));
        endif;
      endfor;
      -- a go-back-N that the ack passes resumes at the oldest unacknowledged
      if gbn_on then
        if dtag(gbn_ptr, base) <= k then
          gbn_ptr := addt(base, k + 1);
        endif;
      endif;
      base := addt(base, k + 1);
    endif;
  case E_HELD:
    -- held range (base, base + k + 1)
    if k + 1 < dtag(sent, base) then
      for j: 1..4 do
        if j <= k + 1 then
          free_flit(addt(base, j));
          hacked[j] := true;
        endif;
      endfor;
    endif;
  case E_SEL:
    t := addt(base, k);
    -- a flit freed by a held range is not unacknowledged, so its nak is ignored
    if k < dtag(sent, base) & stored(t) & qn < QLEN then
      present := false;
      for i: 0..QLEN-1 do
        if i < qn then
          if q[i] = t then
            present := true;
          endif;
        endif;
      endfor;
      if !present then
        q[qn] := t;
        qn := qn + 1;
      endif;
    endif;
  case E_GBN:
    if k < dtag(sent, base) & stored(addt(base, k)) then
      if !gbn_on then
        gbn_on := true;
        gbn_ptr := addt(base, k);
      elsif dtag(gbn_ptr, base) > k then
        gbn_ptr := addt(base, k);
      endif;
    endif;
  else
  endswitch;
end;

-- RECEIVE HELPERS
function r_rp(): seq_t;
begin
  return sq(deliv);
end;

function any_held(): boolean;
begin
  for i: 0..H_SLOTS-1 do
    if !isundefined(slot_valid[i]) then
      return true;
    endif;
  endfor;
  return false;
end;

function release_pending(): boolean;
begin
  return !isundefined(rd.tag) | !isundefined(u3.tag) | !isundefined(u4.tag);
end;

function free_slots(): 0..H_SLOTS;
var n: 0..H_SLOTS;
begin
  n := 0;
  for i: 0..H_SLOTS-1 do
    if isundefined(slot_valid[i]) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function hi_dist(rp: tag_t): dist_t;
var h: dist_t;
    d: dist_t;
begin
  h := 0;
  for i: 0..H_SLOTS-1 do
    if !isundefined(slot_valid[i]) then
      d := dtag(slot_valid[i], rp);
      if d + 1 > h then
        h := d + 1;
      endif;
    endif;
  endfor;
  return h;
end;

function held_at(t: tag_t): boolean;
begin
  if isundefined(slot_valid[sq(t) % H_SLOTS]) then
    return false;
  endif;
  return slot_valid[sq(t) % H_SLOTS] = t;
end;

-- read for release and not yet delivered
function in_release(t: tag_t): boolean;
begin
  if !isundefined(rel_now) then
    if rel_now = t then return true; endif;
  endif;
  if !isundefined(rd.tag) then
    if rd.tag = t then return true; endif;
  endif;
  if !isundefined(u3.tag) then
    if u3.tag = t then return true; endif;
  endif;
  if !isundefined(u4.tag) then
    if u4.tag = t then return true; endif;
  endif;
  return false;
end;

function held_count(): 0..H_SLOTS;
begin
  return H_SLOTS - free_slots();
end;

function behind(x: tag_t; y: tag_t): boolean;
begin
  return dtag(x, y) = 0 | dtag(x, y) >= HALF;
end;

-- every number after lo up to hi is held
procedure check_range(lo: tag_t; hi: tag_t);
begin
  for j: 1..HALF-1 do
    if j <= dtag(hi, lo) then
      Assert held_at(addt(lo, j)) "held range names a number not held";
    endif;
  endfor;
end;

procedure deliver(t: tag_t);
begin
  Assert t = deliv "delivered out of order, twice or with wrong data";
  deliv := addt(deliv, 1);
  delivered_now := true;
end;

-- R4 decision for an arrival, against the release pointer
procedure rx_decide(f: rxf_t; rp: tag_t; busy: boolean; var wreq: tag_t);
var d: dist_t;
    s: seq_t;
    i: 0..H_SLOTS-1;
    ok: boolean;
begin
  if !f.good then
    return;
  endif;
  s := sq(f.tag);
  d := (s - sq(rp) + SEQ) % SEQ;
  -- duplicate test from the commit point
  if (s - sq(commit) + SEQ) % SEQ >= HALF then
    Assert dtag(deliv, f.tag) >= 1 & dtag(deliv, f.tag) <= HALF
      | held_at(f.tag) | in_release(f.tag)
      "new flit taken for a duplicate";
    return;
  endif;
  -- the number released this cycle still counts as held
  if (s - sq(rel_ptr) + SEQ) % SEQ >= HALF then
    return;
  endif;
  if d = 0 & f.upk & !busy then
    deliver(f.tag);
    rel_ptr := addt(rel_ptr, 1);
    dnow := true;
    return;
  endif;
  if d >= H_SLOTS then
    dropped := true;
    return;
  endif;
  i := s % H_SLOTS;
  if !isundefined(slot_valid[i]) then
    Assert slot_valid[i] = f.tag "slot holds another number";
    return;                             -- duplicate
  endif;
  if d = 0 | d < hi_dist(rp) then
    ok := true;
  else
    ok := free_slots() >= HOLD_ROOM;
  endif;
  if ok then
    hold_tag := f.tag;
    hold_beyond := d > hi0;
    slot_valid[i] := f.tag;
    wreq := f.tag;
  else
    dropped := true;
  endif;
end;

-- a bank row whose slot is empty is never read again
procedure rx_scrub();
begin
  for i: 0..H_SLOTS-1 do
    if isundefined(slot_valid[i]) then
      undefine bank[i % 2][i / 2];
    endif;
  endfor;
end;

procedure rx_normalize();
var k: tag_t;
    sv: array[0..H_SLOTS-1] of tag_t;
    bk: array[0..1] of array[0..H_SLOTS/2-1] of tag_t;
    j: 0..H_SLOTS-1;
begin
  k := deliv;
  if k = 0 then
    return;
  endif;
  -- slot index and bank move with the numbers
  undefine sv;
  undefine bk;
  for i: 0..H_SLOTS-1 do
    j := (i - (k % H_SLOTS) + H_SLOTS) % H_SLOTS;
    if !isundefined(slot_valid[i]) then
      sv[j] := dtag(slot_valid[i], k);
    endif;
    if !isundefined(bank[i % 2][i / 2]) then
      bk[j % 2][j / 2] := dtag(bank[i % 2][i / 2], k);
    endif;
  endfor;
  slot_valid := sv;
  bank := bk;
  deliv := 0;
  rel_ptr := dtag(rel_ptr, k);
  commit := dtag(commit, k);
  run := dtag(run, k);
  if !isundefined(top_gap) then
    top_gap := dtag(top_gap, k);
  endif;
  if !isundefined(wdelay) then
    wdelay := dtag(wdelay, k);
  endif;
  if !isundefined(r1.tag) then r1.tag := dtag(r1.tag, k); endif;
  if !isundefined(r2.tag) then r2.tag := dtag(r2.tag, k); endif;
  if !isundefined(r3.tag) then r3.tag := dtag(r3.tag, k); endif;
  if !isundefined(r4.tag) then r4.tag := dtag(r4.tag, k); endif;
  if !isundefined(rd.tag) then rd.tag := dtag(rd.tag, k); endif;
  if !isundefined(rd.data) then rd.data := dtag(rd.data, k); endif;
  if !isundefined(u3.tag) then u3.tag := dtag(u3.tag, k); endif;
  if !isundefined(u3.data) then u3.data := dtag(u3.data, k); endif;
  if !isundefined(u4.tag) then u4.tag := dtag(u4.tag, k); endif;
  if !isundefined(u4.data) then u4.data := dtag(u4.data, k); endif;
end;

startstate
begin
  undefine row_own;
  undefine ram;
  undefine side_own;
  undefine side_data;
  next := 0;
  base := 0;
  sent := 0;
  undefine q;
  qn := 0;
  gbn_on := false;
  undefine gbn_ptr;
  undefine t2;
  t2.kind := K_NONE;
  undefine t3;
  t3.kind := K_NONE;
  sent_new := false;
  for j: 0..SPAN-1 do
    hacked[j] := false;
  endfor;

  undefine r1;
  undefine r2;
  undefine r3;
  undefine r4;
  deliv := 0;
  rel_ptr := 0;
  undefine slot_valid;
  undefine bank;
  undefine wdelay;
  undefine rd;
  undefine u3;
  undefine u4;
  uin := false;
  commit := 0;
  run := 0;
  top_valid := false;
  undefine top_gap;
  undefine hi0;
  dnow := false;
  undefine hold_tag;
  hold_beyond := false;
  undefine rel_now;
  dropped := false;
  delivered_now := false;
end;

-- TRANSMIT CYCLE
ruleset ev: ev_t; k: 0..3; newdata: boolean do
  rule "transmit cycle"
    PART = 1 & (ev != E_NONE | k = 0)
  ==>
  var e: 0..SIDE-1;
  begin
    sent_new := false;

    -- T3: flit leaves, side copy lands
    if t3.kind = K_SEL | t3.kind = K_GBN then
      Assert t3.rdata = t3.tag "resend carries other data";
      if !isundefined(t3.copy) then
        -- lands even if an ack freed the entry meanwhile: a resend of the
        -- freed flit may already be decided and read it
        side_data[t3.copy] := t3.rdata;
      endif;
    endif;
    if t3.kind = K_NEW then
      sent_new := true;
      sent := addt(t3.tag, 1);
    endif;

    -- T2: one row access
    undefine t3;
    t3.kind := t2.kind;
    if t2.kind != K_NONE & t2.kind != K_NOP then
      t3.tag := t2.tag;
    endif;
    if t2.kind = K_NEW then
      Assert row_own[t2.tag % R_ROWS] = t2.tag "row written while another flit owns it";
      ram[t2.tag % R_ROWS] := t2.tag;
    elsif t2.kind = K_SEL | t2.kind = K_GBN then
      if t2.side then
        e := t2.src;
        Assert !isundefined(side_data[e]) "side store read before its data landed";
        t3.rdata := side_data[e];
      else
        Assert !isundefined(ram[t2.tag % R_ROWS]) "read of a row never written";
        t3.rdata := ram[t2.tag % R_ROWS];
      endif;
      if !isundefined(t2.copy) then
        t3.copy := t2.copy;
      endif;
    endif;

    -- T1
    tx_decide(newdata);

    -- acks and naks from the receive path
    tx_event(ev, k);
    tx_normalize();
    tx_scrub();
  end;
endruleset;

-- RECEIVE CYCLE
-- An arrival is a bubble, a bad flit, or a good flit numbered from one below
-- the delivered count to H_SLOTS above it.
ruleset arrive: 0..2; off: 0..H_SLOTS+1 do
  rule "receive cycle"
    PART = 2 & (arrive = 2 | off = 0)
  ==>
  var wreq: tag_t;
      rbank: 0..2;      -- 2 for no read
      t: tag_t;
      i: 0..H_SLOTS-1;
      wbank: 0..2;      -- bank taken by the delayed write, 2 for none
      blocked: boolean; -- release read waits for the parked write
      mode: boolean;
      rp0: tag_t;
      rnext: rel_t;
      c_held: boolean;
      r_behind: boolean;
      rbase: tag_t;
      probe_held: boolean;
      all_held: boolean;
      but_one: boolean;
      c_next: tag_t;
      u_next: tag_t;
  begin
    delivered_now := false;
    undefine wreq;
    dnow := false;
    undefine hold_tag;
    hold_beyond := false;

    -- COMMIT POINT AND HELD RANGES, from registered state
    hi0 := hi_dist(rel_ptr);
    for j: 0..HALF-1 do
      if j < dtag(commit, rel_ptr) then
        Assert held_at(addt(rel_ptr, j)) "number before the commit point not held";
      endif;
    endfor;
    Assert dtag(commit, rel_ptr) <= H_SLOTS "commit point beyond the hold slots";
    c_held := held_at(commit);
    r_behind := behind(run, commit);
    if !c_held & !r_behind then
      check_range(commit, run);
    endif;
    if top_valid & held_count() > 0 & !behind(top_gap, commit) & hi0 >= 2 then
      if dtag(addt(rel_ptr, hi0), top_gap) >= 2 & dtag(addt(rel_ptr, hi0), top_gap) < HALF then
        check_range(top_gap, addt(rel_ptr, hi0 - 1));
      endif;
    endif;
    all_held := held_count() > 0 & held_count() = hi0;
    but_one := held_count() > 0 & held_count() + 1 = hi0;
    if r_behind then
      rbase := commit;
    else
      rbase := run;
    endif;
    probe_held := held_at(addt(rbase, 1));
    -- unpacker input select comes from registered state
    mode := any_held() | release_pending();

    rp0 := rel_ptr;

    -- R4: deliver decision for the unpacker input of two cycles ago
    if !isundefined(u4.tag) then
      Assert u4.data = u4.tag "released flit carries other data";
      deliver(u4.tag);
    endif;

    -- release read of the next slot, from registered slot state
    rbank := 2;
    undefine rnext;
    i := sq(rel_ptr) % H_SLOTS;
    blocked := false;
    if DRAIN_FIRST & !isundefined(wdelay) then
      blocked := sq(wdelay) % 2 = sq(rel_ptr) % 2;
    endif;
    if !isundefined(slot_valid[i]) & !blocked then
      if slot_valid[i] = rel_ptr then
        rnext.tag := rel_ptr;
        rbank := sq(rel_ptr) % 2;
        Assert !isundefined(bank[rbank][i / 2]) "release read of a slot never written";
        rnext.data := bank[rbank][i / 2];
        undefine slot_valid[i];
        rel_ptr := addt(rel_ptr, 1);
      endif;
    endif;

    -- R4: sequencer decision against the registered release pointer
    if !isundefined(rnext.tag) then
      rel_now := rnext.tag;
    endif;
    if !isundefined(r4.good) then
      rx_decide(r4, rp0, mode, wreq);
    endif;
    undefine rel_now;

    -- pipeline advance
    r4 := r3;
    r3 := r2;
    r2 := r1;
    u4 := u3;
    undefine u3;

    -- R2: unpacker input takes last cycle's read, else the arrival
    if !isundefined(rd.tag) then
      u3 := rd;
      if !isundefined(r2.good) then
        r2.upk := false;
      endif;
    elsif !isundefined(r2.good) then
      r2.upk := !mode;
    endif;
    rd := rnext;

    -- writes: the delayed one first, then this cycle's, read wins the bank
    wbank := 2;
    if !isundefined(wdelay) then
      t := wdelay;
      if sq(t) % 2 != rbank then
        bank[sq(t) % 2][(sq(t) % H_SLOTS) / 2] := t;
        undefine wdelay;
        wbank := sq(t) % 2;
      endif;
    endif;
    if !isundefined(wreq) then
      t := wreq;
      if sq(t) % 2 != rbank & sq(t) % 2 != wbank then
        bank[sq(t) % 2][(sq(t) % H_SLOTS) / 2] := t;
      elsif isundefined(wdelay) then
        wdelay := t;
      else
        Error "second write while the delayed write waits";
      endif;
    endif;

    -- R1: arrival
    undefine r1;
    if arrive = 1 then
      r1.good := false;
    elsif arrive = 2 then
      r1.good := true;
      r1.tag := (deliv + TAGS - 1 + off) % TAGS;
    endif;

    -- register updates, with this cycle's decision
    if all_held then
      c_next := addt(rp0, hi0);
    elsif c_held then
      c_next := addt(rbase, 1);
    elsif dnow then
      c_next := addt(commit, 1);
    else
      c_next := commit;
    endif;
    if but_one & !c_held then
      u_next := addt(rp0, hi0 - 1);
    elsif probe_held then
      u_next := addt(rbase, 1);
    else
      u_next := rbase;
    endif;
    commit := c_next;
    run := u_next;
    if !isundefined(hold_tag) then
      if hold_beyond then
        top_valid := true;
        top_gap := (hold_tag + TAGS - 1) % TAGS;
      elsif top_valid & hold_tag = top_gap then
        top_valid := false;
      endif;
    endif;
    if !top_valid then
      undefine top_gap;
    endif;
    -- a run register behind the commit point acts like one at it
    if behind(run, commit) then
      run := commit;
    endif;
    undefine hi0;
    undefine hold_tag;
    dnow := false;
    hold_beyond := false;

    rx_normalize();
    rx_scrub();
  end;
endruleset;

-- PROPERTIES
invariant "transmit: span below the limit"
  PART = 1 -> outstanding() <= SPAN;

invariant "transmit: owned rows hold unacknowledged flits of their index"
  PART = 1 ->
    forall i: 0..R_ROWS-1 do
      !isundefined(row_own[i]) ->
        (row_own[i] % R_ROWS = i & dtag(row_own[i], base) < outstanding())
    endforall;

invariant "transmit: side entries hold unacknowledged flits"
  PART = 1 ->
    forall i: 0..SIDE-1 do
      !isundefined(side_own[i]) -> dtag(side_own[i], base) < outstanding()
    endforall;

-- ownership: an unacknowledged flit is in a row, in the side store or on
-- its way there in the pipeline
invariant "transmit: unacknowledged flits are stored"
  PART = 1 ->
    forall j: 0..SPAN-1 do
      (j < outstanding() & !hacked[j]) -> stored(addt(base, j))
    endforall;

invariant "receive: held flits within the hold distance"
  PART = 2 ->
    forall i: 0..H_SLOTS-1 do
      !isundefined(slot_valid[i]) -> dtag(slot_valid[i], rel_ptr) < H_SLOTS
    endforall;

liveness "transmit: a new flit can always leave"
  !CHECK_LIVENESS | (PART = 1 -> sent_new);

liveness "receive: a delivery is always reachable"
  !CHECK_LIVENESS | (PART = 2 -> delivered_now);
