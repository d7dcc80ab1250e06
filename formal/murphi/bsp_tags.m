-- Read tag lifecycle

const
  NumTag: 2;
  NumFunc: 2;
  NumPart: 2;
  NumJob: 4;

  -- Time in timeout ticks. The host answers within Lateness ticks of the issue or never.
  Timeout: 1;
  Quarantine: 1;
  Lateness: 1;
  MaxAge: 3;

type
  tag_t: scalarset(NumTag);
  func_t: scalarset(NumFunc);
  part_t: 0..NumPart-1;
  job_t: scalarset(NumJob);
  age_t: 0..MaxAge;

  tag_state_e: enum {TagFree, TagBusy, TagQuarantine};
  read_state_e: enum {ReadIdle, ReadWait, ReadDone};
  func_state_e: enum {FuncActive, FuncTeardown};
  msg_kind_e: enum {MsgData, MsgPoison, MsgUr, MsgCa};
  outcome_e: enum {OutOk, OutPoison, OutError, OutTimeout};

  -- Tag table entry; job names the host answer of the owning read and is for the checker only
  tag_entry_t: record
    state: tag_state_e;
    func: func_t;
    job: job_t;
    next: part_t;
    poisoned: boolean;
    age: age_t;
  end;

  -- One outstanding read per function
  read_t: record
    state: read_state_e;
    job: job_t;
    tag: tag_t;
    live: boolean;
    got: 0..NumPart;
    freed: boolean;
  end;

  -- Host's answer to one read, with at most one completion on the wire
  host_job_t: record
    active: boolean;
    func: func_t;
    tag: tag_t;
    next: 0..NumPart;
    age: age_t;
    sent: boolean;
    kind: msg_kind_e;
    part: part_t;
  end;

var
  tags: array [tag_t] of tag_entry_t;
  reads: array [func_t] of read_t;
  funcs: array [func_t] of func_state_e;
  jobs: array [job_t] of host_job_t;

procedure clear_tag(t: tag_t);
begin
  tags[t].state := TagFree;
  undefine tags[t].func;
  undefine tags[t].job;
  undefine tags[t].next;
  undefine tags[t].poisoned;
  undefine tags[t].age;
end;

procedure clear_job(j: job_t);
begin
  jobs[j].active := false;
  undefine jobs[j].func;
  undefine jobs[j].tag;
  undefine jobs[j].next;
  undefine jobs[j].age;
  jobs[j].sent := false;
  undefine jobs[j].kind;
  undefine jobs[j].part;
end;

procedure clear_read(f: func_t);
begin
  reads[f].state := ReadIdle;
  undefine reads[f].job;
  undefine reads[f].tag;
  undefine reads[f].live;
  undefine reads[f].got;
  undefine reads[f].freed;
end;

-- Ends the read that owns tag t; the tag goes back to the pool or into quarantine
procedure finish(t: tag_t; outcome: outcome_e);
var f: func_t;
begin
  assert tags[t].state = TagBusy "tag freed twice";
  f := tags[t].func;
  assert reads[f].state = ReadWait & reads[f].job = tags[t].job & reads[f].tag = t
    "tag freed for a read that does not own it";
  assert !reads[f].freed "read freed twice";
  assert !(outcome = OutOk & reads[f].live & reads[f].got != NumPart) "read ended without its data";
  reads[f].freed := true;
  reads[f].state := ReadDone;
  if outcome = OutTimeout then
    tags[t].state := TagQuarantine;
    tags[t].age := 0;
    undefine tags[t].func;
    undefine tags[t].job;
    undefine tags[t].next;
    undefine tags[t].poisoned;
  else
    clear_tag(t);
  end;
end;

startstate
begin
  for t: tag_t do clear_tag(t); end;
  for f: func_t do
    clear_read(f);
    funcs[f] := FuncActive;
  end;
  for j: job_t do clear_job(j); end;
end;

-- Issue a read of two parts on a free tag
ruleset f: func_t; t: tag_t; j: job_t do
  rule "issue"
    funcs[f] = FuncActive & reads[f].state != ReadWait & tags[t].state = TagFree & !jobs[j].active
  ==>
  begin
    tags[t].state := TagBusy;
    tags[t].func := f;
    tags[t].job := j;
    tags[t].next := 0;
    tags[t].poisoned := false;
    tags[t].age := 0;
    reads[f].state := ReadWait;
    reads[f].job := j;
    reads[f].tag := t;
    reads[f].live := true;
    reads[f].got := 0;
      reads[f].freed := false;
    jobs[j].active := true;
    jobs[j].func := f;
    jobs[j].tag := t;
    jobs[j].next := 0;
    jobs[j].age := 0;
    jobs[j].sent := false;
  end;
end;

-- Host sends the next part, poisoned or not, or ends the read with UR or CA
ruleset j: job_t; k: msg_kind_e do
  rule "host sends"
    jobs[j].active & !jobs[j].sent & jobs[j].next < NumPart
  ==>
  begin
    jobs[j].sent := true;
    jobs[j].kind := k;
    jobs[j].part := jobs[j].next;
  end;
end;

-- Host never answers the rest of a read
ruleset j: job_t do
  rule "host drops"
    jobs[j].active & !jobs[j].sent
  ==>
  begin
    clear_job(j);
  end;
end;

-- Block takes one completion from the wire
ruleset j: job_t do
  rule "completion arrives"
    jobs[j].active & jobs[j].sent
  ==>
  var t: tag_t; f: func_t; p: part_t; k: msg_kind_e;
  begin
    t := jobs[j].tag;
    f := jobs[j].func;
    p := jobs[j].part;
    k := jobs[j].kind;

    -- Advance or end the host's side
    jobs[j].sent := false;
    undefine jobs[j].kind;
    undefine jobs[j].part;
    if k = MsgUr | k = MsgCa | p = NumPart - 1 then
      clear_job(j);
    else
      jobs[j].next := p + 1;
    end;

    switch tags[t].state
    case TagFree, TagQuarantine:
      -- Dropped and logged
    case TagBusy:
      -- Data must continue the read, while UR and CA match on tag and function only
      if tags[t].func != f | (tags[t].next != p & (k = MsgData | k = MsgPoison)) then
        -- Dropped and logged
      else
        -- Accepted: it must be the owner's completion
        assert tags[t].job = j "completion delivered to a read that did not issue it";
        switch k
        case MsgData:
          if reads[f].live & !tags[t].poisoned then
            reads[f].got := reads[f].got + 1;
          end;
          if p = NumPart - 1 then
            if tags[t].poisoned then finish(t, OutPoison); else finish(t, OutOk); end;
          else
            tags[t].next := p + 1;
          end;
        case MsgPoison:
          tags[t].poisoned := true;
          if p = NumPart - 1 then finish(t, OutPoison); else tags[t].next := p + 1; end;
        case MsgUr, MsgCa:
          finish(t, OutError);
        else
          error "unexpected completion kind";
        end;
      end;
    else
      error "completion in an unexpected tag state";
    end;
  end;
end;

-- Tag sweep finds an expired read
ruleset t: tag_t do
  rule "timeout"
    tags[t].state = TagBusy & tags[t].age >= Timeout
  ==>
  begin
    finish(t, OutTimeout);
  end;
end;

ruleset t: tag_t do
  rule "quarantine ends"
    tags[t].state = TagQuarantine & tags[t].age >= Quarantine
  ==>
  begin
    clear_tag(t);
  end;
end;

-- One timeout tick; a read times out between Timeout and Timeout + 2 ticks after its issue
rule "tick"
  exists t: tag_t do tags[t].state != TagFree endexists
  & forall t: tag_t do !(tags[t].state = TagBusy & tags[t].age > Timeout + 1) endforall
==>
begin
  for t: tag_t do
    if tags[t].state != TagFree & tags[t].age < MaxAge then tags[t].age := tags[t].age + 1; end;
  end;
  for j: job_t do
    if jobs[j].active then
      if jobs[j].age >= Lateness then
        clear_job(j);
      else
        jobs[j].age := jobs[j].age + 1;
      end;
    end;
  end;
end;

-- Function level reset: the read stays on its tag, its data is discarded
ruleset f: func_t do
  rule "flr"
    funcs[f] = FuncActive
  ==>
  begin
    funcs[f] := FuncTeardown;
    if reads[f].state = ReadWait then reads[f].live := false; end;
  end;
end;

ruleset f: func_t do
  rule "flr done"
    funcs[f] = FuncTeardown &
    forall t: tag_t do !(tags[t].state = TagBusy & tags[t].func = f) endforall
  ==>
  begin
    funcs[f] := FuncActive;
    clear_read(f);
  end;
end;

-- Software sees the result and moves on
ruleset f: func_t do
  rule "read retired"
    reads[f].state = ReadDone
  ==>
  begin
    clear_read(f);
  end;
end;

invariant "a tag has at most one owner"
  forall f: func_t do
    reads[f].state = ReadWait ->
      (tags[reads[f].tag].state = TagBusy & tags[reads[f].tag].func = f &
       tags[reads[f].tag].job = reads[f].job)
  endforall;

invariant "two reads never share a tag"
  forall f: func_t do forall g: func_t do
    (f != g & reads[f].state = ReadWait & reads[g].state = ReadWait) -> reads[f].tag != reads[g].tag
  endforall endforall;

invariant "a busy tag belongs to a waiting read"
  forall t: tag_t do
    tags[t].state = TagBusy ->
      (reads[tags[t].func].state = ReadWait & reads[tags[t].func].tag = t)
  endforall;

liveness "every read ends"
  forall f: func_t do reads[f].state != ReadWait endforall;
