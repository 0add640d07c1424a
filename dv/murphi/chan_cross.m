-- =============================================================================
-- chan_cross.m : two-line ECC cache message model
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Size and rule switches
-- -----------------------------------------------------------------------------
-- FILL_FIRST allocates a fill in the admission of its line and ahead of it.
-- BLOCKED_HOLDS lets an urgent entry hold its bank and the bus direction while
-- it is blocked. HOST_WRITES allows host writes of A. The product rules are
-- the values below, and run.sh also builds settings that must fail.
const
  ENTRIES       : 4;
  RESERVED      : 2;
  WAYS          : 2;
  TRACKS        : 2;
  WRITES        : 2;
  FILL_FIRST    : true;
  BLOCKED_HOLDS : false;
  HOST_WRITES   : true;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------
type
  entry_t : scalarset(ENTRIES);
  way_t   : 0..WAYS-1;
  count_t : 0..ENTRIES;
  value_t : 0..WRITES;
  bank_t  : 0..1;

  -- Data line A has its ECC line EA and so on. A and C sit in bank 0 and B in
  -- bank 1, and every ECC line sits in the other bank of its data line.
  line_t  : enum {A, B, C, EA, EB, EC};
  kind_t  : enum {K_READ, K_WRITE, K_FILL, K_WB};
  phase_t : enum {P_WAIT, P_RDSENT, P_DATAOUT};
  dir_t   : enum {DIR_RD, DIR_WR};

  entry_r : record
    valid  : boolean;
    kind   : kind_t;
    line   : line_t;
    phase  : phase_t;
    urgent : boolean;
    nofill : boolean;
    blk    : array[entry_t] of boolean;
    older  : array[entry_t] of boolean;
    wdata  : value_t;
    expect : value_t;
    slot   : value_t;
  end;

  ret_r : record
    fill   : boolean;
    entry  : entry_t;
    data   : value_t;
    ecc    : value_t;
    expect : value_t;
  end;

  way_r : record
    present : boolean;
    tag     : line_t;
    sec     : value_t;
    sval    : boolean;
    dirty   : boolean;
    pins    : count_t;
    filling : boolean;
    fill    : entry_t;
    wanted  : boolean;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  q          : array[entry_t] of entry_r;
  cache      : array[way_t] of way_r;
  dram       : array[line_t] of value_t;
  dram_ecc   : array[line_t] of value_t;
  ref        : array[line_t] of value_t;
  retq       : array[0..TRACKS-1] of ret_r;
  retq_count : 0..TRACKS;
  wrq        : array[0..ENTRIES-1] of entry_t;
  wrq_count  : count_t;
  next_value : 0..WRITES+1;

-- -----------------------------------------------------------------------------
-- Address map
-- -----------------------------------------------------------------------------
function EccOf(l : line_t) : line_t;
begin
  switch l
  case A:
    return EA;
  case B:
    return EB;
  end;
  return EC;
end;

function BankOf(l : line_t) : bank_t;
begin
  if l = A | l = C | l = EB then
    return 0;
  end;
  return 1;
end;

function IsData(l : line_t) : boolean;
begin
  return l = A | l = B | l = C;
end;

-- -----------------------------------------------------------------------------
-- Entry classes
-- -----------------------------------------------------------------------------
function IsWrite(k : kind_t) : boolean;
begin
  return k = K_WRITE | k = K_WB;
end;

function IsHost(k : kind_t) : boolean;
begin
  return k = K_READ | k = K_WRITE;
end;

function FinalIssued(e : entry_t) : boolean;
begin
  return q[e].phase != P_WAIT;
end;

function Pinning(e : entry_t) : boolean;
begin
  return q[e].valid & IsHost(q[e].kind) & q[e].phase = P_WAIT;
end;

function Dir(e : entry_t) : dir_t;
begin
  if IsWrite(q[e].kind) then
    return DIR_WR;
  end;
  return DIR_RD;
end;

function Unblocked(e : entry_t) : boolean;
begin
  return !q[e].nofill & forall j : entry_t do !q[e].blk[j] endforall;
end;

function Waiting(e : entry_t) : boolean;
begin
  return q[e].valid & q[e].phase = P_WAIT;
end;

function Issuable(e : entry_t) : boolean;
begin
  return Waiting(e) & Unblocked(e);
end;

function Holding(e : entry_t) : boolean;
begin
  if BLOCKED_HOLDS then
    return Waiting(e) & q[e].urgent;
  end;
  return Issuable(e) & q[e].urgent;
end;

-- Among urgent entries the older one wins
function UrgencyAllows(i : entry_t) : boolean;
begin
  return forall u : entry_t do
    (u != i & Holding(u) & (!(q[i].urgent & Waiting(i)) | q[i].older[u]))
      -> (BankOf(q[u].line) != BankOf(q[i].line) & Dir(u) = Dir(i))
  endforall;
end;

-- -----------------------------------------------------------------------------
-- Counts and lookup
-- -----------------------------------------------------------------------------
function HostCount() : count_t;
var n : count_t;
begin
  n := 0;
  for e : entry_t do
    if q[e].valid & IsHost(q[e].kind) then
      n := n + 1;
    end;
  end;
  return n;
end;

function FreeCount() : count_t;
var n : count_t;
begin
  n := 0;
  for e : entry_t do
    if !q[e].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function PinCount(w : way_t) : count_t;
var n : count_t;
begin
  n := 0;
  for e : entry_t do
    if Pinning(e) & EccOf(q[e].line) = cache[w].tag then
      n := n + 1;
    end;
  end;
  return n;
end;

function Hit(d : line_t) : boolean;
begin
  return exists w : way_t do cache[w].present & cache[w].tag = EccOf(d) endexists;
end;

function WayOf(d : line_t) : way_t;
var found : way_t;
begin
  for w : way_t do
    if cache[w].present & cache[w].tag = EccOf(d) then
      found := w;
    end;
  end;
  return found;
end;

-- A miss may take an empty way or an unpinned one
function VictimLegal(d : line_t; w : way_t) : boolean;
begin
  if Hit(d) then
    return w = WayOf(d);
  end;
  return !cache[w].present | cache[w].pins = 0;
end;

function NeedsWb(d : line_t; w : way_t) : boolean;
begin
  return !Hit(d) & cache[w].present & cache[w].dirty;
end;

-- A fill of the line already in flight or still to be allocated serves
-- every later user
function NeedsFill(k : kind_t; d : line_t; w : way_t) : boolean;
begin
  if k = K_WRITE then
    return false;
  end;
  if Hit(d) then
    return !cache[w].sval & !cache[w].filling & !cache[w].wanted;
  end;
  return true;
end;

function ChannelNeed(k : kind_t; d : line_t; w : way_t) : count_t;
var n : count_t;
begin
  n := 1;
  if NeedsWb(d, w) then
    n := n + 1;
  end;
  if FILL_FIRST & NeedsFill(k, d, w) then
    n := n + 1;
  end;
  return n;
end;

function CanAdmit(k : kind_t; d : line_t; w : way_t) : boolean;
begin
  return HostCount() < ENTRIES - RESERVED
       & VictimLegal(d, w)
       & FreeCount() >= ChannelNeed(k, d, w)
       & (k = K_READ | next_value <= WRITES);
end;

-- -----------------------------------------------------------------------------
-- Entry allocation and release
-- -----------------------------------------------------------------------------
procedure Alloc(k : kind_t; l : line_t; var n : entry_t);
var found : boolean;
begin
  found := false;
  for e : entry_t do
    if !found & !q[e].valid then
      n := e;
      found := true;
    end;
  end;
  assert found "no free entry at allocation";

  undefine q[n];
  q[n].valid  := true;
  q[n].kind   := k;
  q[n].line   := l;
  q[n].phase  := P_WAIT;
  q[n].urgent := false;
  q[n].nofill := false;
  for j : entry_t do
    q[n].older[j] := q[j].valid & j != n;
    q[n].blk[j]   := q[j].valid & j != n & !FinalIssued(j) & q[j].line = l
                     & (IsWrite(k) | IsWrite(q[j].kind));
    q[j].older[n] := false;
  end;
end;

procedure ClearBlockers(b : entry_t);
begin
  for e : entry_t do
    q[e].blk[b] := false;
  end;
end;

procedure Free(e : entry_t);
begin
  undefine q[e];
  q[e].valid := false;
  for j : entry_t do
    q[e].blk[j]   := false;
    q[e].older[j] := false;
    q[j].older[e] := false;
  end;
end;

procedure PushRet(r : ret_r);
begin
  assert retq_count < TRACKS "read tracking overflow";
  retq[retq_count] := r;
  retq_count := retq_count + 1;
end;

procedure PushWrDone(e : entry_t);
begin
  assert wrq_count < ENTRIES "write-done overflow";
  wrq[wrq_count] := e;
  wrq_count := wrq_count + 1;
end;

-- Every user of the way waiting on its fill records the fill
procedure StartFill(w : way_t);
var f : entry_t;
begin
  Alloc(K_FILL, cache[w].tag, f);
  cache[w].filling := true;
  cache[w].fill    := f;
  cache[w].wanted  := false;
  for e : entry_t do
    if q[e].valid & q[e].nofill & EccOf(q[e].line) = cache[w].tag then
      q[e].nofill := false;
      q[e].blk[f] := true;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Admission
-- -----------------------------------------------------------------------------
procedure Admit(k : kind_t; d : line_t; w : way_t);
var wb, n : entry_t;
    need_fill, hit : boolean;
begin
  need_fill := NeedsFill(k, d, w);
  hit       := Hit(d);

  -- Victim first, so that it is the oldest of the group
  if !hit & cache[w].present & cache[w].dirty then
    Alloc(K_WB, cache[w].tag, wb);
    q[wb].slot := cache[w].sec;
  end;

  if !hit then
    cache[w].present := true;
    cache[w].tag     := EccOf(d);
    cache[w].sec     := 0;
    cache[w].sval    := false;
    cache[w].dirty   := false;
    cache[w].pins    := 0;
    cache[w].filling := false;
    cache[w].wanted  := false;
    undefine cache[w].fill;
  end;

  if need_fill & FILL_FIRST then
    StartFill(w);
  elsif need_fill then
    cache[w].wanted := true;
  end;

  Alloc(k, d, n);
  if cache[w].filling then
    q[n].blk[cache[w].fill] := true;
  elsif cache[w].wanted & k = K_READ then
    q[n].nofill := true;
  end;
  cache[w].pins := cache[w].pins + 1;

  -- Reference memory in admission order
  if k = K_READ then
    q[n].expect := ref[d];
  else
    q[n].wdata := next_value;
    ref[d]     := next_value;
    next_value := next_value + 1;
  end;
end;

-- -----------------------------------------------------------------------------
-- Column commands
-- -----------------------------------------------------------------------------
procedure Issue(e : entry_t);
var r : ret_r;
    w : way_t;
    l : line_t;
begin
  l := q[e].line;
  undefine r;
  switch q[e].kind
  case K_READ:
    assert Hit(l) "read issued without its ECC line";
    w := WayOf(l);
    assert cache[w].sval "read issued without a valid ECC sector";
    r.fill   := false;
    r.data   := dram[l];
    r.ecc    := cache[w].sec;
    r.expect := q[e].expect;
    PushRet(r);
    cache[w].pins := cache[w].pins - 1;
    ClearBlockers(e);
    Free(e);
  case K_WRITE:
    assert Hit(l) "write issued without its ECC line";
    w := WayOf(l);
    dram[l]        := q[e].wdata;
    cache[w].sec   := q[e].wdata;
    cache[w].sval  := true;
    cache[w].dirty := true;
    cache[w].pins  := cache[w].pins - 1;
    ClearBlockers(e);
    q[e].phase := P_DATAOUT;
    PushWrDone(e);
  case K_FILL:
    r.fill  := true;
    r.entry := e;
    r.data  := dram_ecc[l];
    PushRet(r);
    q[e].phase := P_RDSENT;
  case K_WB:
    dram_ecc[l] := q[e].slot;
    ClearBlockers(e);
    q[e].phase := P_DATAOUT;
    PushWrDone(e);
  end;
end;

-- -----------------------------------------------------------------------------
-- Read return and fill
-- -----------------------------------------------------------------------------
procedure Deliver(r : ret_r);
var e : entry_t;
    w : way_t;
    found : boolean;
begin
  if !r.fill then
    assert r.ecc = r.data "read data fails its ECC bytes";
    assert r.data = r.expect "read returned data other than the last ordered write";
    return;
  end;

  e := r.entry;
  assert q[e].valid & q[e].kind = K_FILL & q[e].phase = P_RDSENT
    "fill data for an entry not waiting on it";
  found := false;
  for v : way_t do
    if cache[v].present & cache[v].tag = q[e].line & cache[v].filling & cache[v].fill = e then
      w := v;
      found := true;
    end;
  end;
  assert found "fill data for a line the cache does not expect";

  -- A sector written by a WR after the fill RD is newer than DRAM
  if !cache[w].sval then
    cache[w].sec  := r.data;
    cache[w].sval := true;
  end;
  cache[w].filling := false;
  undefine cache[w].fill;
  ClearBlockers(e);
  Free(e);
end;

-- -----------------------------------------------------------------------------
-- Reset
-- -----------------------------------------------------------------------------
startstate "reset"
begin
  for e : entry_t do
    undefine q[e];
    q[e].valid := false;
    for j : entry_t do
      q[e].blk[j]   := false;
      q[e].older[j] := false;
    end;
  end;

  for w : way_t do
    undefine cache[w];
    cache[w].present := false;
    cache[w].filling := false;
    cache[w].wanted  := false;
    cache[w].dirty   := false;
    cache[w].sval    := false;
    cache[w].pins    := 0;
  end;

  for l : line_t do
    dram[l]     := 0;
    dram_ecc[l] := 0;
    ref[l]      := 0;
  end;

  undefine retq;
  retq_count := 0;
  undefine wrq;
  wrq_count  := 0;
  next_value := 1;
end;

-- -----------------------------------------------------------------------------
-- Host requests
-- -----------------------------------------------------------------------------
ruleset d : line_t do
ruleset w : way_t do
  rule "host read"
    IsData(d) & CanAdmit(K_READ, d, w)
  ==>
  begin
    Admit(K_READ, d, w);
  end;

  rule "host full write"
    HOST_WRITES & d = A & CanAdmit(K_WRITE, d, w)
  ==>
  begin
    Admit(K_WRITE, d, w);
  end;
end;
end;

-- -----------------------------------------------------------------------------
-- Scheduler
-- -----------------------------------------------------------------------------
ruleset e : entry_t do
  rule "issue"
    Issuable(e) & UrgencyAllows(e) & (Dir(e) = DIR_WR | retq_count < TRACKS)
  ==>
  begin
    Issue(e);
  end;

  -- Age counters reach the threshold oldest first
  rule "starve"
    q[e].valid & !q[e].urgent
    & (forall j : entry_t do (q[j].valid & q[e].older[j]) -> q[j].urgent endforall)
  ==>
  begin
    q[e].urgent := true;
  end;
end;

-- A fill left out of its admission is allocated once an entry is free
ruleset w : way_t do
  rule "late fill"
    !FILL_FIRST & cache[w].present & cache[w].wanted & FreeCount() > 0
  ==>
  begin
    StartFill(w);
  end;
end;

-- -----------------------------------------------------------------------------
-- PHY return and write data
-- -----------------------------------------------------------------------------
rule "read data"
  retq_count > 0
==>
var r : ret_r;
begin
  r := retq[0];
  for i := 0 to TRACKS - 2 do
    if i + 1 < retq_count then
      retq[i] := retq[i + 1];
    else
      undefine retq[i];
    end;
  end;
  undefine retq[TRACKS - 1];
  retq_count := retq_count - 1;
  Deliver(r);
end;

rule "write data leaves"
  wrq_count > 0
==>
var e : entry_t;
begin
  e := wrq[0];
  for i := 0 to ENTRIES - 2 do
    if i + 1 < wrq_count then
      wrq[i] := wrq[i + 1];
    else
      undefine wrq[i];
    end;
  end;
  undefine wrq[ENTRIES - 1];
  wrq_count := wrq_count - 1;
  assert q[e].valid & q[e].phase = P_DATAOUT & IsWrite(q[e].kind)
    "write done for an entry without write data";
  Free(e);
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
function EccMatches(d : line_t) : boolean;
var l     : line_t;
    best  : entry_t;
    found : boolean;
begin
  l := EccOf(d);
  for w : way_t do
    if cache[w].present & cache[w].tag = l & cache[w].sval then
      return cache[w].sec = dram[d];
    end;
  end;

  -- Youngest pending write-back of the line
  found := false;
  for w : entry_t do
    if q[w].valid & q[w].kind = K_WB & q[w].phase = P_WAIT & q[w].line = l then
      if !found then
        best  := w;
        found := true;
      elsif q[w].older[best] then
        best := w;
      end;
    end;
  end;
  if found then
    return q[best].slot = dram[d];
  end;
  return dram_ecc[l] = dram[d];
end;

invariant "ECC bytes match the data as the DRAM will hold it"
  forall d : line_t do
    IsData(d) -> EccMatches(d)
  endforall;

invariant "pin count equals the entries using the line"
  forall w : way_t do
    cache[w].present -> cache[w].pins = PinCount(w)
  endforall;

invariant "a pinned line is never evicted"
  forall e : entry_t do
    Pinning(e) -> Hit(q[e].line)
  endforall;

invariant "a line is cached in one way at most"
  forall v : way_t do forall w : way_t do
    (v != w & cache[v].present & cache[w].present) -> cache[v].tag != cache[w].tag
  endforall endforall;

invariant "fill in flight belongs to its cached line"
  forall w : way_t do
    cache[w].filling -> (cache[w].present & q[cache[w].fill].valid
                         & q[cache[w].fill].kind = K_FILL
                         & q[cache[w].fill].line = cache[w].tag)
  endforall;

invariant "at most one fill per line"
  forall a : entry_t do forall b : entry_t do
    (a != b & q[a].valid & q[b].valid & q[a].kind = K_FILL & q[b].kind = K_FILL)
      -> q[a].line != q[b].line
  endforall endforall;

-- A late fill is younger than the reads it blocks, which the check allows
-- so that the settings without FILL_FIRST can reach the crossed-fill state.
invariant "every blocker is a valid older entry"
  forall e : entry_t do forall j : entry_t do
    (q[e].valid & q[e].blk[j])
      -> (q[j].valid & q[j].phase != P_DATAOUT
          & (q[e].older[j] | (!FILL_FIRST & q[j].kind = K_FILL)))
  endforall endforall;

invariant "host traffic stays out of the reserved entries"
  HostCount() <= ENTRIES - RESERVED;

invariant "drained memory equals the reference"
  (forall e : entry_t do !q[e].valid endforall & retq_count = 0 & wrq_count = 0)
    -> forall d : line_t do dram[d] = ref[d] endforall;

liveness "the queue can always drain"
  forall e : entry_t do !q[e].valid endforall & retq_count = 0 & wrq_count = 0;

-- -----------------------------------------------------------------------------
-- Reachability of the cases that collide
-- -----------------------------------------------------------------------------
cover "two reads in opposite banks each waiting on a fill in the other bank"
  exists r1 : entry_t do exists r2 : entry_t do
  exists f1 : entry_t do exists f2 : entry_t do
    q[r1].valid & q[r1].kind = K_READ & q[r1].line = A & q[r1].blk[f1]
    & q[r2].valid & q[r2].kind = K_READ & q[r2].line = B & q[r2].blk[f2]
    & q[f1].kind = K_FILL & q[f1].line = EA & q[f1].phase = P_WAIT
    & q[f2].kind = K_FILL & q[f2].line = EB & q[f2].phase = P_WAIT
  endexists endexists endexists endexists;

cover "both ways pinned"
  forall w : way_t do cache[w].present & cache[w].pins > 0 endforall;

cover "fill blocked behind a write-back of its line"
  exists f : entry_t do exists w : entry_t do
    q[f].valid & q[f].kind = K_FILL & q[f].blk[w] & q[w].kind = K_WB
    & q[w].line = q[f].line
  endexists endexists;

cover "fill in flight over a sector a write has made valid"
  exists w : way_t do
    cache[w].filling & cache[w].sval & q[cache[w].fill].phase = P_RDSENT
  endexists;

cover "urgent entry holding a bank against a ready entry"
  exists u : entry_t do exists i : entry_t do
    u != i & Holding(u) & Issuable(i) & !UrgencyAllows(i)
  endexists endexists;

cover "queue full"
  FreeCount() = 0;
