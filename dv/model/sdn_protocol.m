-- Shootdown protocol, message level

-- Tile 0 is the sequencer and tile 1 is the home slice of the one page that
-- the model translates, so the miss of tile 0 and its fill cross the ring.
-- The rule switches select the protocol as first written (false) or with the
-- rules that the model runs added (true).

const
  NUM_TILES: 2;
  HOME: 1;
  EPOCH_MOD: 32;
  EPOCH_HALF: 16;
  EPOCH_START: 29;
  EPOCH_JUMP: 8;
  NUM_MOD: 16;
  CHAN_CAP: 3;
  LCHAN_CAP: 2;
  SEQ_RETRIES: 1;
  SLOT_RETRIES: 1;
  QUERY_RETRIES: 1;
  RESTART_LIMIT: 1;
  LOSS_BUDGET: 1;
  EARLY_BUDGET: 0;
  EARLY_KIND: 0;
  SHORT_BUDGET: 2;
  TILE_RESET_BUDGET: 0;
  SEQ_RESET_BUDGET: 0;
  RESET_FIRST: 0;
  RESET_LAST: 12;
  RESET_DURING: 0;
  FENCES_TILE0: 1;
  FENCES_TILE1: 1;
  INBOUND_TILE1: 0;
  MAX_VER: 3;
  MAX_BCASTS: 12;
  LOOKUPS: true;
  LOOKUPS_TILE1: false;
  CHECK_LIVENESS: true;
  TIMING_RAISED: false;

  -- Rules decided while modelling
  RULE_SYNC_NEW_NUMBER: true;
  RULE_SYNC_CLEARS_QUEUE: true;
  RULE_REISSUE_AT_INVALIDATION: true;
  RULE_RESTART_AFTER_EPOCH: true;
  RULE_HOLD: true;
  RULE_RELEASE_AT_REQUESTER: true;
  RULE_RELEASE_EVERY_ANSWER: true;
  RULE_QUERY_RECEIVED: true;
  RULE_ALWAYS_ACCEPT: true;
  RULE_CATCH_UP: true;
  RULE_RECOVERY_JUMP: true;
  RULE_SLOT_GIVES_UP: true;
  RULE_CANCEL: true;
  RULE_REPEAT_ANSWERED: true;
  RULE_CARRIED_TIMING: true;
  RULE_SYNC_AT_DONE: true;
  RULE_HOLD_OUTLASTS_WALK: true;
  RULE_CANCELLED_CATCH_UP: true;
  RULE_RELEASE_DROPPED: true;
  RULE_RELEASE_OWED: true;

type
  Tile: 0..NUM_TILES-1;
  Slot: 0..1;
  Epoch: 0..EPOCH_MOD-1;
  ReqNum: 0..NUM_MOD-1;
  Ver: 0..MAX_VER;
  Life: 0..TILE_RESET_BUDGET+SEQ_RESET_BUDGET;
  Owed: -NUM_TILES..NUM_TILES;
  Gen: 0..1;
  FenceCount: 0..2;
  ChanIdx: 0..CHAN_CAP-1;
  LChanIdx: 0..LCHAN_CAP-1;

  InvKind: enum {MsgReq, MsgBcast, MsgAck, MsgDone, MsgQuery, MsgQReply, MsgRelease, MsgCancel};

  InvMsg: record
    kind: InvKind;
    slot: Slot;
    num: ReqNum;
    sync: boolean;
    hold: boolean;
    failed: boolean;
    evalid: boolean;
    epoch: Epoch;
    recov: boolean;
    noop: boolean;
    ver: Ver;
    origin: Tile;
    long: boolean;
    first: boolean;
    resend: boolean;
  end;

  Chan: record
    cnt: 0..CHAN_CAP;
    m: array [ChanIdx] of InvMsg;
  end;

  LMsg: record
    gen: Gen;
    ie: Epoch;
    f: Epoch;
    ver: Ver;
    life: Life;
    hold: boolean;
  end;

  LChan: record
    cnt: 0..LCHAN_CAP;
    m: array [LChanIdx] of LMsg;
  end;

  CleanSt: enum {CleanIdle, CleanMarked, CleanProbed};
  SlotSt: enum {SlotIdle, SlotWait};
  MissSt: enum {MissIdle, MissWait};
  MtqSt: enum {MtqIdle, MtqHeld, MtqWalk};
  WalkSt: enum {WalkIdle, WalkRead, WalkDone, WalkRestart};
  SeqSt: enum {SeqQuery, SeqIdle, SeqBcast, SeqHold};

  SlotState: record
    st: SlotSt;
    num: ReqNum;
    sync: boolean;
    ver: Ver;
    repeats: 0..SLOT_RETRIES;
  end;

  MtqEntry: record
    st: MtqSt;
    gen: Gen;
    ie: Epoch;
    life: Life;
  end;

  TileState: record
    evalid: boolean;
    epoch: Epoch;
    synced: boolean;
    clean: CleanSt;
    clean_epoch: Epoch;
    clean_full: boolean;
    clean_noop: boolean;
    hold: boolean;
    hold_epoch: Epoch;
    own_long: boolean;
    carried_long: boolean;
    clean_sync: boolean;
    l1_valid: boolean;
    l1_ver: Ver;
    miss: MissSt;
    miss_gen: Gen;
    miss_ie: Epoch;
    miss_li: Epoch;
    orphans: 0..2;
    owed_v: boolean;
    owed_ep: Epoch;
    slot: array [Slot] of SlotState;
    l2_valid: boolean;
    l2_ver: Ver;
    mtq: array [Tile] of MtqEntry;
    walk: WalkSt;
    walk_ep: Epoch;
    walk_ver: Ver;
    walk_nofill: boolean;
    walk_mark: Epoch;
    walk_restarts: 0..RESTART_LIMIT+3;
    life: Life;
    pend_v: boolean;
    pend: InvMsg;
    oack_v: boolean;
    oack: InvMsg;
    oreq_v: array [Slot] of boolean;
    oreq: array [Slot] of InvMsg;
    oqr_v: boolean;
    oqr: InvMsg;
    orel_v: boolean;
    orel: InvMsg;
    ocnt_v: boolean;
    ocnt: InvMsg;
  end;

  QueueEntry: record
    valid: boolean;
    num: ReqNum;
    sync: boolean;
    ver: Ver;
  end;

  -- Last completed request of an entry, answered again on a repeat
  DoneEntry: record
    valid: boolean;
    num: ReqNum;
    failed: boolean;
    ver: Ver;
    owe: boolean;
  end;

  SeqState: record
    st: SeqSt;
    epoch: Epoch;
    queue: array [Tile] of array [Slot] of QueueEntry;
    done_store: array [Tile] of array [Slot] of DoneEntry;
    act_long: boolean;
    act_superseded: boolean;
    act_tile: Tile;
    act_slot: Slot;
    act_num: ReqNum;
    act_sync: boolean;
    act_ver: Ver;
    act_recov: boolean;
    act_catchup: boolean;
    catchup: boolean;
    act_epoch: Epoch;
    acked: array [Tile] of boolean;
    retries: 0..SEQ_RETRIES;
    hold_req: boolean;
    hold_tile: Tile;
    hold_epoch: Epoch;
    counted: boolean;
    owed: Owed;
    replied: array [Tile] of boolean;
    q_valid: boolean;
    q_max: Epoch;
    q_retries: 0..QUERY_RETRIES;
    obc_v: array [Tile] of boolean;
    obc: array [Tile] of InvMsg;
    odone_v: boolean;
    odone_tile: Tile;
    odone: InvMsg;
    oq_v: array [Tile] of boolean;
  end;

var
  tiles: array [Tile] of TileState;
  seq: SeqState;
  down: array [Tile] of Chan;
  up: array [Tile] of Chan;
  lreq: array [Tile] of LChan;
  lrsp: array [Tile] of LChan;
  mem_ver: Ver;
  required: Ver;
  losses: 0..LOSS_BUDGET;
  early: 0..EARLY_BUDGET;
  shorts: 0..SHORT_BUDGET;
  tile_resets: 0..TILE_RESET_BUDGET;
  seq_resets: 0..SEQ_RESET_BUDGET;
  bcasts: 0..MAX_BCASTS;
  fences_left: array [Tile] of array [Slot] of FenceCount;

-- Epoch arithmetic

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

-- Channels

procedure Push(var c: Chan; m: InvMsg);
begin
  assert c.cnt < CHAN_CAP "invalidation channel overflow";
  c.m[c.cnt] := m;
  c.cnt := c.cnt + 1;
end;

procedure Remove(var c: Chan; i: ChanIdx);
begin
  for j: ChanIdx do
    if j >= i & j + 1 < c.cnt then
      c.m[j] := c.m[j + 1];
    endif;
  endfor;
  undefine c.m[c.cnt - 1];
  c.cnt := c.cnt - 1;
end;

procedure LPush(var c: LChan; m: LMsg);
begin
  assert c.cnt < LCHAN_CAP "lookup channel overflow";
  c.m[c.cnt] := m;
  c.cnt := c.cnt + 1;
end;

procedure LPop(var c: LChan);
begin
  for j: LChanIdx do
    if j + 1 < c.cnt then
      c.m[j] := c.m[j + 1];
    endif;
  endfor;
  undefine c.m[c.cnt - 1];
  c.cnt := c.cnt - 1;
end;

-- Message builders

function MkReq(s: Slot; n: ReqNum; sy: boolean; v: Ver): InvMsg;
var m: InvMsg;
begin
  undefine m;
  m.resend := false;
  m.kind := MsgReq;
  m.slot := s;
  m.num := n;
  m.sync := sy;
  m.ver := v;
  return m;
end;

function MkBcast(e: Epoch; rc: boolean; np: boolean): InvMsg;
var m: InvMsg;
begin
  undefine m;
  m.kind := MsgBcast;
  m.epoch := e;
  m.recov := rc;
  m.noop := np;
  return m;
end;

function MkAck(e: Epoch; h: boolean): InvMsg;
var m: InvMsg;
begin
  undefine m;
  m.kind := MsgAck;
  m.epoch := e;
  m.hold := h;
  return m;
end;

-- A release gives the number of tagged answers that a tile's L1s took, and the home tile's
-- count (hold set) the number of answers it tagged
function MkRelease(e: Epoch; n: ReqNum; c: boolean): InvMsg;
var m: InvMsg;
begin
  undefine m;
  m.kind := MsgRelease;
  m.epoch := e;
  m.num := n;
  m.hold := c;
  return m;
end;

function MkDone(s: Slot; n: ReqNum; sy: boolean; fl: boolean; v: Ver): InvMsg;
var m: InvMsg;
begin
  undefine m;
  m.kind := MsgDone;
  m.slot := s;
  m.num := n;
  m.sync := sy;
  m.failed := fl;
  m.ver := v;
  return m;
end;

function MkCancel(s: Slot; n: ReqNum): InvMsg;
var m: InvMsg;
begin
  undefine m;
  m.kind := MsgCancel;
  m.slot := s;
  m.num := n;
  return m;
end;

function MkQuery(): InvMsg;
var m: InvMsg;
begin
  undefine m;
  m.kind := MsgQuery;
  return m;
end;

function MkQReply(ev: boolean; e: Epoch): InvMsg;
var m: InvMsg;
begin
  undefine m;
  m.kind := MsgQReply;
  m.evalid := ev;
  if ev then
    m.epoch := e;
  endif;
  return m;
end;

function MkLookup(g: Gen; ie: Epoch; lf: Life): LMsg;
var m: LMsg;
begin
  undefine m;
  m.gen := g;
  m.ie := ie;
  m.life := lf;
  return m;
end;

function MkFill(g: Gen; ie: Epoch; f: Epoch; v: Ver; lf: Life): LMsg;
var m: LMsg;
begin
  m.gen := g;
  m.ie := ie;
  m.f := f;
  m.ver := v;
  m.life := lf;
  m.hold := false;
  return m;
end;

-- Budgets of timeouts that fire while their answer is on its way

-- A run may allow the early timeouts only at the slots (EARLY_KIND 1) or only at the
-- sequencer (2), so that two runs cover every place of them between them
function EarlyAllowed(at_slot: boolean): boolean;
begin
  if early >= EARLY_BUDGET then
    return false;
  endif;
  return EARLY_KIND = 0 | (EARLY_KIND = 1 & at_slot) | (EARLY_KIND = 2 & !at_slot);
end;

-- Progress checks that enable a timeout without the early budget

function ReqInFlight(t: Tile; s: Slot): boolean;
begin
  if exists i: ChanIdx do
       i < up[t].cnt & up[t].m[i].kind = MsgReq & up[t].m[i].slot = s
     endexists then
    return true;
  endif;
  if exists i: ChanIdx do
       i < down[t].cnt & down[t].m[i].kind = MsgDone & down[t].m[i].slot = s
     endexists then
    return true;
  endif;
  if seq.queue[t][s].valid | tiles[t].oreq_v[s] then
    return true;
  endif;
  if seq.odone_v & seq.odone_tile = t & seq.odone.slot = s then
    return true;
  endif;
  if seq.done_store[t][s].valid & seq.done_store[t][s].owe then
    return true;
  endif;
  if (seq.st = SeqBcast) & !seq.act_recov & !seq.act_catchup & seq.act_tile = t &
     seq.act_slot = s then
    return true;
  endif;
  return false;
end;

function BcastInFlight(t: Tile): boolean;
begin
  if exists i: ChanIdx do
       i < down[t].cnt & down[t].m[i].kind = MsgBcast & down[t].m[i].epoch = seq.act_epoch
     endexists then
    return true;
  endif;
  if exists i: ChanIdx do
       i < up[t].cnt & up[t].m[i].kind = MsgAck & up[t].m[i].epoch = seq.act_epoch
     endexists then
    return true;
  endif;
  if tiles[t].clean != CleanIdle & tiles[t].clean_epoch = seq.act_epoch then
    return true;
  endif;
  if seq.obc_v[t] then
    return true;
  endif;
  if tiles[t].pend_v & tiles[t].pend.epoch = seq.act_epoch then
    return true;
  endif;
  if tiles[t].oack_v & tiles[t].oack.epoch = seq.act_epoch then
    return true;
  endif;
  return false;
end;

function ReleaseInFlight(t: Tile): boolean;
begin
  if tiles[t].hold | (tiles[t].oack_v & !tiles[t].oack.hold) then
    return true;
  endif;
  return exists i: ChanIdx do
    i < up[t].cnt & up[t].m[i].kind = MsgAck & !up[t].m[i].hold
  endexists;
end;

-- With the release at the requester, a release can still come while the held walk runs,
-- while its tagged answer travels to a requester of the current life, and while the
-- requester's release waits or travels
function HeldAnswerInFlight(): boolean;
begin
  if tiles[HOME].hold | (tiles[HOME].ocnt_v & tiles[HOME].ocnt.epoch = seq.hold_epoch) then
    return true;
  endif;
  return exists r: Tile do
    (exists i: LChanIdx do
       i < lrsp[r].cnt & lrsp[r].m[i].hold & lrsp[r].m[i].life = tiles[r].life
     endexists) |
    (tiles[r].orel_v & tiles[r].orel.epoch = seq.hold_epoch) |
    (tiles[r].owed_v & tiles[r].owed_ep = seq.hold_epoch) |
    (exists i: ChanIdx do
       i < up[r].cnt & up[r].m[i].kind = MsgRelease & up[r].m[i].epoch = seq.hold_epoch
     endexists)
  endexists;
end;

function QueryInFlight(t: Tile): boolean;
begin
  if seq.oq_v[t] | tiles[t].oqr_v then
    return true;
  endif;
  return exists i: ChanIdx do
    (i < down[t].cnt & down[t].m[i].kind = MsgQuery) |
    (i < up[t].cnt & up[t].m[i].kind = MsgQReply)
  endexists;
end;

function CancelInFlight(t: Tile; s: Slot; n: ReqNum): boolean;
begin
  if tiles[t].oreq_v[s] & tiles[t].oreq[s].kind = MsgCancel & tiles[t].oreq[s].num = n then
    return true;
  endif;
  return exists i: ChanIdx do
    i < up[t].cnt & up[t].m[i].kind = MsgCancel & up[t].m[i].slot = s & up[t].m[i].num = n
  endexists;
end;

-- A slot sizes its window from the timing of the last broadcast its tile took, or from its
-- own register as first built. The window is short while the sequencer times long when it
-- would run out before the sequencer's own repeats.
function WindowLong(t: Tile): boolean;
begin
  if RULE_CARRIED_TIMING then
    return tiles[t].carried_long;
  endif;
  return tiles[t].own_long;
end;

function ShortWindow(t: Tile): boolean;
begin
  if WindowLong(t) then
    return false;
  endif;
  if seq.st = SeqBcast then
    return seq.act_long;
  endif;
  return tiles[0].own_long;
end;

-- Tile helpers

function Ready(t: Tile): boolean;
begin
  return tiles[t].evalid & tiles[t].synced;
end;

procedure SendAck(t: Tile; e: Epoch);
begin
  tiles[t].oack := MkAck(e, tiles[t].hold);
  tiles[t].oack_v := true;
end;

procedure IssueMiss(t: Tile);
begin
  alias tl: tiles[t] do
    if RULE_REISSUE_AT_INVALIDATION then
      tl.miss_ie := Latest(tl.epoch, tl.miss_li);
    else
      tl.miss_ie := tl.epoch;
    endif;
    LPush(lreq[t], MkLookup(tl.miss_gen, tl.miss_ie, tl.life));
  end;
end;

procedure StartClean(t: Tile; e: Epoch; full: boolean; noop: boolean);
begin
  alias tl: tiles[t] do
    tl.clean := CleanMarked;
    tl.clean_epoch := e;
    tl.clean_full := full;
    tl.clean_noop := noop;
    if !noop | full then
      -- Open the L1 window and mark misses
      tl.l1_valid := false;
      undefine tl.l1_ver;
      if tl.miss = MissWait then
        tl.miss_li := e;
        if full then
          -- Reissue a stale miss with the next generation
          if tl.orphans < 2 then
            tl.orphans := tl.orphans + 1;
          else
            error "orphan count";
          endif;
          tl.miss_gen := 1 - tl.miss_gen;
          IssueMiss(t);
        endif;
      endif;

      -- Mark walks and queued fills no-fill
      if tl.walk = WalkRead | tl.walk = WalkDone then
        tl.walk_nofill := true;
        tl.walk_mark := e;
        if RULE_HOLD & tl.walk_restarts >= RESTART_LIMIT then
          tl.hold := true;
          tl.hold_epoch := e;
        endif;
      elsif tl.walk = WalkRestart then
        tl.walk_mark := e;
      endif;
    endif;
  end;
end;

procedure ResetTile(t: Tile);
begin
  alias tl: tiles[t] do
    undefine tl;
    tl.evalid := false;
    tl.synced := false;
    tl.clean := CleanIdle;
    tl.hold := false;
    tl.own_long := false;
    tl.carried_long := false;
    tl.l1_valid := false;
    tl.miss := MissIdle;
    tl.miss_gen := 0;
    tl.orphans := 0;
    tl.owed_v := false;
    for s: Slot do
      tl.slot[s].st := SlotIdle;
      tl.slot[s].num := 0;
      tl.slot[s].sync := false;
      tl.slot[s].repeats := 0;
    endfor;
    tl.l2_valid := false;
    for r: Tile do
      tl.mtq[r].st := MtqIdle;
    endfor;
    tl.walk := WalkIdle;
    tl.walk_restarts := 0;
    tl.pend_v := false;
    tl.oack_v := false;
    tl.oqr_v := false;
    tl.orel_v := false;
    tl.ocnt_v := false;
    for s: Slot do
      tl.oreq_v[s] := false;
    endfor;
  end;
end;

procedure SendSync(t: Tile);
begin
  alias sl: tiles[t].slot[0] do
    sl.st := SlotWait;
    sl.sync := true;
    sl.num := (sl.num + 1) % NUM_MOD;
    undefine sl.ver;
    tiles[t].oreq[0] := MkReq(0, sl.num, true, 0);
    tiles[t].oreq_v[0] := true;
  end;
end;

-- Sequencer helpers

-- A broadcast carries its entry and the timing that the sequencer applies to it
function BcastFromSeq(e: Epoch; recov: boolean; noop: boolean): InvMsg;
var m: InvMsg;
begin
  m := MkBcast(e, recov, noop);
  m.long := seq.act_long;
  m.first := false;
  if !recov & !seq.act_catchup then
    m.origin := seq.act_tile;
    m.slot := seq.act_slot;
    m.num := seq.act_num;
    m.sync := seq.act_sync;
  else
    m.origin := 0;
    m.sync := true;
  endif;
  return m;
end;

procedure StartBcast(e: Epoch; recov: boolean; noop: boolean);
begin
  assert bcasts < MAX_BCASTS "broadcast budget too small for the epoch window";
  bcasts := bcasts + 1;
  seq.act_epoch := e;
  seq.act_recov := recov;
  seq.act_long := tiles[0].own_long;
  seq.act_superseded := false;
  seq.retries := 0;
  seq.hold_req := false;
  undefine seq.hold_tile;
  seq.counted := false;
  seq.owed := 0;
  for t: Tile do
    seq.acked[t] := false;
    seq.obc[t] := BcastFromSeq(e, recov, noop);
    seq.obc[t].first := true;
    seq.obc_v[t] := true;
  endfor;
  seq.st := SeqBcast;
end;

-- A copy of a cancelled broadcast that has not reached the ring leaves in catch-up form, which
-- only moves a tile's epoch on. As first built it kept the request's operands.
function CancelledCopy(m: InvMsg): InvMsg;
var c: InvMsg;
begin
  c := m;
  if RULE_CANCELLED_CATCH_UP then
    c.origin := 0;
    c.sync := true;
    c.noop := true;
    c.first := false;
    undefine c.slot;
    undefine c.num;
  endif;
  return c;
end;

procedure FinishBcast(failed: boolean; cancelled: boolean);
begin
  -- Follow a failed broadcast with one catch-up broadcast, which cleans nothing at
  -- the tiles that are in step and is a gap at a tile that missed the failed one
  if failed & RULE_CATCH_UP & !seq.act_catchup then
    seq.catchup := true;
  endif;
  if !seq.act_recov & !seq.act_catchup & !cancelled then
    seq.odone := MkDone(seq.act_slot, seq.act_num, seq.act_sync, failed, seq.act_ver);
    seq.odone_tile := seq.act_tile;
    seq.odone_v := true;
    if RULE_REPEAT_ANSWERED & !seq.act_sync & !seq.act_superseded then
      -- Keep the done, so that a repeat of the request is answered without a broadcast
      alias d: seq.done_store[seq.act_tile][seq.act_slot] do
        d.valid := true;
        d.num := seq.act_num;
        d.failed := failed;
        d.ver := seq.act_ver;
        d.owe := false;
      end;
    endif;
  endif;
  if seq.hold_req & !failed & !(seq.counted & seq.owed <= 0) then
    seq.st := SeqHold;
    seq.hold_epoch := seq.act_epoch;
  else
    seq.st := SeqIdle;
    undefine seq.hold_tile;
    undefine seq.counted;
    undefine seq.owed;
  endif;
  seq.hold_req := false;
  undefine seq.act_tile;
  undefine seq.act_slot;
  undefine seq.act_num;
  undefine seq.act_sync;
  undefine seq.act_ver;
  undefine seq.act_recov;
  undefine seq.act_catchup;
  undefine seq.act_epoch;
  undefine seq.act_long;
  undefine seq.act_superseded;
  for t: Tile do
    undefine seq.acked[t];
    if !(cancelled & seq.obc_v[t]) then
      seq.obc_v[t] := false;
      undefine seq.obc[t];
    endif;
  endfor;
  undefine seq.retries;
end;

procedure ResetSeq();
begin
  undefine seq;
  seq.st := SeqQuery;
  seq.odone_v := false;
  seq.catchup := false;
  for t: Tile do
    seq.obc_v[t] := false;
    for s: Slot do
      seq.queue[t][s].valid := false;
      seq.done_store[t][s].valid := false;
    endfor;
    seq.replied[t] := false;
    seq.oq_v[t] := true;
  endfor;
  seq.q_valid := false;
  seq.q_retries := 0;
end;

procedure FinishQuery();
begin
  -- Without any valid reply the flush starts from an arbitrary epoch
  if seq.q_valid & RULE_RECOVERY_JUMP then
    seq.epoch := (seq.q_max + 1 + EPOCH_JUMP) % EPOCH_MOD;
  elsif seq.q_valid then
    seq.epoch := Next(seq.q_max);
  else
    seq.epoch := EPOCH_START;
  endif;
  undefine seq.replied;
  undefine seq.q_valid;
  undefine seq.q_max;
  undefine seq.q_retries;
  seq.act_sync := false;
  seq.act_catchup := false;
  StartBcast(seq.epoch, true, false);
end;

startstate
begin
  for t: Tile do
    ResetTile(t);
    tiles[t].evalid := true;
    tiles[t].epoch := EPOCH_START;
    tiles[t].synced := true;
    tiles[t].own_long := TIMING_RAISED;
    tiles[t].carried_long := TIMING_RAISED;
    tiles[t].life := 0;
    undefine lreq[t];
    lreq[t].cnt := 0;
    undefine lrsp[t];
    lrsp[t].cnt := 0;
    undefine down[t];
    down[t].cnt := 0;
    undefine up[t];
    up[t].cnt := 0;
  endfor;
  fences_left[0][0] := FENCES_TILE0;
  fences_left[0][1] := 0;
  fences_left[1][0] := FENCES_TILE1;
  fences_left[1][1] := INBOUND_TILE1;
  undefine seq;
  seq.st := SeqIdle;
  seq.epoch := EPOCH_START;
  seq.odone_v := false;
  seq.catchup := false;
  for t: Tile do
    seq.obc_v[t] := false;
    seq.oq_v[t] := false;
    for s: Slot do
      seq.queue[t][s].valid := false;
      seq.done_store[t][s].valid := false;
    endfor;
  endfor;
  mem_ver := 0;
  required := 0;
  losses := 0;
  early := 0;
  shorts := 0;
  tile_resets := 0;
  seq_resets := 0;
  bcasts := 0;
end;

-- Originators

ruleset t: Tile; s: Slot do
  rule "fence issued"
    tiles[t].slot[s].st = SlotIdle & fences_left[t][s] > 0 & Ready(t) &
    mem_ver < MAX_VER
  ==>
  begin
    alias sl: tiles[t].slot[s] do
      mem_ver := mem_ver + 1;
      fences_left[t][s] := fences_left[t][s] - 1;
      sl.st := SlotWait;
      sl.sync := false;
      sl.ver := mem_ver;
      sl.num := (sl.num + 1) % NUM_MOD;
      sl.repeats := 0;
      tiles[t].oreq[s] := MkReq(s, sl.num, false, sl.ver);
      tiles[t].oreq_v[s] := true;
    end;
  end;

  rule "request timeout"
    tiles[t].slot[s].st = SlotWait &
    (EarlyAllowed(true) | !ReqInFlight(t, s) | (ShortWindow(t) & shorts < SHORT_BUDGET))
  ==>
  var short: boolean;
  begin
    short := false;
    if ReqInFlight(t, s) & ShortWindow(t) & shorts < SHORT_BUDGET then
      short := true;
      shorts := shorts + 1;
    elsif ReqInFlight(t, s) then
      early := early + 1;
    endif;
    alias sl: tiles[t].slot[s] do
      if sl.sync & RULE_SYNC_NEW_NUMBER then
        SendSync(t);
      elsif !sl.sync & RULE_SLOT_GIVES_UP & sl.repeats = SLOT_RETRIES then
        -- The slot completes with failed status and a fatal record naming tile 0, and
        -- cancels its request at the sequencer
        if short then
          error "slot gave up while the sequencer still worked on its request";
        endif;
        sl.st := SlotIdle;
        sl.repeats := 0;
        if RULE_CANCEL then
          tiles[t].oreq[s] := MkCancel(s, sl.num);
          tiles[t].oreq_v[s] := true;
        else
          tiles[t].oreq_v[s] := false;
          undefine tiles[t].oreq[s];
        endif;
        undefine sl.ver;
      else
        if !sl.sync then
          sl.repeats := sl.repeats + 1;
        endif;
        tiles[t].oreq[s] := MkReq(s, sl.num, sl.sync, sl.sync ? 0 : sl.ver);
        tiles[t].oreq[s].resend := true;
        tiles[t].oreq_v[s] := true;
      endif;
    end;
  end;
endruleset;

-- Messages reaching a tile from the sequencer

-- As first reviewed, a sync completed once the tile acknowledged the first copy of one of its
-- own sync broadcasts. A copy from an earlier life can complete it before its own sync has
-- cleared that life's queued requests, so the rule in force completes it at its done.
procedure SyncAtOwnBcast(t: Tile);
begin
  alias sl: tiles[t].slot[0] do
    if !RULE_SYNC_AT_DONE & sl.st = SlotWait & sl.sync then
      tiles[t].synced := true;
      sl.st := SlotIdle;
      tiles[t].oreq_v[0] := false;
      undefine tiles[t].oreq[0];
    endif;
  end;
end;

procedure TakeBcast(t: Tile; m: InvMsg);
begin
    alias tl: tiles[t] do
      -- Remember only the first copy of one of this tile's own sync broadcasts
      if !m.recov & m.first & m.sync & m.origin = t & t != 0 & m.slot = 0 then
        tl.clean_sync := true;
      else
        tl.clean_sync := false;
      endif;
      if !tl.evalid | (m.recov & m.epoch != tl.epoch) then
        StartClean(t, m.epoch, true, m.noop);
      elsif m.epoch = Next(tl.epoch) then
        StartClean(t, m.epoch, false, m.noop);
      elsif Newer(m.epoch, tl.epoch) then
        StartClean(t, m.epoch, true, m.noop);
      else
        -- Duplicate of an epoch already cleaned
        SendAck(t, m.epoch);
        if tl.clean_sync then
          SyncAtOwnBcast(t);
        endif;
        undefine tl.clean_sync;
      endif;
    end;
end;


ruleset t: Tile do
  rule "tile takes broadcast"
    down[t].cnt > 0 & down[t].m[0].kind = MsgBcast &
    (RULE_ALWAYS_ACCEPT | (!tiles[t].oack_v & tiles[t].clean = CleanIdle & !tiles[t].pend_v))
  ==>
  var m: InvMsg;
  var m0: InvMsg;
  begin
    m := down[t].m[0];
    Remove(down[t], 0);
    alias tl: tiles[t] do
      tl.carried_long := m.long;
      if tl.clean = CleanIdle & tl.pend_v then
        -- Start the pending broadcast and keep the arriving one behind it, as the ring
        -- delivered them, so that a newer broadcast never passes an older one
        m0 := tl.pend;
        tl.pend := m;
        TakeBcast(t, m0);
      elsif tl.clean = CleanIdle then
        TakeBcast(t, m);
      elsif m.recov | m.epoch != tl.clean_epoch then
        -- Keep the newest broadcast until cleaning ends
        tl.pend := m;
        tl.pend_v := true;
      endif;
    end;
  end;

  rule "tile starts pending broadcast"
    tiles[t].pend_v & tiles[t].clean = CleanIdle
  ==>
  var m: InvMsg;
  begin
    m := tiles[t].pend;
    tiles[t].pend_v := false;
    undefine tiles[t].pend;
    TakeBcast(t, m);
  end;

  rule "tile injects acknowledgement"
    tiles[t].oack_v & up[t].cnt < CHAN_CAP
  ==>
  begin
    Push(up[t], tiles[t].oack);
    tiles[t].oack_v := false;
    undefine tiles[t].oack;
  end;

  rule "tile injects release"
    tiles[t].orel_v & up[t].cnt < CHAN_CAP
  ==>
  begin
    Push(up[t], tiles[t].orel);
    tiles[t].orel_v := false;
    undefine tiles[t].orel;
  end;

  rule "tile injects count"
    tiles[t].ocnt_v & up[t].cnt < CHAN_CAP
  ==>
  begin
    Push(up[t], tiles[t].ocnt);
    tiles[t].ocnt_v := false;
    undefine tiles[t].ocnt;
  end;

  rule "tile injects query reply"
    tiles[t].oqr_v & up[t].cnt < CHAN_CAP
  ==>
  begin
    Push(up[t], tiles[t].oqr);
    tiles[t].oqr_v := false;
    undefine tiles[t].oqr;
  end;

  -- A query still waiting leaves first, as from the sequencer's one output register
  rule "sequencer injects broadcast"
    seq.obc_v[t] & !seq.oq_v[t] & down[t].cnt < CHAN_CAP
  ==>
  begin
    Push(down[t], seq.obc[t]);
    seq.obc_v[t] := false;
    undefine seq.obc[t];
  end;

  rule "sequencer injects query"
    seq.oq_v[t] & down[t].cnt < CHAN_CAP
  ==>
  begin
    Push(down[t], MkQuery());
    seq.oq_v[t] := false;
  end;
endruleset;

ruleset t: Tile; s: Slot do
  rule "tile injects request"
    tiles[t].oreq_v[s] & up[t].cnt < CHAN_CAP
  ==>
  begin
    Push(up[t], tiles[t].oreq[s]);
    tiles[t].oreq_v[s] := false;
    undefine tiles[t].oreq[s];
  end;
endruleset;

ruleset t: Tile; s: Slot do
  rule "sequencer sends a stored done again"
    seq.done_store[t][s].valid & seq.done_store[t][s].owe & !seq.odone_v & seq.st != SeqQuery
  ==>
  begin
    alias d: seq.done_store[t][s] do
      seq.odone := MkDone(s, d.num, false, d.failed, d.ver);
      seq.odone_tile := t;
      seq.odone_v := true;
      d.owe := false;
    end;
  end;
endruleset;

rule "sequencer injects done"
  seq.odone_v & down[seq.odone_tile].cnt < CHAN_CAP
==>
begin
  Push(down[seq.odone_tile], seq.odone);
  seq.odone_v := false;
  undefine seq.odone;
  undefine seq.odone_tile;
end;

ruleset t: Tile do

  rule "tile takes done"
    down[t].cnt > 0 & down[t].m[0].kind = MsgDone &
    (RULE_ALWAYS_ACCEPT | !tiles[t].oreq_v[0])
  ==>
  var m: InvMsg;
  begin
    m := down[t].m[0];
    Remove(down[t], 0);
    alias sl: tiles[t].slot[m.slot] do
      if sl.st = SlotWait & sl.num = m.num & sl.sync = m.sync &
         (tiles[t].synced | m.sync) then
        if m.sync then
          if RULE_SYNC_AT_DONE &
             (tiles[t].evalid | tiles[t].clean != CleanIdle | tiles[t].pend_v) then
            tiles[t].synced := true;
            sl.st := SlotIdle;
          else
            SendSync(t);
          endif;
        else
          assert m.ver = sl.ver "done completed a request that it was not sent for";
          sl.st := SlotIdle;
          sl.repeats := 0;
          if !m.failed & m.ver > required then
            required := m.ver;
          endif;
        endif;
      endif;
    end;
  end;

  rule "tile takes query"
    down[t].cnt > 0 & down[t].m[0].kind = MsgQuery
  ==>
  begin
    Remove(down[t], 0);
    alias tl: tiles[t] do
      if RULE_QUERY_RECEIVED & tl.pend_v then
        tl.oqr := MkQReply(true, tl.pend.epoch);
      elsif RULE_QUERY_RECEIVED & tl.clean != CleanIdle then
        tl.oqr := MkQReply(true, tl.clean_epoch);
      else
        tl.oqr := MkQReply(tl.evalid, tl.epoch);
      endif;
      tl.oqr_v := true;
    end;
  end;

  rule "unexpected message at tile"
    down[t].cnt > 0 & (down[t].m[0].kind = MsgReq | down[t].m[0].kind = MsgAck |
                       down[t].m[0].kind = MsgQReply | down[t].m[0].kind = MsgCancel)
  ==>
  begin
    error "tile received a message that only the sequencer takes";
  end;
endruleset;

-- Cleaning steps at a tile

ruleset t: Tile do
  rule "slice probe retires"
    tiles[t].clean = CleanMarked
  ==>
  begin
    alias tl: tiles[t] do
      if !tl.clean_noop | tl.clean_full then
        tl.l2_valid := false;
        undefine tl.l2_ver;
      endif;
      tl.clean := CleanProbed;
    end;
  end;

  rule "epoch advances and tile acknowledges"
    tiles[t].clean = CleanProbed & (RULE_ALWAYS_ACCEPT | !tiles[t].oack_v)
  ==>
  begin
    alias tl: tiles[t] do
      tl.epoch := tl.clean_epoch;
      tl.evalid := true;
      tl.clean := CleanIdle;
      undefine tl.clean_epoch;
      undefine tl.clean_full;
      undefine tl.clean_noop;
      SendAck(t, tl.epoch);
      if tl.clean_sync then
        SyncAtOwnBcast(t);
      endif;
      undefine tl.clean_sync;
    end;
  end;
endruleset;

-- L1 lookups and fills

-- A release joins an unsent release of the same hold, replaces one of an older hold and is
-- dropped behind one of a newer hold
procedure Release(t: Tile; e: Epoch);
begin
  alias tl: tiles[t] do
    if tl.orel_v & tl.orel.epoch = e then
      tl.orel.num := tl.orel.num + 1;
    elsif !tl.orel_v | Newer(e, tl.orel.epoch) then
      tl.orel := MkRelease(e, 1, false);
      tl.orel_v := true;
    endif;
  end;
end;

ruleset t: Tile do
  rule "lookup misses"
    LOOKUPS & (t = 0 | LOOKUPS_TILE1) & Ready(t) & !tiles[t].l1_valid & tiles[t].miss = MissIdle &
    lreq[t].cnt < LCHAN_CAP
  ==>
  begin
    alias tl: tiles[t] do
      tl.miss := MissWait;
      if tl.clean != CleanIdle & (!tl.clean_noop | tl.clean_full) then
        tl.miss_li := tl.clean_epoch;
      else
        tl.miss_li := tl.epoch;
      endif;
      IssueMiss(t);
    end;
  end;

  rule "fill reaches L1"
    lrsp[t].cnt > 0 & lreq[t].cnt < LCHAN_CAP
  ==>
  var m: LMsg;
  var taken: boolean;
  var owe: boolean;
  begin
    m := lrsp[t].m[0];
    LPop(lrsp[t]);
    taken := false;
    owe := false;
    alias tl: tiles[t] do
      -- Any fill for the miss settles a release that it owes
      if m.life = tl.life & tl.owed_v & RULE_RELEASE_OWED then
        Release(t, tl.owed_ep);
        tl.owed_v := false;
      endif;
      if m.life != tl.life then
        -- Response to a request from before this tile's reset
      elsif tl.miss != MissWait | m.gen != tl.miss_gen | m.ie != tl.miss_ie then
        -- A waiting miss owes the release of a tagged answer that it ignores, and its
        -- current generation is already on its way
        owe := tl.miss = MissWait;
        if tl.orphans > 0 then
          tl.orphans := tl.orphans - 1;
        else
          error "response that no miss is waiting for";
        endif;
      elsif Newer(tl.miss_ie, m.f) | Newer(tl.miss_li, m.f) then
        -- A held walk's answer overtaken by the next broadcast starts the starvation again
        if m.hold & Newer(tl.miss_li, m.f) & seq_resets = 0 & losses = 0 & early = 0 then
          error "held walk's answer dropped for a broadcast after the hold";
        endif;
        tl.miss_gen := 1 - tl.miss_gen;
        IssueMiss(t);
        owe := true;
      else
        tl.miss := MissIdle;
        undefine tl.miss_ie;
        undefine tl.miss_li;
        tl.l1_valid := true;
        tl.l1_ver := m.ver;
        taken := true;
      endif;

      -- Release the sequencer once the held walk's answer has reached the L1, taken or, with
      -- the later rules, dropped. A miss still waiting owes the release of an answer that it
      -- could not take until its next fill, so that the hold lasts until it is answered.
      if m.hold & RULE_RELEASE_AT_REQUESTER & (taken | RULE_RELEASE_DROPPED) then
        if owe & RULE_RELEASE_OWED then
          tl.owed_v := true;
          tl.owed_ep := m.f;
        else
          Release(t, m.f);
        endif;
      endif;
    end;
  end;
endruleset;

function MissInFlight(t: Tile): boolean;
begin
  alias tl: tiles[t] do
    if exists i: LChanIdx do
         (i < lreq[t].cnt & lreq[t].m[i].life = tl.life) |
         (i < lrsp[t].cnt & lrsp[t].m[i].life = tl.life)
       endexists then
      return true;
    endif;
    return tiles[HOME].mtq[t].st != MtqIdle & tiles[HOME].mtq[t].life = tl.life;
  end;
end;

ruleset t: Tile do
  rule "miss timeout reissues"
    tiles[t].miss = MissWait & !MissInFlight(t) & lreq[t].cnt < LCHAN_CAP
  ==>
  begin
    tiles[t].miss_gen := 1 - tiles[t].miss_gen;
    IssueMiss(t);
  end;
endruleset;

-- Home slice and walker

procedure Answer(h: Tile; r: Tile; ver: Ver; f: Epoch; hl: boolean);
var m: LMsg;
begin
  alias q: tiles[h].mtq[r] do
    m := MkFill(q.gen, q.ie, f, ver, q.life);
    m.hold := hl;
    LPush(lrsp[r], m);
    q.st := MtqIdle;
    undefine q.gen;
    undefine q.ie;
    undefine q.life;
  end;
end;

procedure Serve(h: Tile; r: Tile);
begin
  alias tl: tiles[h] do
    if tl.l2_valid then
      Answer(h, r, tl.l2_ver, tl.epoch, false);
    else
      tl.mtq[r].st := MtqWalk;
    endif;
  end;
end;

ruleset r: Tile do
  -- The home ejects every request on arrival. A request whose miss entry is still inside,
  -- in any generation or life, is discarded without a record, and the rest wait in the
  -- admission queue (the held state) until the tile epoch is valid and has caught up.
  rule "slice takes request"
    lreq[r].cnt > 0
  ==>
  var m: LMsg;
  begin
    m := lreq[r].m[0];
    LPop(lreq[r]);
    alias q: tiles[HOME].mtq[r] do
      if q.st = MtqIdle then
        q.gen := m.gen;
        q.ie := m.ie;
        q.life := m.life;
        q.st := MtqHeld;
      endif;
    end;
  end;

  rule "held request replays"
    tiles[HOME].mtq[r].st = MtqHeld & tiles[HOME].evalid &
    !Newer(tiles[HOME].mtq[r].ie, tiles[HOME].epoch) & lrsp[r].cnt < LCHAN_CAP
  ==>
  begin
    Serve(HOME, r);
  end;

  rule "walk starts"
    tiles[HOME].mtq[r].st = MtqWalk & tiles[HOME].walk = WalkIdle & tiles[HOME].evalid
  ==>
  begin
    alias tl: tiles[HOME] do
      tl.walk := WalkRead;
      tl.walk_ep := tl.epoch;
      tl.walk_nofill := false;
      undefine tl.walk_mark;
    end;
  end;
endruleset;

rule "walk read returns"
  tiles[HOME].walk = WalkRead
==>
begin
  alias tl: tiles[HOME] do
    if tl.walk_nofill then
      tl.walk := WalkRestart;
      if tl.walk_restarts < RESTART_LIMIT + 3 then
        tl.walk_restarts := tl.walk_restarts + 1;
      endif;
      undefine tl.walk_ver;
    else
      tl.walk_ver := mem_ver;
      tl.walk := WalkDone;
    endif;
  end;
end;

rule "queued fill marked no-fill abandons"
  tiles[HOME].walk = WalkDone & tiles[HOME].walk_nofill
==>
begin
  alias tl: tiles[HOME] do
    tl.walk := WalkRestart;
    if tl.walk_restarts < RESTART_LIMIT + 3 then
      tl.walk_restarts := tl.walk_restarts + 1;
    endif;
    undefine tl.walk_ver;
  end;
end;

rule "walk restarts from the root"
  tiles[HOME].walk = WalkRestart &
  (!RULE_RESTART_AFTER_EPOCH | !Newer(tiles[HOME].walk_mark, tiles[HOME].epoch))
==>
begin
  alias tl: tiles[HOME] do
    tl.walk := WalkRead;
    tl.walk_ep := tl.epoch;
    tl.walk_nofill := false;
    undefine tl.walk_mark;
  end;
end;

rule "walk fills and answers"
  tiles[HOME].walk = WalkDone & !tiles[HOME].walk_nofill &
  (forall r: Tile do lrsp[r].cnt < LCHAN_CAP endforall)
==>
var tagged: ReqNum;
begin
  alias tl: tiles[HOME] do
    tl.l2_valid := true;
    tl.l2_ver := tl.walk_ver;
    tagged := 0;
    for r: Tile do
      if tl.mtq[r].st = MtqWalk & !Newer(tl.mtq[r].ie, tl.walk_ep) then
        -- Tag every answer of a walk that holds the sequencer
        Answer(HOME, r, tl.walk_ver, tl.walk_ep, tl.hold);
        tagged := tagged + 1;
      endif;
    endfor;
    if tl.hold & RULE_RELEASE_AT_REQUESTER & RULE_RELEASE_EVERY_ANSWER then
      -- Give the sequencer the number of tagged answers
      tl.ocnt := MkRelease(tl.walk_ep, tagged, true);
      tl.ocnt_v := true;
    endif;
    tl.walk := WalkIdle;
    tl.walk_restarts := 0;
    undefine tl.walk_ep;
    undefine tl.walk_ver;
    undefine tl.walk_nofill;
    if tl.hold & RULE_RELEASE_AT_REQUESTER then
      -- The requester releases the sequencer
      tl.hold := false;
      undefine tl.hold_epoch;
    elsif tl.hold then
      -- Release the sequencer
      tl.hold := false;
      tl.oack := MkAck(tl.hold_epoch, false);
      tl.oack_v := true;
      undefine tl.hold_epoch;
    endif;
  end;
end;

-- Sequencer

-- A copy of a cancelled broadcast leaves before the next broadcast is loaded
function CopyWaiting(): boolean;
begin
  return exists t: Tile do seq.obc_v[t] endexists;
end;

ruleset t: Tile; s: Slot do
  rule "sequencer starts broadcast"
    seq.st = SeqIdle & seq.queue[t][s].valid & !seq.odone_v & !seq.catchup & !CopyWaiting()
  ==>
  begin
    if !seq.queue[t][s].sync & losses = 0 & tile_resets = 0 & seq_resets = 0 then
      assert (tiles[t].slot[s].st = SlotWait & !tiles[t].slot[s].sync &
              tiles[t].slot[s].num = seq.queue[t][s].num) |
             CancelInFlight(t, s, seq.queue[t][s].num)
        "broadcast of a request that its slot has already answered";
    endif;
    seq.act_catchup := false;
    seq.act_tile := t;
    seq.act_slot := s;
    seq.act_num := seq.queue[t][s].num;
    seq.act_sync := seq.queue[t][s].sync;
    seq.act_ver := seq.queue[t][s].ver;
    seq.queue[t][s].valid := false;
    undefine seq.queue[t][s].num;
    undefine seq.queue[t][s].sync;
    undefine seq.queue[t][s].ver;
    seq.epoch := Next(seq.epoch);
    StartBcast(seq.epoch, false, seq.act_sync);
  end;
endruleset;

rule "sequencer starts catch-up broadcast"
  seq.st = SeqIdle & seq.catchup & !seq.odone_v & !CopyWaiting()
==>
begin
  seq.catchup := false;
  seq.act_catchup := true;
  seq.act_sync := true;
  seq.act_recov := false;
  seq.epoch := Next(seq.epoch);
  StartBcast(seq.epoch, false, true);
end;

ruleset t: Tile do
  rule "sequencer takes request"
    up[t].cnt > 0 & up[t].m[0].kind = MsgReq
  ==>
  var m: InvMsg;
  begin
    m := up[t].m[0];
    Remove(up[t], 0);
    if m.sync & RULE_SYNC_CLEARS_QUEUE then
      for s: Slot do
        seq.queue[t][s].valid := false;
        undefine seq.queue[t][s].num;
        undefine seq.queue[t][s].sync;
        undefine seq.queue[t][s].ver;
        undefine seq.done_store[t][s];
        seq.done_store[t][s].valid := false;
      endfor;
    endif;
    -- A sync, or another number from the entry of the broadcast in progress, supersedes it, so
    -- that its done is not kept for a later request of the same number
    if seq.st = SeqBcast & !seq.act_recov & !seq.act_catchup & seq.act_tile = t &
       (m.sync | (seq.act_slot = m.slot & seq.act_num != m.num)) then
      seq.act_superseded := true;
    endif;
    if RULE_REPEAT_ANSWERED & !m.sync & seq.st = SeqBcast & !seq.act_recov &
       !seq.act_catchup & seq.act_tile = t & seq.act_slot = m.slot & seq.act_num = m.num &
       !seq.act_sync then
      -- A repeat of the broadcast in progress, whose done follows
    elsif RULE_REPEAT_ANSWERED & !m.sync & m.resend & seq.done_store[t][m.slot].valid &
          seq.done_store[t][m.slot].num = m.num then
      -- A repeat of a completed request is answered with its done again
      seq.done_store[t][m.slot].owe := true;
    else
      seq.queue[t][m.slot].valid := true;
      seq.queue[t][m.slot].num := m.num;
      seq.queue[t][m.slot].sync := m.sync;
      seq.queue[t][m.slot].ver := m.ver;
      undefine seq.done_store[t][m.slot];
      seq.done_store[t][m.slot].valid := false;
    endif;
  end;

  rule "sequencer takes acknowledgement"
    up[t].cnt > 0 & up[t].m[0].kind = MsgAck &
    (RULE_ALWAYS_ACCEPT | !seq.odone_v)
  ==>
  var m: InvMsg;
  begin
    m := up[t].m[0];
    Remove(up[t], 0);
    if seq.st = SeqBcast & m.epoch = seq.act_epoch then
      seq.acked[t] := true;
      if m.hold then
        seq.hold_req := true;
        seq.hold_tile := t;
      elsif seq.hold_req & seq.hold_tile = t & !RULE_RELEASE_AT_REQUESTER then
        seq.hold_req := false;
        undefine seq.hold_tile;
      endif;
      if forall u: Tile do seq.acked[u] endforall then
        FinishBcast(false, false);
      endif;
    elsif seq.st = SeqHold & seq.hold_tile = t & !m.hold & !RULE_RELEASE_AT_REQUESTER then
      seq.st := SeqIdle;
      undefine seq.hold_tile;
      undefine seq.hold_epoch;
      undefine seq.counted;
      undefine seq.owed;
    endif;
  end;

  rule "sequencer takes release"
    up[t].cnt > 0 & up[t].m[0].kind = MsgRelease
  ==>
  var m: InvMsg;
  begin
    m := up[t].m[0];
    Remove(up[t], 0);
    if !RULE_RELEASE_EVERY_ANSWER then
      -- As first built, the first release ends the hold
      if seq.st = SeqHold & m.epoch = seq.hold_epoch then
        seq.st := SeqIdle;
        undefine seq.hold_tile;
        undefine seq.hold_epoch;
        undefine seq.counted;
        undefine seq.owed;
      elsif seq.st = SeqBcast & m.epoch = seq.act_epoch then
        seq.hold_req := false;
        undefine seq.hold_tile;
      endif;
    elsif (seq.st = SeqHold & m.epoch = seq.hold_epoch) |
          (seq.st = SeqBcast & m.epoch = seq.act_epoch) then
      -- Count the tagged answers and their releases
      if m.hold then
        assert seq.owed + m.num <= NUM_TILES "count of tagged answers out of range";
        seq.owed := seq.owed + m.num;
        seq.counted := true;
      else
        assert seq.owed - m.num >= -NUM_TILES "count of releases out of range";
        seq.owed := seq.owed - m.num;
      endif;
      if seq.st = SeqHold & seq.counted & seq.owed <= 0 then
        seq.st := SeqIdle;
        undefine seq.hold_tile;
        undefine seq.hold_epoch;
        undefine seq.counted;
        undefine seq.owed;
      endif;
    endif;
  end;

  rule "sequencer takes query reply"
    up[t].cnt > 0 & up[t].m[0].kind = MsgQReply
  ==>
  var m: InvMsg;
  begin
    m := up[t].m[0];
    Remove(up[t], 0);
    if seq.st = SeqQuery then
      seq.replied[t] := true;
      if m.evalid then
        if !seq.q_valid then
          seq.q_valid := true;
          seq.q_max := m.epoch;
        else
          seq.q_max := Latest(seq.q_max, m.epoch);
        endif;
      endif;
      if forall u: Tile do seq.replied[u] endforall then
        FinishQuery();
      endif;
    endif;
  end;

  rule "unexpected message at sequencer"
    up[t].cnt > 0 & (up[t].m[0].kind = MsgBcast | up[t].m[0].kind = MsgDone |
                     up[t].m[0].kind = MsgQuery)
  ==>
  begin
    error "sequencer received a message that only a tile takes";
  end;
endruleset;

-- A cancel of the broadcast in progress ends it as failed, with no done and a catch-up
function CancelEndsBroadcast(t: Tile; m: InvMsg): boolean;
begin
  return RULE_CANCEL & seq.st = SeqBcast & !seq.act_recov & !seq.act_catchup & !seq.act_sync &
         seq.act_tile = t & seq.act_slot = m.slot & seq.act_num = m.num;
end;

-- The sequencer may have loaded the copy of each tile that has not left when it takes the
-- cancel, in which case that copy still leaves, or may not have, in which case it is never sent
ruleset t: Tile; keep0: boolean; keep1: boolean do
  rule "sequencer takes cancel"
    up[t].cnt > 0 & up[t].m[0].kind = MsgCancel &
    ((!keep0 & !keep1) |
     (CancelEndsBroadcast(t, up[t].m[0]) & (keep0 -> seq.obc_v[0]) & (keep1 -> seq.obc_v[1])))
  ==>
  var m: InvMsg;
  begin
    m := up[t].m[0];
    Remove(up[t], 0);
    if seq.queue[t][m.slot].valid & !seq.queue[t][m.slot].sync &
       seq.queue[t][m.slot].num = m.num then
      seq.queue[t][m.slot].valid := false;
      undefine seq.queue[t][m.slot].num;
      undefine seq.queue[t][m.slot].sync;
      undefine seq.queue[t][m.slot].ver;
    endif;
    if seq.done_store[t][m.slot].valid & seq.done_store[t][m.slot].num = m.num then
      undefine seq.done_store[t][m.slot];
      seq.done_store[t][m.slot].valid := false;
    endif;
    if CancelEndsBroadcast(t, m) then
      for u: Tile do
        if seq.obc_v[u] & (u = 0 ? keep0 : keep1) then
          seq.obc[u] := CancelledCopy(seq.obc[u]);
        else
          seq.obc_v[u] := false;
          undefine seq.obc[u];
        endif;
      endfor;
      FinishBcast(true, true);
    endif;
  end;
endruleset;

rule "broadcast timeout"
  seq.st = SeqBcast &
  (EarlyAllowed(false) | exists u: Tile do !seq.acked[u] & !BcastInFlight(u) endexists)
==>
begin
  if !exists u: Tile do !seq.acked[u] & !BcastInFlight(u) endexists then
    early := early + 1;
  endif;
  if seq.retries = SEQ_RETRIES then
    -- Fatal record names the missing tiles
    FinishBcast(true, false);
  else
    seq.retries := seq.retries + 1;
    for u: Tile do
      if !seq.acked[u] then
        seq.obc[u] := BcastFromSeq(seq.act_epoch, seq.act_recov, !seq.act_recov & seq.act_sync);
        seq.obc_v[u] := true;
      endif;
    endfor;
  endif;
end;

-- The hold limit outlasts the held walk, so the hold times out only once its answer can no
-- longer come. Without that rule a hold may also end early, once a run, while the answer is on
-- its way.
rule "hold timeout"
  seq.st = SeqHold &
  ((RULE_RELEASE_AT_REQUESTER ? !HeldAnswerInFlight() : !ReleaseInFlight(seq.hold_tile)) |
   (!RULE_HOLD_OUTLASTS_WALK & early < EARLY_BUDGET))
==>
begin
  if (RULE_RELEASE_AT_REQUESTER ? HeldAnswerInFlight() : ReleaseInFlight(seq.hold_tile)) then
    early := early + 1;
  elsif RULE_RELEASE_AT_REQUESTER & losses = 0 & tile_resets = 0 & seq_resets = 0 then
    error "hold ran to its limit with nothing lost";
  endif;
  seq.st := SeqIdle;
  undefine seq.hold_tile;
  undefine seq.hold_epoch;
  undefine seq.counted;
  undefine seq.owed;
end;

rule "query timeout"
  seq.st = SeqQuery &
  (EarlyAllowed(false) | exists u: Tile do !seq.replied[u] & !QueryInFlight(u) endexists)
==>
begin
  if !exists u: Tile do !seq.replied[u] & !QueryInFlight(u) endexists then
    early := early + 1;
  endif;
  if seq.q_retries = QUERY_RETRIES then
    FinishQuery();
  else
    seq.q_retries := seq.q_retries + 1;
    for u: Tile do
      if !seq.replied[u] then
        seq.oq_v[u] := true;
      endif;
    endfor;
  endif;
end;

-- Faults

ruleset t: Tile; i: ChanIdx do
  rule "ring drops a flit to a tile"
    t != 0 & losses < LOSS_BUDGET & i < down[t].cnt
  ==>
  begin
    losses := losses + 1;
    Remove(down[t], i);
  end;

  rule "ring drops a flit to the sequencer"
    t != 0 & losses < LOSS_BUDGET & i < up[t].cnt
  ==>
  begin
    losses := losses + 1;
    Remove(up[t], i);
  end;
endruleset;

-- A run may allow the resets only after RESET_FIRST and up to RESET_LAST broadcasts have
-- started, and only while the sequencer collects a broadcast (RESET_DURING 1) or only while
-- it does not (2), so that runs with complementary ranges cover every place of the resets
function ResetAllowed(): boolean;
begin
  if bcasts < RESET_FIRST | bcasts > RESET_LAST then
    return false;
  endif;
  return RESET_DURING = 0 | (RESET_DURING = 1 & seq.st = SeqBcast) |
         (RESET_DURING = 2 & seq.st != SeqBcast);
end;

rule "tile 1 resets"
  tile_resets < TILE_RESET_BUDGET & ResetAllowed()
==>
begin
  tile_resets := tile_resets + 1;
  ResetTile(1);
  tiles[1].life := tile_resets + seq_resets;
  undefine lreq[1];
  lreq[1].cnt := 0;
  undefine lrsp[1];
  lrsp[1].cnt := 0;
  SendSync(1);
end;

rule "sequencer tile resets"
  seq_resets < SEQ_RESET_BUDGET & ResetAllowed()
==>
begin
  seq_resets := seq_resets + 1;
  ResetTile(0);
  tiles[0].life := tile_resets + seq_resets;
  tiles[0].synced := true;
  undefine lreq[0];
  lreq[0].cnt := 0;
  undefine lrsp[0];
  lrsp[0].cnt := 0;
  undefine down[0];
  down[0].cnt := 0;
  undefine up[0];
  up[0].cnt := 0;
  ResetSeq();
end;

-- Quiescence keeps a finished run from reading as a deadlock

rule "quiescent"
  seq.st = SeqIdle & !seq.catchup &
  (forall t: Tile do
     tiles[t].slot[0].st = SlotIdle & tiles[t].slot[1].st = SlotIdle &
     tiles[t].miss = MissIdle & down[t].cnt = 0 & up[t].cnt = 0 &
     lreq[t].cnt = 0 & lrsp[t].cnt = 0 & tiles[t].clean = CleanIdle &
     !tiles[t].pend_v & !tiles[t].oack_v & !tiles[t].oqr_v & !tiles[t].orel_v & !tiles[t].ocnt_v &
     !tiles[t].oreq_v[0] & !tiles[t].oreq_v[1] & !seq.obc_v[t] & !seq.oq_v[t] &
     tiles[t].walk = WalkIdle & tiles[HOME].mtq[t].st = MtqIdle &
     (!seq.done_store[t][0].valid | !seq.done_store[t][0].owe) &
     (!seq.done_store[t][1].valid | !seq.done_store[t][1].owe)
   endforall) &
  !seq.odone_v
==>
begin
end;

-- Properties

invariant "no invalidated translation after a completed shootdown"
  forall t: Tile do
    tiles[t].l1_valid -> tiles[t].l1_ver >= required
  endforall;

invariant "walk restarts stay within the hold bound"
  seq_resets = 0 ->
  forall t: Tile do
    tiles[t].walk_restarts <= RESTART_LIMIT + 1
  endforall;

liveness "every slot and miss completes"
  !CHECK_LIVENESS |
  seq.st = SeqIdle & !seq.catchup &
  forall t: Tile do
    tiles[t].slot[0].st = SlotIdle & tiles[t].slot[1].st = SlotIdle &
    tiles[t].miss = MissIdle
  endforall;
