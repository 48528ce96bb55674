-- retry transmitter pipeline, one rule firing per clock cycle
--
-- The slot plan for the next beat-enable cycle is registered, acknowledges
-- and far requests pass one input stage, and replayed beats are read ahead
-- from the one-port replay buffer into a two-entry queue.

const
  SEQS: 4;
  GHOSTS: 8;
  LIMIT: 3;
  DEPTH: 2;

type
  seq_t: 0..SEQS-1;
  ghost_t: 0..GHOSTS-1;
  plan_t: enum { P_LINK, P_START, P_REPLAY, P_NEW, P_IDLE };
  entry_t: record
    sq: ghost_t;
    body: ghost_t;
  end;

var
  -- registers
  ns: ghost_t;
  ack: ghost_t;
  ram: array [seq_t] of ghost_t;
  start_pend: boolean;
  start_k: ghost_t;
  replay: boolean;
  rp: ghost_t;
  rd_ptr: ghost_t;
  fifo: array [0..DEPTH-1] of entry_t;
  fifo_n: 0..DEPTH;
  rd_v: boolean;
  rd_entry: entry_t;
  plan: plan_t;
  link_pend: boolean;
  ack_v_s1: boolean;
  ack_s1: ghost_t;
  req_v_s1: boolean;
  req_s1: ghost_t;

  -- far side and stream checks
  far_c: ghost_t;
  stream_next: ghost_t;
  bubbles: 0..1;

function gdist(a: ghost_t; b: ghost_t): ghost_t;
begin
  return (b + GHOSTS - a) % GHOSTS;
end;

function window_ok(v: ghost_t; lo: ghost_t; hi: ghost_t): boolean;
begin
  return gdist(lo, v) <= gdist(lo, hi);
end;

startstate
begin
  ns := 0;
  ack := 0;
  for s: seq_t do undefine ram[s]; end;
  start_pend := false;
  undefine start_k;
  replay := false;
  undefine rp;
  undefine rd_ptr;
  for i: 0..DEPTH-1 do undefine fifo[i]; end;
  fifo_n := 0;
  rd_v := false;
  undefine rd_entry;
  plan := P_NEW;
  link_pend := false;
  ack_v_s1 := false;
  undefine ack_s1;
  req_v_s1 := false;
  undefine req_s1;
  far_c := 0;
  stream_next := 0;
  bubbles := 0;
end;

-- one clock cycle; adv is the beat enable, ack_in and req_in the checked
-- beat of this cycle, link_in a request from the local receiver
ruleset adv: boolean; ack_in: boolean; req_in: boolean; link_in: boolean do
  rule "cycle"
    !(ack_in & req_in)
  ==>
  var
    ns_n: ghost_t;
    ack_n: ghost_t;
    start_pend_n: boolean;
    start_k_n: ghost_t;
    replay_n: boolean;
    rp_n: ghost_t;
    rd_ptr_n: ghost_t;
    pop: boolean;
    push: boolean;
    ram_wr: boolean;
    restart: boolean;
    rd_issue: boolean;
    fifo_n_n: 0..DEPTH;
    link_pend_n: boolean;
    e: entry_t;
  begin
    ns_n := ns;
    ack_n := ack;
    start_pend_n := start_pend;
    if start_pend then start_k_n := start_k; else undefine start_k_n; end;
    replay_n := replay;
    if replay then rp_n := rp; else undefine rp_n; end;
    if start_pend | replay then rd_ptr_n := rd_ptr; else undefine rd_ptr_n; end;
    link_pend_n := link_pend;
    pop := false;
    ram_wr := false;

    -- slot
    if adv then
      switch plan
      case P_LINK:
        link_pend_n := false;
      case P_START:
        assert start_pend "start slot without a pending start";
        assert gdist(start_k, far_c) <= LIMIT "replay starts above the far commit point";
        stream_next := start_k;
        start_pend_n := false;
        replay_n := start_k != ns;
        rp_n := start_k;
        bubbles := 0;
      case P_REPLAY:
        assert replay & fifo_n > 0 "replay slot without a beat";
        assert fifo[0].sq = rp "replayed beat out of order";
        assert fifo[0].body = rp "replay buffer slot overwritten";
        assert rp = stream_next "stream not consecutive";
        stream_next := (stream_next + 1) % GHOSTS;
        pop := true;
        rp_n := (rp + 1) % GHOSTS;
        if rp_n = ns then
          replay_n := false;
        end;
      case P_NEW:
        assert !start_pend & !replay "new beat during a replay";
        assert gdist(ack, ns) < LIMIT "window exceeded";
        assert ns = stream_next "stream not consecutive";
        stream_next := (stream_next + 1) % GHOSTS;
        ram[ns % SEQS] := ns;
        ram_wr := true;
        ns_n := (ns + 1) % GHOSTS;
      case P_IDLE:
        if replay then
          assert bubbles = 0 "more than one gap in a replay";
          bubbles := 1;
        end;
      end;
    end;

    -- acknowledge and request stage
    restart := false;
    if ack_v_s1 & window_ok(ack_s1, ack, ns) then
      ack_n := ack_s1;
    end;
    if req_v_s1 then
      if window_ok(req_s1, ack, ns) then
        ack_n := req_s1;
      end;
      restart := true;
      start_pend_n := true;
      start_k_n := ack_n;
      replay_n := false;
      rd_ptr_n := ack_n;
    end;

    -- read ahead
    push := rd_v & !restart;
    rd_issue := (start_pend | replay) & !restart & !ram_wr & rd_ptr != ns &
                fifo_n + (rd_v ? 1 : 0) - (pop ? 1 : 0) < DEPTH;
    if pop then
      for i: 0..DEPTH-2 do fifo[i] := fifo[i + 1]; end;
      undefine fifo[DEPTH-1];
      fifo_n := fifo_n - 1;
    end;
    if restart then
      for i: 0..DEPTH-1 do undefine fifo[i]; end;
      fifo_n := 0;
    end;
    if push then
      assert fifo_n < DEPTH "read-ahead queue overflow";
      fifo[fifo_n] := rd_entry;
      fifo_n := fifo_n + 1;
    end;
    fifo_n_n := fifo_n;
    assert !(rd_issue & ram_wr) "replay buffer has one port";
    if rd_issue then
      assert !isundefined(ram[rd_ptr % SEQS]) "read of an empty slot";
      e.sq := rd_ptr;
      e.body := ram[rd_ptr % SEQS];
      rd_entry := e;
      rd_v := true;
      rd_ptr_n := (rd_ptr + 1) % GHOSTS;
    else
      rd_v := false;
      undefine rd_entry;
    end;

    if !start_pend_n & !replay_n then
      undefine rd_ptr_n;
      undefine rp_n;
    end;
    if !start_pend_n then
      undefine start_k_n;
    end;

    -- input stage
    ack_v_s1 := ack_in;
    req_v_s1 := req_in;
    if ack_in then ack_s1 := far_c; else undefine ack_s1; end;
    if req_in then req_s1 := far_c; else undefine req_s1; end;
    if link_in then
      link_pend_n := true;
    end;

    -- plan of the next slot
    if link_pend_n then
      plan := P_LINK;
    elsif start_pend_n then
      plan := P_START;
    elsif replay_n then
      plan := (fifo_n_n > 0 ? P_REPLAY : P_IDLE);
    elsif gdist(ack_n, ns_n) < LIMIT then
      plan := P_NEW;
    else
      plan := P_IDLE;
    end;

    ns := ns_n;
    ack := ack_n;
    start_pend := start_pend_n;
    if start_pend then start_k := start_k_n; else undefine start_k; end;
    replay := replay_n;
    if replay then rp := rp_n; else undefine rp; end;
    if start_pend | replay then rd_ptr := rd_ptr_n; else undefine rd_ptr; end;
    link_pend := link_pend_n;
    if !replay & !start_pend then
      bubbles := 0;
    end;
  end;
endruleset;

-- the far receiver commits what it has received
rule "far commit"
  far_c != ns
==>
begin
  far_c := (far_c + 1) % GHOSTS;
end;

invariant "acknowledge never ahead of the far commit point"
  gdist(ack, far_c) <= LIMIT;

invariant "replay buffer holds the window"
  forall s: 0..LIMIT-1 do
    gdist(ack, ns) <= s | ram[(ack + s) % SEQS] = (ack + s) % GHOSTS
  endforall;

liveness "a replay finishes"
  !start_pend & !replay;
