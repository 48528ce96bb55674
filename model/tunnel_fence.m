-- tunnel requests across a link failure, one request direction (a requests, b completes)
--
-- Each numbered beat carries one request, numbered in packing order, so a request's number
-- is its index. The retry protocol is reduced to what orders the fence: link beats and
-- numbered beats in one lossy stream, b's request for a replay, a's replay from its oldest
-- unacknowledged beat, and b dropping beats below its commit point. The completer queues the
-- requests it takes and presents one at a time on m_axi, where the memory accepts it at any
-- later moment; a write with its data is one request.

const
  REQS: 3;
  GENS: 3;
  FQ: 3;
  WIN: 2;
  FAILS: 2;
  RETRAINS: 1;
  -- the announcement rule: false is the link beat pair of the design, true takes the
  -- generation from any IDLE link beat and accepts every REPLAY_START
  ANY_IDLE: false;
  -- the exchange waits while the completer presents a request of the generation it holds and a
  -- newer one is pending; false takes the new generation regardless
  HOLD: true;

type
  req_t: 0..REQS-1;
  num_t: 0..REQS;
  gen_t: 1..GENS;
  fwd_type_t: enum { F_NUM, F_IDLE, F_START, F_BAD };
  fwd_t: record
    t: fwd_type_t;
    sq: num_t;
    g: gen_t;
  end;
  req_state_t: enum { R_OPEN, R_OKAY, R_SLVERR };
  rx_state_t: enum { RX_LIVE, RX_WAIT };

var
  up: boolean;
  failed: boolean;
  fails: 0..FAILS;
  retrains: 0..RETRAINS;

  fq: array [0..FQ-1] of fwd_t;
  fq_n: 0..FQ;
  rev_req: boolean;
  rev_sq: num_t;

  -- requester a and its transmitter
  gen: gen_t;
  acc: num_t;
  ns: num_t;
  ack: num_t;
  rgen: array [req_t] of gen_t;
  st: array [req_t] of req_state_t;
  fenced: array [req_t] of boolean;
  synced: boolean;
  start_pend: boolean;
  start_sq: num_t;
  replay: boolean;
  rp: num_t;
  gen_sent: boolean;

  -- receiver and completer b
  rx: rx_state_t;
  exp: num_t;
  latch_v: boolean;
  latch_g: gen_t;
  cgen: gen_t;
  pend: boolean;
  queued: array [req_t] of boolean;
  pres_v: boolean;
  pres: req_t;
  delivered: array [req_t] of boolean;
  executed: array [req_t] of boolean;
  resp: array [req_t] of boolean;

procedure fq_push(t: fwd_type_t; sq: num_t; g: gen_t);
begin
  fq[fq_n].t := t;
  if t = F_NUM | t = F_START then fq[fq_n].sq := sq; end;
  if t = F_IDLE then fq[fq_n].g := g; end;
  fq_n := fq_n + 1;
end;

procedure fq_remove(i: 0..FQ-1);
begin
  for j: 0..FQ-2 do
    if j >= i then fq[j] := fq[j + 1]; end;
  end;
  undefine fq[FQ - 1];
  fq_n := fq_n - 1;
end;

procedure link_down();
begin
  up := false;
  for i: 0..FQ-1 do undefine fq[i]; end;
  fq_n := 0;
  rev_req := false;
  undefine rev_sq;
  synced := false;
  start_pend := false;
  undefine start_sq;
  replay := false;
  undefine rp;
  gen_sent := false;
  rx := RX_WAIT;
  latch_v := false;
  undefine latch_g;
end;

-- the oldest queued request is presented as soon as m_axi is free, and none while a newer
-- generation is pending
procedure present_next();
var found: boolean;
begin
  found := pres_v | (HOLD & pend);
  for r: req_t do
    if queued[r] & !found then
      queued[r] := false;
      pres_v := true;
      pres := r;
      found := true;
    end;
  end;
end;

procedure deliver(r: req_t);
begin
  delivered[r] := true;
  if rgen[r] = cgen then
    assert !executed[r] & !queued[r] & !(pres_v & pres = r) "a request executes twice";
    queued[r] := true;
    present_next();
  end;
end;

-- b takes a generation: requests of an older one that it has not presented are dropped
procedure take_gen(g: gen_t);
begin
  cgen := g;
  pend := false;
  for r: req_t do
    if queued[r] & rgen[r] != g then queued[r] := false; end;
  end;
  present_next();
end;

startstate
begin
  up := false;
  failed := false;
  fails := 0;
  retrains := 0;
  for i: 0..FQ-1 do undefine fq[i]; end;
  fq_n := 0;
  rev_req := false;
  undefine rev_sq;
  gen := 1;
  acc := 0;
  ns := 0;
  ack := 0;
  for r: req_t do
    undefine rgen[r];
    st[r] := R_OPEN;
    fenced[r] := false;
    delivered[r] := false;
    executed[r] := false;
    resp[r] := false;
  end;
  synced := false;
  start_pend := false;
  undefine start_sq;
  replay := false;
  undefine rp;
  gen_sent := false;
  rx := RX_WAIT;
  exp := 0;
  latch_v := false;
  undefine latch_g;
  cgen := 1;
  pend := false;
  for r: req_t do queued[r] := false; end;
  pres_v := false;
  undefine pres;
end;

-- requester a

rule "a accepts and packs a request"
  !failed & acc < REQS
==>
begin
  rgen[acc] := gen;
  st[acc] := R_OPEN;
  acc := acc + 1;
end;

-- one beat in the priority of the transmitter; a repeated IDLE adds nothing and is not sent
rule "a sends a beat"
  up & fq_n < FQ
==>
begin
  if start_pend & (gen_sent | ANY_IDLE) then
    fq_push(F_START, start_sq, gen);
    start_pend := false;
    rp := start_sq;
    replay := rp < ns;
    undefine start_sq;
    if !replay then undefine rp; end;
  elsif start_pend then
    fq_push(F_IDLE, 0, gen);
    gen_sent := true;
  elsif replay then
    fq_push(F_NUM, rp, gen);
    rp := rp + 1;
    replay := rp < ns;
    if !replay then undefine rp; end;
    gen_sent := false;
  elsif synced & ns < acc & ns - ack < WIN then
    fq_push(F_NUM, ns, gen);
    ns := ns + 1;
    gen_sent := false;
  elsif !(fq_n > 0 & fq[fq_n - 1].t = F_IDLE) then
    fq_push(F_IDLE, 0, gen);
    gen_sent := true;
  end;
end;

rule "a receives b's request"
  up & rev_req
==>
begin
  if rev_sq > ack then ack := rev_sq; end;
  start_pend := true;
  start_sq := ack;
  replay := false;
  undefine rp;
  synced := true;
  rev_req := false;
  undefine rev_sq;
end;

rule "a takes b's acknowledge"
  up & ack < exp
==>
begin
  ack := exp;
end;

ruleset r: req_t do
  rule "a receives a response"
    up & resp[r]
  ==>
  begin
    resp[r] := false;
    if rgen[r] = gen then
      assert st[r] = R_OPEN "a response of an answered request matches the tag";
      st[r] := R_OKAY;
    end;
  end;
endruleset;

-- receiver b

rule "b asks for a replay"
  up & rx = RX_WAIT & !rev_req
==>
begin
  rev_req := true;
  rev_sq := exp;
end;

rule "b receives a beat"
  up & fq_n > 0
==>
var m: fwd_t;
begin
  m := fq[0];
  fq_remove(0);
  switch m.t
  case F_NUM:
    latch_v := false;
    undefine latch_g;
    if rx = RX_LIVE then
      if m.sq = exp then
        deliver(m.sq);
        exp := exp + 1;
      elsif m.sq > exp then
        rx := RX_WAIT;
      end;
    end;
  case F_IDLE:
    if ANY_IDLE then
      take_gen(m.g);
    else
      latch_v := true;
      latch_g := m.g;
      if m.g != cgen then pend := true; end;
    end;
  case F_START:
    if rx = RX_LIVE then
      rx := RX_WAIT;
    elsif (latch_v | ANY_IDLE) & !(HOLD & pend & pres_v) then
      assert m.sq <= exp "a replay starts above the commit point";
      if !ANY_IDLE then take_gen(latch_g); end;
      rx := RX_LIVE;
    end;
  case F_BAD:
    latch_v := false;
    undefine latch_g;
    if rx = RX_LIVE then rx := RX_WAIT; end;
  end;
end;

-- completer b and its memory

rule "b's memory accepts the presented request"
  pres_v
==>
begin
  assert !executed[pres] "a request executes twice";
  assert rgen[pres] = cgen "a request of an older generation is accepted after the exchange";
  executed[pres] := true;
  resp[pres] := true;
  pres_v := false;
  undefine pres;
  present_next();
end;

-- link

ruleset i: 0..FQ-1 do
  rule "a beat is damaged"
    up & i < fq_n & fq[i].t != F_BAD
  ==>
  begin
    fq[i].t := F_BAD;
    undefine fq[i].sq;
    undefine fq[i].g;
  end;
endruleset;

rule "b's request is lost"
  up & rev_req
==>
begin
  rev_req := false;
  undefine rev_sq;
end;

-- a failure seen on either side ends every open request of a with SLVERR
rule "link fails"
  up & fails < FAILS
==>
begin
  link_down();
  failed := true;
  fails := fails + 1;
  gen := gen % GENS + 1;
  for r: req_t do
    if r < acc & st[r] = R_OPEN then
      st[r] := R_SLVERR;
      fenced[r] := !delivered[r];
    end;
  end;
end;

rule "link retrains"
  up & retrains < RETRAINS
==>
begin
  link_down();
  retrains := retrains + 1;
end;

rule "link returns"
  !up
==>
begin
  up := true;
  failed := false;
end;

invariant "a request fenced at a failure never executes"
  forall r: req_t do !(fenced[r] & executed[r]) end;

invariant "b never skips a request"
  exp <= ns;

invariant "b presents only requests of the generation it holds"
  pres_v -> rgen[pres] = cgen;

liveness "every accepted request is answered"
  forall r: req_t do r >= acc | st[r] != R_OPEN end;
