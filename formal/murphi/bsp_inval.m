-- Translation pipeline against invalidation

const
  NumSlot: 2;
  NumClient: 2;

  -- Design rules under check; setting one to false shows its counterexample
  MarkSameCycle: true;
  RetryOnFlip: true;
  SameCycleEpoch: true;
  MergeOnCompletion: true;

type
  slot_t: 1..NumSlot;
  client_t: 1..NumClient;
  walk_state_e: enum {WalkIdle, WalkUpper, WalkLeaf};
  client_state_e: enum {ClientIdle, ClientWait, ClientHold};
  client_input_e: enum {InputNone, InputGo, InputDrop};
  software_e: enum {SoftNone, SoftUpper, SoftLeaf, SoftPost};
  engine_e: enum {EngineIdle, EngineSweep, EngineFlip};

  -- The stale bit of every copy of a translation is for the checker and never read by the block
  entry_t: record
    valid: boolean;
    stale: boolean;
  end;

  lookup_t: record
    valid: boolean;
    client: client_t;
    hit: boolean;
    stale: boolean;
    epoch: boolean;
  end;

  walker_t: record
    state: walk_state_e;
    waiters: array [client_t] of boolean;
    marked: boolean;
    epoch: boolean;
    stale: boolean;
  end;

  held_t: record
    state: client_state_e;
    epoch: boolean;
    stale: boolean;
  end;

  request_t: record
    valid: boolean;
    epoch: boolean;
    stale: boolean;
  end;

  state_t: record
    epoch: boolean;
    late_epoch: boolean;
    upper_cache: entry_t;
    leaf_cache: entry_t;
    stage1: lookup_t;
    stage2: lookup_t;
    walker: walker_t;
    clients: array [client_t] of held_t;
    requests: array [slot_t] of request_t;
    engine: engine_e;
    pending: 0..2;
    draining: boolean;
    -- Checker state that follows the last table change through the mark and the flip
    unflipped: boolean;
    covering: boolean;
    flipped: boolean;
  end;

var
  s: state_t;

procedure clear_lookup(var l: lookup_t);
begin
  l.valid := false;
  undefine l.client;
  undefine l.hit;
  undefine l.stale;
  undefine l.epoch;
end;

procedure clear_walker(var w: walker_t);
begin
  w.state := WalkIdle;
  for c: client_t do w.waiters[c] := false; end;
  undefine w.marked;
  undefine w.epoch;
  undefine w.stale;
end;

procedure clear_client(var c: held_t);
begin
  c.state := ClientIdle;
  undefine c.epoch;
  undefine c.stale;
end;

procedure clear_request(var r: request_t);
begin
  r.valid := false;
  undefine r.epoch;
  undefine r.stale;
end;

procedure clear_entry(var e: entry_t);
begin
  e.valid := false;
  undefine e.stale;
end;

procedure respond(var n: state_t; c: client_t; epoch: boolean; stale: boolean);
begin
  assert n.clients[c].state = ClientWait "response without a lookup";
  n.clients[c].state := ClientHold;
  n.clients[c].epoch := epoch;
  n.clients[c].stale := stale;
end;

procedure retry(var n: state_t; c: client_t);
begin
  assert n.clients[c].state = ClientWait "retry without a lookup";
  clear_client(n.clients[c]);
end;

-- Ends a walk and answers every lookup waiting on it
procedure finish_walk(var n: state_t; st: state_t; extra: boolean; extra_client: client_t);
var good: boolean;
begin
  good := !st.walker.marked & st.walker.epoch = st.epoch;
  if good then
    assert !(st.flipped & st.walker.stale) "stale leaf filled after the flip";
    n.leaf_cache.valid := true;
    n.leaf_cache.stale := st.walker.stale;
  end;
  for c: client_t do
    if st.walker.waiters[c] | (extra & c = extra_client) then
      if good then respond(n, c, st.epoch, st.walker.stale); else retry(n, c); end;
    end;
  end;
  clear_walker(n.walker);
end;

function old_in_flight(st: state_t): boolean;
begin
  for i: slot_t do
    if st.requests[i].valid & st.requests[i].epoch != st.epoch then return true; end;
  end;
  return false;
end;

startstate
begin
  s.epoch := false;
  s.late_epoch := false;
  clear_entry(s.upper_cache);
  clear_entry(s.leaf_cache);
  clear_lookup(s.stage1);
  clear_lookup(s.stage2);
  clear_walker(s.walker);
  for c: client_t do clear_client(s.clients[c]); end;
  for i: slot_t do clear_request(s.requests[i]); end;
  s.engine := EngineIdle;
  s.pending := 0;
  s.draining := false;
  s.unflipped := false;
  s.covering := false;
  s.flipped := false;
end;

-- One rule is one clock cycle of the whole pipeline
ruleset memory_ready: boolean; first: client_input_e; second: client_input_e; done: 0..NumSlot;
        software: software_e do
  rule "cycle"
    -- Software changes the table only between invalidations
    (software != SoftUpper & software != SoftLeaf) |
      (s.engine = EngineIdle & s.pending = 0 & !s.draining & !s.unflipped)
  ==>
  var n: state_t; started: boolean; issued: boolean; client_epoch: boolean;
      input: array [client_t] of client_input_e; entered: boolean; completing: boolean;
  begin
    input[1] := first;
    input[2] := second;
    entered := false;
    n := s;
    started := false;
    issued := false;

    -- The client sees the epoch bit in the same cycle, or one cycle late through a register
    n.late_epoch := s.epoch;
    if SameCycleEpoch then client_epoch := s.epoch; else client_epoch := s.late_epoch; end;

    -- Retire one request
    if done != 0 & s.requests[done].valid then clear_request(n.requests[done]); end;

    -- Clients drop an old or finished translation, and issue with a current one
    for c: client_t do
      if s.clients[c].state = ClientHold then
        if s.clients[c].epoch != client_epoch | input[c] = InputDrop then
          clear_client(n.clients[c]);
        elsif input[c] = InputGo then
          for i: slot_t do
            if !n.requests[i].valid & !issued then
              n.requests[i].valid := true;
              n.requests[i].epoch := s.clients[c].epoch;
              n.requests[i].stale := s.clients[c].stale;
              issued := true;
            end;
          end;
        end;
      end;
    end;

    -- Lookup stage 1 takes one lookup and reads the leaf cache
    clear_lookup(n.stage1);
    for c: client_t do
      if s.clients[c].state = ClientIdle & input[c] = InputGo & !entered then
        entered := true;
        n.clients[c].state := ClientWait;
        n.stage1.valid := true;
        n.stage1.client := c;
        n.stage1.hit := s.leaf_cache.valid;
        if s.leaf_cache.valid then n.stage1.stale := s.leaf_cache.stale; end;
        n.stage1.epoch := s.epoch;
      end;
    end;
    completing := memory_ready & s.walker.state = WalkLeaf;

    -- Lookup stage 2 answers a hit, joins the page's walk or starts one that reads the upper-level
    -- cache in this cycle
    n.stage2 := s.stage1;
    if s.stage2.valid then
      if RetryOnFlip & s.stage2.epoch != s.epoch then
        retry(n, s.stage2.client);
      elsif s.stage2.hit then
        respond(n, s.stage2.client, s.epoch, s.stage2.stale);
      elsif s.walker.state != WalkIdle then
        if !completing then n.walker.waiters[s.stage2.client] := true; end;
      else
        started := true;
        n.walker.waiters[s.stage2.client] := true;
        n.walker.marked := false;
        n.walker.epoch := s.epoch;
        if s.upper_cache.valid then
          n.walker.state := WalkLeaf;
          n.walker.stale := s.upper_cache.stale;
        else
          n.walker.state := WalkUpper;
          n.walker.stale := false;
        end;
      end;
    end;

    -- Walker takes a table read; a marked walk or one of an old epoch neither fills nor returns
    if memory_ready then
      switch s.walker.state
      case WalkUpper:
        n.walker.state := WalkLeaf;
        if !s.walker.marked & s.walker.epoch = s.epoch then
          n.upper_cache.valid := true;
          n.upper_cache.stale := s.walker.stale;
        end;
      case WalkLeaf:
        -- A lookup joining in the completion cycle takes the result with the others
        finish_walk(n, s, MergeOnCompletion & s.stage2.valid & !s.stage2.hit &
                    !(RetryOnFlip & s.stage2.epoch != s.epoch), s.stage2.client);
      else
      end;
    end;

    -- Invalidation engine
    switch s.engine
    case EngineIdle:
      if s.pending > 0 & !s.draining then
        n.pending := s.pending - 1;
        n.engine := EngineSweep;
        n.covering := s.unflipped;
        if n.walker.state != WalkIdle & (!started | MarkSameCycle) then
          n.walker.marked := true;
        end;
        -- The clear wins over an upper-level fill in the same cycle
        clear_entry(n.upper_cache);
      end;
    case EngineSweep:
      clear_entry(n.leaf_cache);
      n.engine := EngineFlip;
    case EngineFlip:
      n.epoch := !s.epoch;
      n.engine := EngineIdle;
      n.draining := true;
      if s.covering then
        n.flipped := true;
        n.unflipped := false;
      end;
    end;

    -- Drain ends when no request of the old epoch is left
    if s.draining & !old_in_flight(s) then
      n.draining := false;
      for i: slot_t do
        assert !(n.requests[i].valid & n.requests[i].stale)
          "invalidation done with a stale request in flight";
      end;
      assert !(n.leaf_cache.valid & n.leaf_cache.stale)
        "invalidation done with a stale leaf cached";
      assert !(n.upper_cache.valid & n.upper_cache.stale)
        "invalidation done with a stale upper entry cached";
    end;

    -- Software changes a table entry or queues a command
    switch software
    case SoftUpper, SoftLeaf:
      n.unflipped := true;
      n.flipped := false;
      if n.leaf_cache.valid then n.leaf_cache.stale := true; end;
      if software = SoftUpper & n.upper_cache.valid then n.upper_cache.stale := true; end;
      if n.stage1.valid & n.stage1.hit then n.stage1.stale := true; end;
      if n.stage2.valid & n.stage2.hit then n.stage2.stale := true; end;
      for c: client_t do
        if n.clients[c].state = ClientHold then n.clients[c].stale := true; end;
      end;
      for i: slot_t do
        if n.requests[i].valid then n.requests[i].stale := true; end;
      end;
      -- A walk read on the wire returns the old entry
      if n.walker.state = WalkLeaf | (software = SoftUpper & n.walker.state = WalkUpper) then
        n.walker.stale := true;
      end;
    case SoftPost:
      if n.pending < 2 then n.pending := n.pending + 1; end;
    else
    end;

    s := n;
  end;
end;

invariant "a current translation held after the flip is fresh"
  forall c: client_t do
    !(s.flipped & s.clients[c].state = ClientHold & s.clients[c].epoch = s.epoch &
      s.clients[c].stale)
  endforall;

invariant "a request of the current epoch after the flip is fresh"
  forall i: slot_t do
    !(s.flipped & s.requests[i].valid & s.requests[i].epoch = s.epoch & s.requests[i].stale)
  endforall;

liveness "every invalidation finishes"
  s.pending = 0 & s.engine = EngineIdle & !s.draining;

liveness "the first client gets a translation"
  s.clients[1].state = ClientHold;

liveness "the second client gets a translation"
  s.clients[2].state = ClientHold;
