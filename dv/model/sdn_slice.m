-- Slice pipeline under shootdown, cycle by cycle

-- One slice, its own L1 (local requester) and the L1 of one remote tile, one
-- page. Every rule is one clock cycle. The rule parameters choose what the
-- environment does in that cycle: a new local miss, a remote request reaching
-- the home, a walker read reaching memory or returning, the remote response
-- leaving the slice or reaching its L1, a G-stage lookup from a walker, a miss
-- timeout of the remote L1, and one shootdown event.

const
  EPOCH_MOD: 8;
  EPOCH_HALF: 4;
  EPOCH_START: 6;
  MAX_VER: 2;
  FENCES: 2;
  GENS: 4;
  RING_CAP: 2;
  EARLY_BUDGET: 1;
  EARLY_PHASE: 0;
  CHECK_DISCARD_ANSWERED: true;
  CHECK_LIVENESS: true;

  -- Rules decided while modelling
  RULE_MARK_BEFORE_PROBE: true;
  RULE_STAMP_AT_READ: true;
  RULE_ADVANCE_AFTER_PROBE: true;

type
  Epoch: 0..EPOCH_MOD-1;
  Ver: 0..MAX_VER;
  Src: 0..1;
  Gen: 0..GENS-1;
  Span: 0..GENS-1;
  RingIdx: 0..RING_CAP-1;

  OpKind: enum {OpNone, OpLookup, OpFill, OpProbe, OpGlookup};
  Op: record
    kind: OpKind;
    src: Src;
    ie: Epoch;
    gen: Gen;
    ver: Ver;
    hit: boolean;
    stamp: Epoch;
  end;

  Input: record
    valid: boolean;
    ie: Epoch;
    gen: Gen;
  end;

  ReqRing: record
    cnt: 0..RING_CAP;
    m: array [RingIdx] of Input;
  end;

  MtqSt: enum {MtqIdle, MtqHeld, MtqWalk};
  MtqEntry: record
    st: MtqSt;
    ie: Epoch;
    gen: Gen;
  end;

  Rsp: record
    valid: boolean;
    gen: Gen;
    ie: Epoch;
    f: Epoch;
    ver: Ver;
  end;

  L1: record
    valid: boolean;
    ver: Ver;
    miss: boolean;
    sent: boolean;
    ie: Epoch;
    li: Epoch;
    gen: Gen;
    ae: Epoch;
    span: Span;
    discarded: boolean;
  end;

  RspRing: record
    cnt: 0..RING_CAP;
    m: array [RingIdx] of Rsp;
  end;

  SdnSt: enum {SdnIdle, SdnMark, SdnProbeReq, SdnProbeBusy, SdnAck};
  EnvEv: enum {EvNone, EvFence, EvRemoteOpen, EvRemoteClose};

var
  epoch: Epoch;
  l2_valid: boolean;
  l2_ver: Ver;
  s2: Op;
  s3: Op;
  s4: Op;
  local_in: Input;
  admit_q: Input;
  req_ring: ReqRing;
  rsp_ring: RspRing;
  inside: array [Src] of boolean;
  prefer_ring: boolean;
  early: 0..EARLY_BUDGET;
  mtq: array [Src] of MtqEntry;
  walk_busy: boolean;
  walk_ep: Epoch;
  walk_nofill: boolean;
  walk_read: boolean;
  walk_ver: Ver;
  fillq_valid: boolean;
  fillq_ver: Ver;
  fillq_nofill: boolean;
  local_rsp: Rsp;
  ring_rsp: Rsp;
  l1: array [Src] of L1;
  sdn: SdnSt;
  clean_epoch: Epoch;
  window: boolean;
  r_epoch: Epoch;
  r_window: boolean;
  r_done: boolean;
  home_done: boolean;
  fence_ver: Ver;
  mem_ver: Ver;
  required: Ver;
  fences_left: 0..FENCES;

function Newer(a: Epoch; b: Epoch): boolean;
var d: 0..EPOCH_MOD-1;
begin
  d := (a + EPOCH_MOD - b) % EPOCH_MOD;
  return d != 0 & d < EPOCH_HALF;
end;

function Next(a: Epoch): Epoch;
begin
  return (a + 1) % EPOCH_MOD;
end;

function Latest(a: Epoch; b: Epoch): Epoch;
begin
  if Newer(b, a) then
    return b;
  endif;
  return a;
end;

function EpochOf(s: Src): Epoch;
begin
  if s = 0 then
    return epoch;
  endif;
  return r_epoch;
end;

function WindowOf(s: Src): boolean;
begin
  if s = 0 then
    return window;
  endif;
  return r_window;
end;

-- Ring channels, in order

procedure PushReq(e: Epoch; g: Gen);
begin
  assert req_ring.cnt < RING_CAP "request ring overflow";
  req_ring.m[req_ring.cnt].valid := true;
  req_ring.m[req_ring.cnt].ie := e;
  req_ring.m[req_ring.cnt].gen := g;
  req_ring.cnt := req_ring.cnt + 1;
end;

function PopReq(): Input;
var head: Input;
begin
  head := req_ring.m[0];
  for i: RingIdx do
    if i + 1 < req_ring.cnt then
      req_ring.m[i] := req_ring.m[i + 1];
    endif;
  endfor;
  undefine req_ring.m[req_ring.cnt - 1];
  req_ring.cnt := req_ring.cnt - 1;
  return head;
end;

procedure PushRsp(r: Rsp);
begin
  assert rsp_ring.cnt < RING_CAP "response ring overflow";
  rsp_ring.m[rsp_ring.cnt] := r;
  rsp_ring.cnt := rsp_ring.cnt + 1;
end;

function PopRsp(): Rsp;
var head: Rsp;
begin
  head := rsp_ring.m[0];
  for i: RingIdx do
    if i + 1 < rsp_ring.cnt then
      rsp_ring.m[i] := rsp_ring.m[i + 1];
    endif;
  endfor;
  undefine rsp_ring.m[rsp_ring.cnt - 1];
  rsp_ring.cnt := rsp_ring.cnt - 1;
  return head;
end;

-- Anything of the remote miss still on its way
function RemoteInFlight(): boolean;
begin
  return req_ring.cnt > 0 | inside[1] | rsp_ring.cnt > 0;
end;

-- Requests of one requester inside the slice
function InsideCount(s: Src): 0..6;
var n: 0..6;
begin
  n := 0;
  if s = 0 & local_in.valid then
    n := n + 1;
  endif;
  if s = 1 & admit_q.valid then
    n := n + 1;
  endif;
  if (s2.kind = OpLookup & s2.src = s) then
    n := n + 1;
  endif;
  if (s3.kind = OpLookup & s3.src = s) then
    n := n + 1;
  endif;
  if (s4.kind = OpLookup & s4.src = s) then
    n := n + 1;
  endif;
  if mtq[s].st != MtqIdle then
    n := n + 1;
  endif;
  if s = 0 & local_rsp.valid then
    n := n + 1;
  endif;
  if s = 1 & ring_rsp.valid then
    n := n + 1;
  endif;
  return n;
end;

-- Reissue the remote miss with the next generation
procedure Reissue();
begin
  alias l: l1[1] do
    l.gen := (l.gen + 1) % GENS;
    if l.span < GENS - 1 then
      l.span := l.span + 1;
    endif;
    l.ie := Latest(r_epoch, l.li);
    l.discarded := false;
    PushReq(l.ie, l.gen);
  end;
end;

procedure ClearOp(var o: Op);
begin
  undefine o;
  o.kind := OpNone;
end;

procedure Respond(s: Src; ie: Epoch; gen: Gen; ver: Ver; f: Epoch);
var r: Rsp;
begin
  assert inside[s] "answer to a request that was not admitted";
  r.valid := true;
  r.gen := gen;
  r.ie := ie;
  r.f := f;
  r.ver := ver;
  if s = 0 then
    assert !local_rsp.valid "local response register overrun";
    local_rsp := r;
  else
    assert !ring_rsp.valid "ring response register overrun";
    ring_rsp := r;
  endif;
end;

-- Open an L1 cleaning window
procedure OpenWindow(s: Src; e: Epoch);
begin
  l1[s].valid := false;
  undefine l1[s].ver;
  if l1[s].miss then
    l1[s].li := e;
  endif;
end;

-- Install a fill and end the miss
procedure Install(s: Src; r: Rsp);
begin
  alias l: l1[s] do
    l.valid := true;
    l.ver := r.ver;
    l.miss := false;
    l.sent := false;
    undefine l.ie;
    undefine l.li;
    undefine l.ae;
    l.span := 0;
    l.discarded := false;
  end;
end;

-- Take a fill at the local L1, which never reissues while its request is inside
procedure FillLocal(r: Rsp);
begin
  alias l: l1[0] do
    if !l.miss | !l.sent | r.gen != l.gen | r.ie != l.ie then
      error "response that no miss is waiting for";
    elsif Newer(l.ie, r.f) | Newer(l.li, r.f) then
      l.gen := (l.gen + 1) % GENS;
      l.sent := false;
      l.ie := Latest(epoch, l.li);
    else
      Install(0, r);
    endif;
  end;
end;

-- Take a fill at the remote L1. A fill of an earlier generation of the allocation
-- answers the miss when its epochs pass, and any other one is ignored.
procedure FillRemote(r: Rsp);
var d: 0..GENS-1;
begin
  alias l: l1[1] do
    d := (l.gen + GENS - r.gen) % GENS;
    if !l.miss | !l.sent then
    elsif d = 0 then
      if r.ie != l.ie | Newer(l.ie, r.f) | Newer(l.li, r.f) then
        Reissue();
      else
        Install(1, r);
      endif;
    elsif d <= l.span & l.span < GENS - 1 then
      if !Newer(l.ae, r.ie) & !Newer(r.ie, r.f) & !Newer(l.li, r.f) then
        Install(1, r);
      elsif !Newer(l.ae, r.ie) then
        -- Reissue at once, as for a dropped fill of the current generation
        Reissue();
      elsif CHECK_DISCARD_ANSWERED & l.discarded then
        error "reissue discarded and the earlier generation's answer ignored";
      endif;
    endif;
  end;
end;

startstate
begin
  epoch := EPOCH_START;
  r_epoch := EPOCH_START;
  l2_valid := false;
  undefine l2_ver;
  ClearOp(s2);
  ClearOp(s3);
  ClearOp(s4);
  undefine local_in;
  local_in.valid := false;
  undefine admit_q;
  admit_q.valid := false;
  undefine req_ring;
  req_ring.cnt := 0;
  undefine rsp_ring;
  rsp_ring.cnt := 0;
  prefer_ring := false;
  early := EARLY_BUDGET;
  for s: Src do
    undefine mtq[s];
    mtq[s].st := MtqIdle;
    undefine l1[s];
    l1[s].valid := false;
    l1[s].miss := false;
    l1[s].sent := false;
    l1[s].gen := 0;
    l1[s].span := 0;
    l1[s].discarded := false;
    inside[s] := false;
  endfor;
  walk_busy := false;
  undefine walk_ep;
  undefine walk_nofill;
  walk_read := false;
  undefine walk_ver;
  fillq_valid := false;
  undefine fillq_ver;
  undefine fillq_nofill;
  undefine local_rsp;
  local_rsp.valid := false;
  undefine ring_rsp;
  ring_rsp.valid := false;
  sdn := SdnIdle;
  undefine clean_epoch;
  window := false;
  r_window := false;
  r_done := true;
  home_done := true;
  undefine fence_ver;
  mem_ver := 0;
  required := 0;
  fences_left := FENCES;
end;

-- A run may allow the early timeout only before the first fence (EARLY_PHASE 1) or only
-- from it on (2), so that two runs cover every place of it between them
function EarlyAllowed(): boolean;
begin
  if early = 0 then
    return false;
  endif;
  return EARLY_PHASE = 0 | (EARLY_PHASE = 1 & fences_left = FENCES) |
         (EARLY_PHASE = 2 & fences_left < FENCES);
end;

ruleset new_miss: boolean; ring_arrive: boolean; walk_return: boolean; leave: boolean;
        deliver: boolean; glookup: boolean; expire: boolean; ev: EnvEv do
  rule "clock"
    (ev != EvFence | (sdn = SdnIdle & home_done & r_done & !r_window & fences_left > 0 &
                      mem_ver < MAX_VER)) &
    (ev != EvRemoteOpen | (!r_done & !r_window)) &
    (ev != EvRemoteClose | r_window) &
    (!ring_arrive | req_ring.cnt > 0) &
    (!walk_return | walk_busy) &
    (!leave | ring_rsp.valid) &
    (!deliver | rsp_ring.cnt > 0) &
    (!expire | (l1[1].miss & l1[1].sent & !deliver & (!RemoteInFlight() | EarlyAllowed()))) &
    (!new_miss | (!l1[0].miss & !l1[0].valid))
  ==>
  var grant: Op;
      rsp_local: Rsp;
      rsp_remote: Rsp;
      arrival: Input;
      was_inside: array [Src] of boolean;
      ring_valid: boolean;
      expire_early: boolean;
  begin
    expire_early := expire & RemoteInFlight();

    -- Sample the inside bits of the cycle
    for s: Src do
      was_inside[s] := inside[s];
    endfor;

    -- Deliver the local response registered last cycle
    rsp_local := local_rsp;
    local_rsp.valid := false;
    if rsp_local.valid then
      inside[0] := false;
    endif;

    -- Let the remote response leave the slice
    if leave then
      PushRsp(ring_rsp);
      inside[1] := false;
      undefine ring_rsp;
      ring_rsp.valid := false;
    endif;

    -- Retire stage 4
    switch s4.kind
    case OpLookup:
      if Newer(s4.ie, s4.stamp) then
        mtq[s4.src].st := MtqHeld;
        mtq[s4.src].ie := s4.ie;
        mtq[s4.src].gen := s4.gen;
      elsif s4.hit then
        Respond(s4.src, s4.ie, s4.gen, s4.ver, s4.stamp);
      else
        mtq[s4.src].st := MtqWalk;
        mtq[s4.src].ie := s4.ie;
        mtq[s4.src].gen := s4.gen;
      endif;
    case OpProbe:
      l2_valid := false;
      undefine l2_ver;
      if sdn = SdnProbeBusy then
        sdn := SdnAck;
      endif;
    else
    endswitch;

    -- Read or write the array in stage 2, before the stage-4 write lands
    s4 := s3;
    s3 := s2;
    switch s3.kind
    case OpLookup:
      s3.hit := l2_valid;
      if l2_valid then
        s3.ver := l2_ver;
      endif;
      if RULE_STAMP_AT_READ then
        s3.stamp := epoch;
      endif;
    case OpFill:
      l2_valid := true;
      l2_ver := s3.ver;
    else
    endswitch;

    -- Admit or discard the arriving remote request
    undefine arrival;
    arrival.valid := false;
    if ring_arrive then
      arrival := PopReq();
      if was_inside[1] then
        l1[1].discarded := l1[1].miss & l1[1].sent & arrival.gen = l1[1].gen;
        undefine arrival;
        arrival.valid := false;
      else
        inside[1] := true;
      endif;
    endif;
    ring_valid := admit_q.valid | arrival.valid;

    -- Arbitrate: probe, fills, G-stage lookups, replays, then local and ring in turn
    ClearOp(grant);
    if sdn = SdnProbeReq then
      grant.kind := OpProbe;
      sdn := SdnProbeBusy;
    elsif fillq_valid & !fillq_nofill then
      grant.kind := OpFill;
      grant.ver := fillq_ver;
      fillq_valid := false;
      undefine fillq_ver;
      undefine fillq_nofill;
    elsif glookup then
      grant.kind := OpGlookup;
    elsif exists s: Src do mtq[s].st = MtqHeld & !Newer(mtq[s].ie, epoch) endexists then
      for s: Src do
        if grant.kind = OpNone & mtq[s].st = MtqHeld & !Newer(mtq[s].ie, epoch) then
          grant.kind := OpLookup;
          grant.src := s;
          grant.ie := mtq[s].ie;
          grant.gen := mtq[s].gen;
          mtq[s].st := MtqIdle;
          undefine mtq[s].ie;
          undefine mtq[s].gen;
        endif;
      endfor;
    elsif local_in.valid & !(ring_valid & prefer_ring) then
      grant.kind := OpLookup;
      grant.src := 0;
      grant.ie := local_in.ie;
      grant.gen := local_in.gen;
      local_in.valid := false;
      undefine local_in.ie;
      undefine local_in.gen;
      prefer_ring := true;
    elsif ring_valid then
      grant.kind := OpLookup;
      grant.src := 1;
      if admit_q.valid then
        grant.ie := admit_q.ie;
        grant.gen := admit_q.gen;
        undefine admit_q;
        admit_q.valid := false;
      else
        grant.ie := arrival.ie;
        grant.gen := arrival.gen;
        undefine arrival;
        arrival.valid := false;
      endif;
      prefer_ring := false;
    endif;

    -- Queue an admitted arrival that arbitration did not take
    if arrival.valid then
      assert !admit_q.valid "admission queue overflow";
      admit_q := arrival;
    endif;
    if !RULE_STAMP_AT_READ & grant.kind = OpLookup then
      grant.stamp := epoch;
    endif;
    s2 := grant;

    -- Drop a queued fill that cleaning marked
    if fillq_valid & fillq_nofill then
      fillq_valid := false;
      undefine fillq_ver;
      undefine fillq_nofill;
    endif;

    -- Walker, whose leaf read reaches memory before its data returns
    if walk_busy & walk_return & !walk_read then
      walk_read := true;
      walk_ver := mem_ver;
    elsif walk_busy & walk_return then
      if walk_nofill then
        walk_ep := epoch;
        walk_nofill := false;
        walk_read := false;
        undefine walk_ver;
      elsif !fillq_valid then
        fillq_valid := true;
        fillq_ver := walk_ver;
        fillq_nofill := false;
        for s: Src do
          if mtq[s].st = MtqWalk & !Newer(mtq[s].ie, walk_ep) then
            Respond(s, mtq[s].ie, mtq[s].gen, walk_ver, walk_ep);
            mtq[s].st := MtqIdle;
            undefine mtq[s].ie;
            undefine mtq[s].gen;
          endif;
        endfor;
        walk_busy := false;
        undefine walk_ep;
        undefine walk_nofill;
        walk_read := false;
        undefine walk_ver;
      endif;
    elsif !walk_busy & exists s: Src do mtq[s].st = MtqWalk endexists then
      walk_busy := true;
      walk_ep := epoch;
      walk_nofill := false;
    endif;

    -- Shootdown engine of this tile
    switch sdn
    case SdnMark:
      sdn := SdnProbeReq;
    case SdnAck:
      epoch := clean_epoch;
      window := false;
      home_done := true;
      sdn := SdnIdle;
      undefine clean_epoch;
    else
    endswitch;
    if !RULE_ADVANCE_AFTER_PROBE & sdn = SdnProbeBusy then
      epoch := clean_epoch;
    endif;

    switch ev
    case EvFence:
      -- Software writes the PTE, then the broadcast reaches both tiles
      mem_ver := mem_ver + 1;
      fence_ver := mem_ver;
      fences_left := fences_left - 1;
      clean_epoch := Next(epoch);
      window := true;
      home_done := false;
      r_done := false;
      OpenWindow(0, clean_epoch);
      if RULE_MARK_BEFORE_PROBE then
        if walk_busy then
          walk_nofill := true;
        endif;
        if fillq_valid then
          fillq_nofill := true;
        endif;
        sdn := SdnMark;
      else
        sdn := SdnProbeReq;
      endif;
    case EvRemoteOpen:
      r_window := true;
      OpenWindow(1, Next(r_epoch));
    case EvRemoteClose:
      r_window := false;
      r_epoch := Next(r_epoch);
      r_done := true;
    else
    endswitch;

    -- Shootdown complete once both tiles have acknowledged
    if !isundefined(fence_ver) & home_done & r_done & !r_window then
      if fence_ver > required then
        required := fence_ver;
      endif;
      undefine fence_ver;
    endif;

    -- Fills reach the L1s
    if rsp_local.valid then
      FillLocal(rsp_local);
    endif;
    if deliver then
      rsp_remote := PopRsp();
      FillRemote(rsp_remote);
    endif;

    -- Time out the remote miss, early only within the budget
    if expire then
      if expire_early then
        early := early - 1;
      endif;
      Reissue();
    endif;

    -- Misses issue
    if new_miss then
      l1[0].miss := true;
      l1[0].sent := false;
      if window then
        l1[0].li := clean_epoch;
      else
        l1[0].li := epoch;
      endif;
      l1[0].ie := Latest(epoch, l1[0].li);
    endif;
    if l1[0].miss & !l1[0].sent & !local_in.valid then
      assert !inside[0] "local miss issued while its request is inside";
      inside[0] := true;
      local_in.valid := true;
      local_in.ie := l1[0].ie;
      local_in.gen := l1[0].gen;
      l1[0].sent := true;
    endif;
    if !l1[1].miss & !l1[1].valid then
      l1[1].miss := true;
      l1[1].sent := false;
      if r_window then
        l1[1].li := Next(r_epoch);
      else
        l1[1].li := r_epoch;
      endif;
      l1[1].ie := Latest(r_epoch, l1[1].li);
      l1[1].ae := r_epoch;
      l1[1].span := 0;
      l1[1].discarded := false;
    endif;
    if l1[1].miss & !l1[1].sent then
      PushReq(l1[1].ie, l1[1].gen);
      l1[1].sent := true;
    endif;
  end;
endruleset;

invariant "no invalidated translation after a completed shootdown"
  forall s: Src do
    l1[s].valid -> l1[s].ver >= required
  endforall;

invariant "at most one request of each requester inside the slice, as its inside bit says"
  forall s: Src do
    (inside[s] -> InsideCount(s) = 1) & (!inside[s] -> InsideCount(s) = 0)
  endforall;

liveness "every miss is answered"
  !CHECK_LIVENESS | (!l1[0].miss & !l1[1].miss);
