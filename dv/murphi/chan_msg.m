-- =============================================================================
-- chan_msg.m : channel ordering and ECC cache message model
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Size
-- -----------------------------------------------------------------------------
const
  ENTRIES  : 4;
  RESERVED : 2;
  MERGES   : 1;
  TRACKS   : 2;
  WRITES   : 2;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------
type
  entry_t   : scalarset(ENTRIES);
  count_t   : 0..ENTRIES;
  value_t   : 0..WRITES;
  byte_t    : 0..1;
  sector_t  : 0..1;
  bank_t    : 0..1;
  data_t    : array[byte_t] of value_t;
  mask_t    : array[byte_t] of boolean;
  eccline_t : array[sector_t] of data_t;
  valid_t   : array[sector_t] of boolean;

  -- D0 and D1 share ECC line E, D2 and D3 share F, D3 is never accessed
  line_t  : enum {D0, D1, D2, D3, E, F};
  kind_t  : enum {K_READ, K_WRITE, K_RMW, K_FILL, K_WB};
  phase_t : enum {P_WAIT, P_RDSENT, P_MERGED, P_DATAOUT};
  dest_t  : enum {TO_PORT, TO_MERGE, TO_CACHE};
  dir_t   : enum {DIR_RD, DIR_WR};

  entry_r : record
    valid  : boolean;
    kind   : kind_t;
    line   : line_t;
    phase  : phase_t;
    urgent : boolean;
    merge  : boolean;
    blk    : array[entry_t] of boolean;
    older  : array[entry_t] of boolean;
    wdata  : data_t;
    wmask  : mask_t;
    expect : data_t;
    slot   : eccline_t;
    slotv  : valid_t;
  end;

  ret_r : record
    dest   : dest_t;
    entry  : entry_t;
    data   : data_t;
    ecc    : data_t;
    expect : data_t;
    eline  : eccline_t;
  end;

  cache_r : record
    present : boolean;
    tag     : line_t;
    sec     : eccline_t;
    sval    : valid_t;
    dirty   : boolean;
    pins    : count_t;
    filling : boolean;
    fill    : entry_t;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  q          : array[entry_t] of entry_r;
  cache      : cache_r;
  dram       : array[line_t] of data_t;
  dram_ecc   : array[line_t] of eccline_t;
  ref        : array[line_t] of data_t;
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
  if l = D0 | l = D1 then
    return E;
  end;
  return F;
end;

function SectorOf(l : line_t) : sector_t;
begin
  if l = D0 | l = D2 then
    return 0;
  end;
  return 1;
end;

-- The ECC line sits in the opposite bank of its data lines.
function BankOf(l : line_t) : bank_t;
begin
  if l = D0 | l = D1 | l = F then
    return 0;
  end;
  return 1;
end;

-- -----------------------------------------------------------------------------
-- Entry classes
-- -----------------------------------------------------------------------------
function IsWrite(k : kind_t) : boolean;
begin
  return k = K_WRITE | k = K_RMW | k = K_WB;
end;

function IsUser(k : kind_t) : boolean;
begin
  return k = K_READ | k = K_WRITE | k = K_RMW;
end;

function IsHost(k : kind_t) : boolean;
begin
  return IsUser(k);
end;

function WbWhole(e : entry_t) : boolean;
begin
  return q[e].slotv[0] & q[e].slotv[1];
end;

-- Final command issued: the entry leaves the hazard compare.
function FinalIssued(e : entry_t) : boolean;
begin
  return q[e].phase = P_DATAOUT | (q[e].kind = K_FILL & q[e].phase = P_RDSENT);
end;

function Pinning(e : entry_t) : boolean;
begin
  return q[e].valid & IsUser(q[e].kind) & q[e].phase != P_DATAOUT;
end;

function Dir(e : entry_t) : dir_t;
begin
  switch q[e].kind
  case K_READ, K_FILL:
    return DIR_RD;
  case K_WRITE:
    return DIR_WR;
  case K_RMW:
    if q[e].phase = P_WAIT then
      return DIR_RD;
    end;
    return DIR_WR;
  case K_WB:
    if q[e].phase = P_WAIT & !WbWhole(e) then
      return DIR_RD;
    end;
    return DIR_WR;
  end;
  return DIR_RD;
end;

function Unblocked(e : entry_t) : boolean;
begin
  return forall j : entry_t do !q[e].blk[j] endforall;
end;

function Issuable(e : entry_t) : boolean;
begin
  return q[e].valid & Unblocked(e) & (q[e].phase = P_WAIT | q[e].phase = P_MERGED);
end;

-- An urgent entry holds its bank and the bus direction only while it can
-- issue, so that a blocked urgent entry never stops its own blockers.
function Holding(e : entry_t) : boolean;
begin
  return Issuable(e) & q[e].urgent;
end;

function UrgencyAllows(i : entry_t) : boolean;
begin
  return forall u : entry_t do
    (u != i & Holding(u) & (!Holding(i) | q[i].older[u]))
      -> (BankOf(q[u].line) != BankOf(q[i].line) & Dir(u) = Dir(i))
  endforall;
end;

function IssuesRead(i : entry_t) : boolean;
begin
  return Dir(i) = DIR_RD;
end;

-- -----------------------------------------------------------------------------
-- Counts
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

function MergesUsed() : count_t;
var n : count_t;
begin
  n := 0;
  for e : entry_t do
    if q[e].valid & q[e].merge then
      n := n + 1;
    end;
  end;
  return n;
end;

function PinCount() : count_t;
var n : count_t;
begin
  n := 0;
  for e : entry_t do
    if Pinning(e) & cache.present & EccOf(q[e].line) = cache.tag then
      n := n + 1;
    end;
  end;
  return n;
end;

-- -----------------------------------------------------------------------------
-- Cache lookup at admission
-- -----------------------------------------------------------------------------
function Hit(d : line_t) : boolean;
begin
  return cache.present & cache.tag = EccOf(d);
end;

function Evicts(d : line_t) : boolean;
begin
  return cache.present & cache.tag != EccOf(d);
end;

function NeedsWb(d : line_t) : boolean;
begin
  return Evicts(d) & cache.dirty;
end;

function WbPartial(d : line_t) : boolean;
begin
  return NeedsWb(d) & !(cache.sval[0] & cache.sval[1]);
end;

-- A read or RMW needs a fill on a miss or on an invalid sector, unless a fill
-- of the line is already in flight.
function NeedsFill(k : kind_t; d : line_t) : boolean;
begin
  if k = K_WRITE then
    return false;
  end;
  if Hit(d) then
    return !cache.sval[SectorOf(d)] & !cache.filling;
  end;
  return true;
end;

function ChannelNeed(k : kind_t; d : line_t) : count_t;
var n : count_t;
begin
  n := 1;
  if NeedsWb(d) then
    n := n + 1;
  end;
  if NeedsFill(k, d) then
    n := n + 1;
  end;
  return n;
end;

function MergeNeed(k : kind_t; d : line_t) : count_t;
var n : count_t;
begin
  n := 0;
  if k = K_RMW then
    n := n + 1;
  end;
  if WbPartial(d) then
    n := n + 1;
  end;
  return n;
end;

function CanAdmit(k : kind_t; d : line_t) : boolean;
begin
  return HostCount() < ENTRIES - RESERVED
       & FreeCount() >= ChannelNeed(k, d)
       & (!Evicts(d) | cache.pins = 0)
       & MergesUsed() + MergeNeed(k, d) <= MERGES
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
  q[n].merge  := false;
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

-- -----------------------------------------------------------------------------
-- Admission
-- -----------------------------------------------------------------------------
procedure Admit(k : kind_t; d : line_t; mask : mask_t);
var wb, fill, n : entry_t;
    need_fill, hit : boolean;
begin
  need_fill := NeedsFill(k, d);
  hit       := Hit(d);

  -- Victim first, so that it is the oldest of the group
  if Evicts(d) then
    if cache.dirty then
      Alloc(K_WB, cache.tag, wb);
      q[wb].slot  := cache.sec;
      q[wb].slotv := cache.sval;
      q[wb].merge := !(cache.sval[0] & cache.sval[1]);
    end;
    cache.present := false;
  end;

  if !hit then
    cache.present := true;
    cache.tag     := EccOf(d);
    cache.dirty   := false;
    cache.pins    := 0;
    cache.filling := false;
    undefine cache.fill;
    for s : sector_t do
      cache.sval[s] := false;
      for b : byte_t do
        cache.sec[s][b] := 0;
      end;
    end;
  end;

  if need_fill then
    Alloc(K_FILL, EccOf(d), fill);
    cache.filling := true;
    cache.fill    := fill;
  end;

  Alloc(k, d, n);
  if cache.filling then
    q[n].blk[cache.fill] := true;
  end;
  cache.pins := cache.pins + 1;

  -- Reference memory in admission order
  switch k
  case K_READ:
    q[n].expect := ref[d];
  case K_WRITE:
    for b : byte_t do
      q[n].wdata[b] := next_value;
    end;
    ref[d] := q[n].wdata;
    next_value := next_value + 1;
  case K_RMW:
    q[n].expect := ref[d];
    q[n].wmask  := mask;
    q[n].merge  := true;
    for b : byte_t do
      if mask[b] then
        q[n].wdata[b] := next_value;
        ref[d][b]     := next_value;
      else
        q[n].wdata[b] := 0;
      end;
    end;
    next_value := next_value + 1;
  end;
end;

-- -----------------------------------------------------------------------------
-- Column commands
-- -----------------------------------------------------------------------------
procedure WriteData(e : entry_t);
var s : sector_t;
begin
  s := SectorOf(q[e].line);
  assert cache.present & cache.tag = EccOf(q[e].line) "write issued without its ECC line";
  dram[q[e].line]   := q[e].wdata;
  cache.sec[s]      := q[e].wdata;
  cache.sval[s]     := true;
  cache.dirty       := true;
  cache.pins        := cache.pins - 1;
  ClearBlockers(e);
  q[e].phase := P_DATAOUT;
  PushWrDone(e);
end;

procedure Issue(e : entry_t);
var r : ret_r;
    s : sector_t;
    l : line_t;
begin
  l := q[e].line;
  undefine r;
  switch q[e].kind
  case K_READ:
    s := SectorOf(l);
    assert cache.present & cache.tag = EccOf(l) & cache.sval[s]
      "read issued without a valid ECC sector";
    r.dest   := TO_PORT;
    r.data   := dram[l];
    r.ecc    := cache.sec[s];
    r.expect := q[e].expect;
    PushRet(r);
    cache.pins := cache.pins - 1;
    ClearBlockers(e);
    Free(e);
  case K_WRITE:
    WriteData(e);
  case K_RMW:
    if q[e].phase = P_WAIT then
      s := SectorOf(l);
      assert cache.present & cache.tag = EccOf(l) & cache.sval[s]
        "RMW read issued without a valid ECC sector";
      r.dest   := TO_MERGE;
      r.entry  := e;
      r.data   := dram[l];
      r.ecc    := cache.sec[s];
      r.expect := q[e].expect;
      PushRet(r);
      q[e].phase := P_RDSENT;
    else
      WriteData(e);
    end;
  case K_FILL:
    r.dest  := TO_CACHE;
    r.entry := e;
    r.eline := dram_ecc[l];
    PushRet(r);
    q[e].phase := P_RDSENT;
  case K_WB:
    if q[e].phase = P_WAIT & !WbWhole(e) then
      r.dest  := TO_MERGE;
      r.entry := e;
      r.eline := dram_ecc[l];
      PushRet(r);
      q[e].phase := P_RDSENT;
    else
      dram_ecc[l] := q[e].slot;
      ClearBlockers(e);
      q[e].phase := P_DATAOUT;
      PushWrDone(e);
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Read return, merge and fill
-- -----------------------------------------------------------------------------
procedure Deliver(r : ret_r);
var e : entry_t;
    l : line_t;
begin
  switch r.dest
  case TO_PORT:
    assert r.ecc = r.data "read data fails its ECC bytes";
    assert r.data = r.expect "read returned data other than the last ordered write";
  case TO_MERGE:
    e := r.entry;
    assert q[e].valid & q[e].phase = P_RDSENT & (q[e].kind = K_RMW | q[e].kind = K_WB)
      "merge data for an entry not waiting on it";
    if q[e].kind = K_RMW then
      assert r.ecc = r.data "RMW read data fails its ECC bytes";
      assert r.data = q[e].expect "RMW merged onto data other than the last ordered write";
      for b : byte_t do
        if !q[e].wmask[b] then
          q[e].wdata[b] := r.data[b];
        end;
      end;
    else
      for s : sector_t do
        if !q[e].slotv[s] then
          q[e].slot[s]  := r.eline[s];
          q[e].slotv[s] := true;
        end;
      end;
    end;
    q[e].phase := P_MERGED;
  case TO_CACHE:
    e := r.entry;
    l := q[e].line;
    assert q[e].valid & q[e].kind = K_FILL & q[e].phase = P_RDSENT
      "fill data for an entry not waiting on it";
    assert cache.present & cache.tag = l & cache.filling & cache.fill = e
      "fill data for a line the cache does not expect";
    -- Sectors written by a WR after the fill RD are newer than DRAM
    for s : sector_t do
      if !cache.sval[s] then
        cache.sec[s]  := r.eline[s];
        cache.sval[s] := true;
      end;
    end;
    cache.filling := false;
    undefine cache.fill;
    ClearBlockers(e);
    Free(e);
  end;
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

  undefine cache;
  cache.present := false;
  cache.filling := false;
  cache.dirty   := false;
  cache.pins    := 0;
  for s : sector_t do
    cache.sval[s] := false;
  end;

  for l : line_t do
    for b : byte_t do
      dram[l][b] := 0;
      ref[l][b]  := 0;
    end;
    for s : sector_t do
      for b : byte_t do
        dram_ecc[l][s][b] := 0;
      end;
    end;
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
  rule "host read"
    (d = D0 | d = D1 | d = D2) & CanAdmit(K_READ, d)
  ==>
  var mask : mask_t;
  begin
    undefine mask;
    Admit(K_READ, d, mask);
  end;

  rule "host full write"
    (d = D0 | d = D1) & CanAdmit(K_WRITE, d)
  ==>
  var mask : mask_t;
  begin
    undefine mask;
    Admit(K_WRITE, d, mask);
  end;

  ruleset b : byte_t do
    rule "host partial write"
      (d = D0 | d = D1) & CanAdmit(K_RMW, d)
    ==>
    var mask : mask_t;
    begin
      mask[0] := b = 0;
      mask[1] := b = 1;
      Admit(K_RMW, d, mask);
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Scheduler
-- -----------------------------------------------------------------------------
ruleset e : entry_t do
  rule "issue"
    Issuable(e) & UrgencyAllows(e) & (!IssuesRead(e) | retq_count < TRACKS)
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
var s     : sector_t;
    l     : line_t;
    best  : entry_t;
    found : boolean;
begin
  s := SectorOf(d);
  l := EccOf(d);
  if cache.present & cache.tag = l & cache.sval[s] then
    return cache.sec[s] = dram[d];
  end;

  -- Youngest pending write-back of the line holding the sector
  found := false;
  for w : entry_t do
    if q[w].valid & q[w].kind = K_WB & q[w].phase != P_DATAOUT & q[w].line = l
       & q[w].slotv[s] then
      if !found then
        best  := w;
        found := true;
      elsif q[w].older[best] then
        best := w;
      end;
    end;
  end;
  if found then
    return q[best].slot[s] = dram[d];
  end;
  return dram_ecc[l][s] = dram[d];
end;

invariant "ECC bytes match the data as the DRAM will hold it"
  forall d : line_t do
    (d = D0 | d = D1 | d = D2) -> EccMatches(d)
  endforall;

invariant "pin count equals the entries using the line"
  cache.present -> cache.pins = PinCount();

invariant "a pinned line is never evicted"
  forall e : entry_t do
    Pinning(e) -> (cache.present & cache.tag = EccOf(q[e].line))
  endforall;

invariant "fill in flight belongs to the cached line"
  cache.filling -> (cache.present & q[cache.fill].valid & q[cache.fill].kind = K_FILL
                    & q[cache.fill].line = cache.tag & cache.pins > 0);

invariant "at most one fill per line"
  forall a : entry_t do forall b : entry_t do
    (a != b & q[a].valid & q[b].valid & q[a].kind = K_FILL & q[b].kind = K_FILL)
      -> q[a].line != q[b].line
  endforall endforall;

invariant "every blocker is a valid older entry"
  forall e : entry_t do forall j : entry_t do
    (q[e].valid & q[e].blk[j]) -> (q[j].valid & q[e].older[j] & !(q[j].phase = P_DATAOUT))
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
cover "write-back of a partly valid line"
  exists w : entry_t do q[w].valid & q[w].kind = K_WB & !WbWhole(w) endexists;

cover "fill in flight over a sector a write has made valid"
  cache.filling & (exists w : entry_t do q[cache.fill].phase = P_RDSENT & q[w].valid
    & q[w].kind = K_WRITE & q[w].phase = P_DATAOUT & EccOf(q[w].line) = cache.tag endexists);

cover "fill blocked behind a write-back of its line"
  exists f : entry_t do exists w : entry_t do
    q[f].valid & q[f].kind = K_FILL & q[f].blk[w] & q[w].kind = K_WB
  endexists endexists;

cover "RMW merged and waiting for its write"
  exists e : entry_t do q[e].valid & q[e].kind = K_RMW & q[e].phase = P_MERGED endexists;

cover "urgent entry holding a bank against a ready entry"
  exists u : entry_t do exists i : entry_t do
    u != i & Holding(u) & Issuable(i) & !UrgencyAllows(i)
  endexists endexists;

cover "queue full"
  FreeCount() = 0;
