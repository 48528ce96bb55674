-- link retry messages, one data direction (a transmits, b receives)
--
-- b's transmitter carries acknowledges and requests back to a. Link beats of
-- a's own receiver (F_LINK) are ignored by b in every state and are not sent.

const
  SEQS: 4;
  GHOSTS: 8;
  WIN: 2;
  WORDS: 2;
  RUN: 2;
  IDS: 2;
  ATTEMPTS: 1;
  -- variant switches, set by the makefile
  DEGRADE: false;
  RESETS: false;
  EVENTS: DEGRADE | RESETS;
  FQ: 2;
  RQ: 2;

type
  seq_t: 0..SEQS-1;
  ghost_t: 0..GHOSTS-1;
  pos_t: 0..WORDS-1;
  id_t: 0..IDS-1;
  run_t: 0..RUN;
  attempt_t: 0..ATTEMPTS;
  kind_t: enum { DATA, CTRL };
  kinds_t: array [pos_t] of kind_t;

  -- forward beats: numbered, replay start, any other link beat, damaged
  fwd_type_t: enum { F_NUM, F_START, F_LINK, F_BAD };
  fwd_t: record
    t: fwd_type_t;
    sq: seq_t;
    id: id_t;
    kinds: kinds_t;
    gh: ghost_t;
  end;

  -- reverse beats: a good burst or idle word with its acknowledge, or a request
  rev_type_t: enum { R_ACK, R_REQ, R_SYNC };
  rev_t: record
    t: rev_type_t;
    sq: seq_t;
    id: id_t;
  end;

  slot_t: record
    kinds: kinds_t;
    gh: ghost_t;
  end;

  rx_state_t: enum { RX_LIVE, RX_WAIT, RX_DISCARD };

var
  link_up: boolean;
  frozen: boolean;

  fq: array [0..FQ-1] of fwd_t;
  fq_n: 0..FQ;
  rq: array [0..RQ-1] of rev_t;
  rq_n: 0..RQ;

  -- transmitter a
  tx_ns: seq_t;
  tx_ns_gh: ghost_t;
  tx_ack: seq_t;
  tx_ack_gh: ghost_t;
  tx_buf: array [seq_t] of slot_t;
  tx_replay: boolean;
  tx_rp: seq_t;
  tx_start_pend: boolean;
  tx_start_sq: seq_t;
  tx_start_gh: ghost_t;
  tx_start_id: id_t;
  tx_last_id: id_t;
  tx_synced: boolean;
  tx_attempts: attempt_t;
  tx_run: run_t;
  tx_flush_pend: boolean;
  tx_retrain: boolean;

  -- receiver b with its commit stage
  rx_st: rx_state_t;
  rx_c: seq_t;
  rx_p: pos_t;
  rx_exp: seq_t;
  rx_c_gh: ghost_t;
  rx_exp_gh: ghost_t;
  rx_id: id_t;
  rx_attempts: attempt_t;
  rx_req_pend: boolean;
  rx_req_sync: boolean;
  rx_id_lo: id_t;
  rx_id_any: boolean;
  rx_flush_pend: boolean;
  rx_retrain: boolean;
  id_reused: boolean;

function dist(a: seq_t; b: seq_t): seq_t;
begin
  return (b + SEQS - a) % SEQS;
end;

function gdist(a: ghost_t; b: ghost_t): ghost_t;
begin
  return (b + GHOSTS - a) % GHOSTS;
end;

function in_window(v: seq_t; lo: seq_t; hi: seq_t): boolean;
begin
  return dist(lo, v) <= dist(lo, hi);
end;

-- the packer closes every run of data words within RUN words; a beat with
-- two closing words adds nothing to one with a closing word in either place
function run_ok(k0: kind_t; k1: kind_t): boolean;
var r: 0..RUN + WORDS;
begin
  r := tx_run;
  if k0 = DATA then r := r + 1; else r := 0; end;
  if r > RUN then return false; end;
  if k1 = DATA then r := r + 1; else r := 0; end;
  return r <= RUN;
end;

-- queues

procedure fq_push(m: fwd_t);
begin
  assert fq_n < FQ "forward queue overflow";
  fq[fq_n] := m;
  fq_n := fq_n + 1;
end;

procedure fq_remove(i: 0..FQ-1);
begin
  for j: 0..FQ-2 do
    if j >= i & j + 1 < fq_n then
      fq[j] := fq[j + 1];
    end;
  end;
  fq_n := fq_n - 1;
  undefine fq[fq_n];
end;

procedure rq_push(m: rev_t);
begin
  assert rq_n < RQ "reverse queue overflow";
  rq[rq_n] := m;
  rq_n := rq_n + 1;
end;

procedure rq_remove(i: 0..RQ-1);
begin
  for j: 0..RQ-2 do
    if j >= i & j + 1 < rq_n then
      rq[j] := rq[j + 1];
    end;
  end;
  rq_n := rq_n - 1;
  undefine rq[rq_n];
end;

procedure flush_link();
begin
  for i: 0..FQ-1 do undefine fq[i]; end;
  for i: 0..RQ-1 do undefine rq[i]; end;
  fq_n := 0;
  rq_n := 0;
end;

-- replay buffer keeps slots from the oldest beat still to be sent or
-- replayed up to the next number

procedure tx_tidy();
var lo: seq_t;
begin
  lo := tx_ack;
  if tx_start_pend & dist(tx_start_sq, tx_ns) > dist(lo, tx_ns) then
    lo := tx_start_sq;
  end;
  if tx_replay & dist(tx_rp, tx_ns) > dist(lo, tx_ns) then
    lo := tx_rp;
  end;
  for s: seq_t do
    if dist(lo, s) >= dist(lo, tx_ns) then
      undefine tx_buf[s];
    end;
  end;
end;

procedure tx_start(id: id_t);
begin
  tx_start_pend := true;
  tx_start_sq := tx_ack;
  tx_start_gh := tx_ack_gh;
  tx_start_id := id;
  tx_replay := false;
  undefine tx_rp;
end;

procedure tx_take_ack(v: seq_t);
var d: seq_t;
begin
  assert in_window(v, tx_ack, tx_ns) "acknowledge outside the window";
  d := dist(tx_ack, v);
  if d > 0 then
    tx_attempts := 0;
  end;
  tx_ack := v;
  tx_ack_gh := (tx_ack_gh + d) % GHOSTS;
  tx_tidy();
end;

-- receiver and commit stage

procedure rx_rollback();
begin
  rx_exp := rx_c;
  rx_exp_gh := rx_c_gh;
end;

-- an id comes round again only after 256 requests, far longer than any
-- answer stays in flight, so states that reuse an id in flight are dropped
function id_in_flight(n: id_t): boolean;
begin
  return (exists i: 0..FQ-1 do i < fq_n & fq[i].t = F_START & fq[i].id = n endexists) |
         (exists i: 0..RQ-1 do i < rq_n & rq[i].t != R_ACK & rq[i].id = n endexists) |
         (tx_start_pend & tx_start_id = n);
end;

-- a RETRY_REQUEST counts as an attempt, a SEQ_SYNC does not
procedure rx_request(sync: boolean);
begin
  rx_rollback();
  rx_st := RX_WAIT;
  rx_req_pend := true;
  rx_req_sync := sync;
end;

-- a replay start answers one of the requests sent since the last halt
function rx_ours(id: id_t): boolean;
begin
  return rx_id_any & (id + IDS - rx_id_lo) % IDS <= (rx_id + IDS - rx_id_lo) % IDS;
end;

procedure rx_halt();
begin
  rx_rollback();
  rx_st := RX_WAIT;
  rx_req_pend := false;
  undefine rx_req_sync;
  rx_id_any := false;
  undefine rx_id_lo;
end;

procedure rx_process(m: fwd_t; first: pos_t);
begin
  assert m.gh = rx_exp_gh "beat out of order, lost or duplicated";
  assert m.gh % SEQS = rx_exp "sequence count disagrees with the beat";
  assert (m.gh = rx_c_gh ? first = rx_p : first = 0) "committed words processed again";
  for q: pos_t do
    if q >= first & m.kinds[q] = CTRL then
      if q + 1 = WORDS then
        rx_c := (rx_exp + 1) % SEQS;
        rx_c_gh := (m.gh + 1) % GHOSTS;
        rx_p := 0;
      else
        rx_c := rx_exp;
        rx_c_gh := m.gh;
        rx_p := q + 1;
      end;
      rx_attempts := 0;
    end;
  end;
  rx_exp := (rx_exp + 1) % SEQS;
  rx_exp_gh := (rx_exp_gh + 1) % GHOSTS;
end;

procedure rx_accept_start(m: fwd_t);
begin
  assert m.gh % SEQS = m.sq "replay start number";
  assert gdist(m.gh, rx_c_gh) <= WIN "replay starts above the commit point";
  rx_rollback();
  rx_exp := m.sq;
  rx_st := RX_DISCARD;
end;

procedure rx_init();
begin
  rx_st := RX_WAIT;
  rx_c := 0;
  rx_p := 0;
  rx_exp := 0;
  rx_c_gh := 0;
  rx_exp_gh := 0;
  rx_id := 0;
  rx_attempts := 0;
  rx_req_pend := false;
  undefine rx_req_sync;
  rx_id_any := false;
  undefine rx_id_lo;
  rx_flush_pend := false;
  rx_retrain := false;
  id_reused := false;
end;

procedure tx_init();
begin
  tx_ns := 0;
  tx_ns_gh := 0;
  tx_ack := 0;
  tx_ack_gh := 0;
  for s: seq_t do undefine tx_buf[s]; end;
  tx_replay := false;
  undefine tx_rp;
  tx_start_pend := false;
  undefine tx_start_sq;
  undefine tx_start_gh;
  undefine tx_start_id;
  tx_last_id := 0;
  tx_synced := false;
  tx_attempts := 0;
  tx_run := 0;
  tx_flush_pend := false;
  tx_retrain := false;
end;

procedure link_down();
begin
  link_up := false;
  frozen := false;
  flush_link();
  rx_halt();
  rx_retrain := false;
  tx_replay := false;
  undefine tx_rp;
  tx_start_pend := false;
  undefine tx_start_sq;
  undefine tx_start_gh;
  undefine tx_start_id;
  tx_synced := false;
  tx_retrain := false;
  tx_tidy();
end;

startstate
begin
  link_up := false;
  frozen := false;
  flush_link();
  tx_init();
  rx_init();
end;

-- transmitter a

rule "a sends replay start"
  link_up & tx_synced & tx_start_pend & fq_n < FQ
==>
var m: fwd_t;
begin
  undefine m;
  m.t := F_START;
  m.sq := tx_start_sq;
  m.id := tx_start_id;
  m.gh := tx_start_gh;
  fq_push(m);
  tx_start_pend := false;
  tx_rp := tx_start_sq;
  tx_replay := tx_start_sq != tx_ns;
  undefine tx_start_sq;
  undefine tx_start_gh;
  undefine tx_start_id;
  if !tx_replay then undefine tx_rp; end;
  tx_tidy();
end;

rule "a replays a beat"
  link_up & tx_synced & !tx_start_pend & tx_replay & fq_n < FQ
==>
var m: fwd_t;
begin
  undefine m;
  m.t := F_NUM;
  m.kinds := tx_buf[tx_rp].kinds;
  m.gh := tx_buf[tx_rp].gh;
  fq_push(m);
  tx_rp := (tx_rp + 1) % SEQS;
  if tx_rp = tx_ns then
    tx_replay := false;
    undefine tx_rp;
  end;
  tx_tidy();
end;

ruleset k0: kind_t; k1: kind_t do
  rule "a sends a new beat"
    link_up & tx_synced & !tx_start_pend & !tx_replay & fq_n < FQ &
    dist(tx_ack, tx_ns) < WIN & run_ok(k0, k1) & !(k0 = CTRL & k1 = CTRL)
  ==>
  var m: fwd_t;
  begin
    undefine m;
    m.t := F_NUM;
    m.kinds[0] := k0;
    m.kinds[1] := k1;
    m.gh := tx_ns_gh;
    tx_buf[tx_ns].kinds := m.kinds;
    tx_buf[tx_ns].gh := tx_ns_gh;
    fq_push(m);
    if k1 = CTRL then
      tx_run := 0;
    elsif k0 = CTRL then
      tx_run := 1;
    else
      tx_run := tx_run + 2;
    end;
    tx_ns := (tx_ns + 1) % SEQS;
    tx_ns_gh := (tx_ns_gh + 1) % GHOSTS;
  end;
endruleset;

rule "a receives from b"
  link_up & rq_n > 0
==>
var m: rev_t;
begin
  m := rq[0];
  rq_remove(0);
  switch m.t
  case R_ACK:
    tx_take_ack(m.sq);
  case R_REQ, R_SYNC:
    tx_take_ack(m.sq);
    tx_last_id := m.id;
    tx_start(m.id);
    tx_synced := true;
  end;
end;

-- the event variants fire timeouts only on an empty link, the link variant at any time
rule "a acknowledge timeout"
  link_up & !frozen & (!EVENTS | fq_n + rq_n = 0) & tx_synced & !tx_start_pend & tx_ack != tx_ns & !tx_retrain
==>
begin
  if tx_attempts = ATTEMPTS then
    tx_retrain := true;
  else
    tx_attempts := tx_attempts + 1;
    tx_start(tx_last_id);
  end;
end;

-- receiver b

rule "b receives from a"
  link_up & fq_n > 0
==>
var m: fwd_t;
begin
  m := fq[0];
  fq_remove(0);
  if frozen then
    -- everything is dropped until the map settles
  else
    switch rx_st
    case RX_LIVE:
      switch m.t
      case F_NUM:
        if !isundefined(m.sq) & m.sq != rx_exp then
          rx_request(false);
        else
          rx_process(m, 0);
        end;
      case F_BAD, F_START:
        rx_request(false);
      case F_LINK:
      end;
    case RX_WAIT:
      if m.t = F_START & rx_ours(m.id) then
        rx_accept_start(m);
      end;
    case RX_DISCARD:
      switch m.t
      case F_NUM:
        if !isundefined(m.sq) & m.sq != rx_exp then
          rx_request(false);
        elsif rx_exp != rx_c then
          assert m.gh % SEQS = rx_exp "sequence count disagrees with the beat";
          assert gdist(m.gh, rx_c_gh) >= 1 & gdist(m.gh, rx_c_gh) <= WIN
            "discarded beat was not committed";
          rx_exp := (rx_exp + 1) % SEQS;
        else
          assert m.gh = rx_c_gh "resumed beat is not the commit point's";
          rx_st := RX_LIVE;
          rx_process(m, rx_p);
        end;
      case F_BAD:
        rx_request(false);
      case F_START:
        if rx_ours(m.id) then
          rx_accept_start(m);
        else
          rx_request(false);
        end;
      case F_LINK:
      end;
    end;
  end;
end;

-- a repeat of the acknowledge just queued adds nothing
rule "b sends an acknowledge"
  link_up & rq_n < RQ & !(rq_n > 0 & rq[rq_n - 1].t = R_ACK & rq[rq_n - 1].sq = rx_c)
==>
var m: rev_t;
begin
  undefine m;
  m.t := R_ACK;
  m.sq := rx_c;
  rq_push(m);
end;

rule "b sends its request"
  link_up & !frozen & rx_req_pend & rx_st = RX_WAIT & rq_n < RQ
==>
var m: rev_t;
begin
  if !rx_req_sync & rx_attempts = ATTEMPTS then
    rx_retrain := true;
  else
    if !rx_req_sync then
      rx_attempts := rx_attempts + 1;
    end;
    rx_id := (rx_id + 1) % IDS;
    if id_in_flight(rx_id) then
      id_reused := true;
    end;
    if !rx_id_any then
      rx_id_any := true;
      rx_id_lo := rx_id;
    end;
    m.t := (rx_req_sync ? R_SYNC : R_REQ);
    m.sq := rx_c;
    m.id := rx_id;
    rq_push(m);
  end;
  rx_req_pend := false;
  undefine rx_req_sync;
end;

rule "b retry timeout"
  link_up & !frozen & (!EVENTS | fq_n + rq_n = 0) & rx_st != RX_LIVE & !rx_req_pend & !rx_retrain
==>
begin
  rx_request(false);
end;

-- link

ruleset i: 0..FQ-1 do
  rule "forward beat damaged"
    !EVENTS & i < fq_n & fq[i].t != F_BAD
  ==>
  begin
    undefine fq[i];
    fq[i].t := F_BAD;
  end;

  -- rows are lost only while a lane is failing or the link is down
  rule "forward beat lost"
    i < fq_n & frozen
  ==>
  begin
    fq_remove(i);
  end;
endruleset;

ruleset i: 0..RQ-1 do
  rule "reverse beat damaged or lost"
    i < rq_n & (!EVENTS | frozen)
  ==>
  begin
    rq_remove(i);
  end;
endruleset;

rule "lane fails, degrade starts"
  DEGRADE & link_up & !frozen
==>
begin
  frozen := true;
  rx_halt();
end;

rule "degrade ends"
  link_up & frozen
==>
begin
  frozen := false;
  rx_request(true);
end;

rule "retrain"
  link_up & (RESETS | rx_retrain | tx_retrain)
==>
begin
  link_down();
end;

rule "link up"
  !link_up & !tx_flush_pend & !rx_flush_pend
==>
begin
  link_up := true;
  tx_attempts := 0;
  rx_attempts := 0;
  rx_request(true);
end;

rule "a resets"
  RESETS
==>
begin
  link_down();
  tx_init();
  rx_flush_pend := true;
end;

rule "b resets"
  RESETS
==>
begin
  link_down();
  rx_init();
  tx_flush_pend := true;
end;

-- the survivor sees the new epoch before the link comes up again
rule "b sees a's new epoch"
  !link_up & rx_flush_pend
==>
begin
  rx_c := 0;
  rx_p := 0;
  rx_exp := 0;
  rx_c_gh := 0;
  rx_exp_gh := 0;
  rx_attempts := 0;
  rx_flush_pend := false;
end;

rule "a sees b's new epoch"
  !link_up & tx_flush_pend
==>
begin
  tx_ns := 0;
  tx_ns_gh := 0;
  tx_ack := 0;
  tx_ack_gh := 0;
  tx_run := 0;
  tx_attempts := 0;
  tx_flush_pend := false;
  tx_tidy();
end;

assume "request ids are not reused while in flight" !id_reused;

invariant "receiver never ahead of the transmitter"
  gdist(rx_c_gh, tx_ns_gh) <= WIN | tx_flush_pend | rx_flush_pend;

invariant "acknowledge never ahead of the commit point"
  gdist(tx_ack_gh, rx_c_gh) <= WIN | tx_flush_pend | rx_flush_pend;

invariant "expected beat inside the window"
  rx_st != RX_LIVE | gdist(rx_c_gh, rx_exp_gh) <= WIN;

liveness "everything sent is acknowledged"
  link_up & !frozen & rx_st = RX_LIVE & tx_synced & !tx_replay &
  !tx_start_pend & tx_ack = tx_ns;
