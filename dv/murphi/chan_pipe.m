-- =============================================================================
-- chan_pipe.m : scheduler admission, pick and issue pipeline
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Size and timing
-- -----------------------------------------------------------------------------
-- ECC_TRAFFIC swaps the data-line writes and the announced commands for
-- fills and write-backs of the ECC lines, which keeps either state space
-- small. FILL_KEEP holds a fill entry until its data is in the cache, and
-- clearing it builds the variant that frees the entry at its RD accept.
const
  ENTRIES     : 3;
  WR_DONE     : 3;
  STARVE      : 4;
  GAP         : 8;
  FILL_LAT    : 3;
  FILL_KEEP   : true;
  ECC_TRAFFIC : false;
  -- STARVE + 3 * ENTRIES + 3 * 2, as two announces fit in the window at GAP
  BOUND       : 19;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------
type
  entry_t : 0..ENTRIES - 1;
  pick_t  : 0..ENTRIES;
  -- Data lines 0 and 1 have the ECC lines 2 and 3
  line_t  : 0..3;
  ecc_t   : 0..1;
  grant_t : 0..8;
  kind_t  : enum {K_RD, K_WR, K_FILL};
  vec_t   : array[entry_t] of boolean;
  wait_t  : 0..STARVE;

  entry_r : record
    valid : boolean;
    kind  : kind_t;
    line  : line_t;
    final : boolean;
    left  : 0..WR_DONE;
    wait  : wait_t;
    blk   : vec_t;
    older : vec_t;
  end;

  line_r : record
    valid : boolean;
    kind  : kind_t;
    line  : line_t;
  end;

  stage_r : record
    valid : boolean;
    kind  : kind_t;
    line  : line_t;
    entry : entry_t;
    blk   : vec_t;
  end;

  flight_r : record
    valid : boolean;
    entry : entry_t;
    left  : 0..FILL_LAT;
  end;

-- -----------------------------------------------------------------------------
-- Registers
-- -----------------------------------------------------------------------------
var
  q          : array[entry_t] of entry_r;
  adm1       : line_r;
  adm2       : stage_r;
  ready      : boolean;
  cand       : vec_t;
  cmd_valid  : boolean;
  cmd_entry  : entry_t;
  acc_prev   : boolean;
  other      : boolean;
  other_prev : boolean;
  since_ann  : 0..GAP;
  beats_left : 0..3;
  watching   : boolean;
  watch      : entry_t;
  watch_wait : 0..BOUND;
  ecc_valid  : array[ecc_t] of boolean;
  filling    : array[ecc_t] of boolean;
  flight     : array[ecc_t] of flight_r;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
function Conflict(ka : kind_t; kb : kind_t) : boolean;
begin
  return ka = K_WR | kb = K_WR;
end;

function IsEcc(l : line_t) : boolean;
begin
  return l >= 2;
end;

function EccOf(l : line_t) : ecc_t;
begin
  return l % 2;
end;

function GrantKind(g : grant_t) : kind_t;
begin
  if g <= 2 then
    return K_RD;
  elsif g <= 4 | g >= 7 then
    return K_WR;
  end;
  return K_FILL;
end;

-- 1 and 2 read, 3 and 4 write the data lines, 5 and 6 fill, 7 and 8 write
-- back the ECC lines
function GrantLine(g : grant_t) : line_t;
begin
  if g >= 5 then
    return 2 + (g - 5) % 2;
  end;
  return (g + 1) % 2;
end;

-- A read of a data line that still holds its ECC line in the table or the
-- admission stages
function Pinned(x : ecc_t) : boolean;
begin
  return (adm1.valid & adm1.kind = K_RD & EccOf(adm1.line) = x)
       | (adm2.valid & adm2.kind = K_RD & EccOf(adm2.line) = x)
       | exists j : entry_t do q[j].valid & q[j].kind = K_RD & EccOf(q[j].line) = x endexists;
end;

-- The cache side admits a read only with its ECC line valid or filling, a
-- fill only for an absent line, and a write-back only for an unpinned line.
function GrantLegal(g : grant_t) : boolean;
var x : ecc_t;
begin
  if g = 0 then
    return true;
  end;
  if (ECC_TRAFFIC & (g = 3 | g = 4)) | (!ECC_TRAFFIC & g >= 5) then
    return false;
  end;
  x := EccOf(GrantLine(g));
  switch GrantKind(g)
  case K_RD:
    return ecc_valid[x] | filling[x];
  case K_FILL:
    return !ecc_valid[x] & !filling[x];
  end;
  if g >= 7 then
    return ecc_valid[x] & !filling[x] & !Pinned(x);
  end;
  return true;
end;

function FillInFlight(j : entry_t) : boolean;
begin
  return exists x : ecc_t do flight[x].valid & flight[x].entry = j endexists;
end;

-- A fill is a blocker of a later read of its data line from admission until
-- its data is in the cache
function FillBlocks(j : entry_t; k : kind_t; l : line_t) : boolean;
begin
  return q[j].valid & q[j].kind = K_FILL & k = K_RD & !IsEcc(l) & q[j].line = 2 + l;
end;

function Unblocked(e : entry_t) : boolean;
begin
  return forall j : entry_t do !q[e].blk[j] endforall;
end;

function Pending(e : entry_t) : boolean;
begin
  return q[e].valid & !q[e].final;
end;

function Urgent(e : entry_t) : boolean;
begin
  return q[e].wait >= STARVE;
end;

-- Stage 2 sees the stage 1 candidates of the previous cycle. Every command
-- accepted in this cycle or the previous one masks column candidates, because
-- stage 1 could not see it.
function Masked(ann : boolean) : boolean;
begin
  return ann | cmd_valid | acc_prev | other | other_prev;
end;

function OldestUrgent(p : entry_t) : boolean;
begin
  return cand[p] & Pending(p) & Urgent(p)
       & forall k : entry_t do
           (k != p & cand[k] & Pending(k) & Urgent(k)) -> !q[p].older[k]
         endforall;
end;

function AnyUrgent() : boolean;
begin
  return exists k : entry_t do cand[k] & Pending(k) & Urgent(k) endexists;
end;

function AnyCand() : boolean;
begin
  return exists k : entry_t do cand[k] endexists;
end;

-- Any candidate may be picked, which stands for every ready-first policy, but
-- an urgent candidate takes the pick oldest first.
function PickLegal(p : pick_t; ann : boolean) : boolean;
begin
  if Masked(ann) | !AnyCand() then
    return p = ENTRIES;
  end;
  if p = ENTRIES then
    return false;
  end;
  if AnyUrgent() then
    return OldestUrgent(p);
  end;
  return cand[p];
end;

function FreeCount() : 0..ENTRIES;
var n : 0..ENTRIES;
begin
  n := 0;
  for e : entry_t do
    if !q[e].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure Release(var e : entry_r);
begin
  undefine e;
  e.valid := false;
  for j : entry_t do
    e.blk[j]   := false;
    e.older[j] := false;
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
    cand[e] := false;
  end;
  undefine adm1;
  adm1.valid := false;
  undefine adm2;
  adm2.valid := false;
  ready      := true;
  cmd_valid  := false;
  undefine cmd_entry;
  acc_prev   := false;
  other      := false;
  other_prev := false;
  since_ann  := GAP;
  beats_left := 0;
  watching   := false;
  undefine watch;
  watch_wait := 0;
  -- Without ECC traffic both ECC lines stay valid
  for x : ecc_t do
    ecc_valid[x] := !ECC_TRAFFIC;
    filling[x]   := false;
    undefine flight[x];
    flight[x].valid := false;
  end;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------
-- grant: 0 none, 1 to 8 a line granted by the arbiter in this cycle (see
--        GrantLine), no write while the beats of the last one are moving
-- ann:   a higher source announces its command for the next cycle
-- pick:  the stage 2 choice, ENTRIES for none
-- track: start timing the entry that stage 2 writes in this cycle
ruleset track : boolean do
ruleset grant : grant_t do
ruleset ann : boolean do
ruleset pick : pick_t do
  rule "cycle"
    (grant = 0 | ready) & GrantLegal(grant) & (GrantKind(grant) != K_WR | beats_left = 0)
    & (!ann | since_ann = GAP & !ECC_TRAFFIC) & PickLegal(pick, ann)
    & (!track | (adm2.valid & !watching))
  ==>
  var nq      : array[entry_t] of entry_r;
      clr     : vec_t;
      issued  : vec_t;
      sent    : boolean;
      sent_x  : ecc_t;
      sent_e  : entry_t;
      ncand   : vec_t;
      nadm1   : line_r;
      nadm2   : stage_r;
      acc     : boolean;
      e       : entry_t;
      found   : boolean;
      free    : -2..ENTRIES;
  begin
    nq := q;

    -- Accept of the presented command. A fill clears its blocker bits only
    -- when its data is written into the cache.
    acc  := cmd_valid;
    sent := false;
    undefine sent_x;
    undefine sent_e;
    for j : entry_t do
      issued[j] := acc & cmd_entry = j;
      clr[j]    := issued[j] & q[j].kind != K_FILL;
    end;
    if acc then
      e := cmd_entry;
      assert q[e].valid & !q[e].final "command for a freed or already issued entry";
      assert Unblocked(e) "command issued while blocked";
      for j : entry_t do
        assert !(Pending(j) & q[e].older[j] & q[j].line = q[e].line
                 & Conflict(q[j].kind, q[e].kind))
          "same-line pair issued out of admission order";
      end;
      if q[e].kind = K_RD then
        assert ecc_valid[EccOf(q[e].line)] "read issued without its ECC sector";
        Release(nq[e]);
      elsif q[e].kind = K_FILL then
        sent   := true;
        sent_x := EccOf(q[e].line);
        sent_e := e;
        if FILL_KEEP then
          nq[e].final := true;
          nq[e].wait  := 0;
        else
          Release(nq[e]);
        end;
      else
        nq[e].final := true;
        nq[e].left  := WR_DONE;
        nq[e].wait  := 0;
      end;
    end;

    -- Fill data written into the cache, in the cycle after its last beat
    for x : ecc_t do
      if flight[x].valid then
        if flight[x].left = 0 then
          ecc_valid[x]    := true;
          filling[x]      := false;
          clr[flight[x].entry] := true;
          if FILL_KEEP then
            Release(nq[flight[x].entry]);
          end;
          undefine flight[x];
          flight[x].valid := false;
        else
          flight[x].left := flight[x].left - 1;
        end;
      end;
    end;
    if sent then
      assert !flight[sent_x].valid "second fill of an ECC line in flight";
      flight[sent_x].valid := true;
      flight[sent_x].entry := sent_e;
      flight[sent_x].left  := FILL_LAT;
    end;

    -- Write data leaving the data RAM
    for j : entry_t do
      if q[j].valid & q[j].final & q[j].kind = K_WR then
        if q[j].left = 0 then
          Release(nq[j]);
        else
          nq[j].left := q[j].left - 1;
        end;
      end;
    end;

    -- Blocker clears of this cycle
    for i : entry_t do
      for j : entry_t do
        if clr[j] then
          nq[i].blk[j] := false;
        end;
      end;
    end;

    -- Age counters saturate at the starvation threshold
    for j : entry_t do
      if Pending(j) & !issued[j] & q[j].wait < STARVE then
        nq[j].wait := q[j].wait + 1;
      end;
    end;

    -- One entry at a time is timed against the bound
    if watching then
      if issued[watch] then
        watching := false;
        undefine watch;
        watch_wait := 0;
      else
        assert watch_wait < BOUND "entry not issued within the bound";
        watch_wait := watch_wait + 1;
      end;
    end;
    if track then
      watching   := true;
      watch      := adm2.entry;
      watch_wait := 0;
    end;

    -- Freed entries leave the age matrix
    for i : entry_t do
      for j : entry_t do
        if !nq[j].valid then
          nq[i].older[j] := false;
        end;
      end;
    end;

    -- Admission stage 2 writes the entry
    if adm2.valid then
      e := adm2.entry;
      assert !q[e].valid "admission overwrote a valid entry";
      undefine nq[e];
      nq[e].valid := true;
      nq[e].kind  := adm2.kind;
      nq[e].line  := adm2.line;
      nq[e].final := false;
      nq[e].wait  := 0;
      for j : entry_t do
        nq[e].blk[j]   := adm2.blk[j] & !clr[j];
        nq[e].older[j] := j != e & nq[j].valid;
        nq[j].older[e] := false;
      end;
    end;

    -- Admission stage 1 compares the line and takes a free index
    undefine nadm2;
    nadm2.valid := false;
    if adm1.valid then
      found := false;
      for j : entry_t do
        if !found & !q[j].valid & !(adm2.valid & adm2.entry = j) then
          e     := j;
          found := true;
        end;
      end;
      assert found "line admitted without a free entry";
      nadm2.valid := true;
      nadm2.kind  := adm1.kind;
      nadm2.line  := adm1.line;
      nadm2.entry := e;
      for j : entry_t do
        nadm2.blk[j] := (Pending(j) & q[j].line = adm1.line & Conflict(q[j].kind, adm1.kind)
                         | FillBlocks(j, adm1.kind, adm1.line))
                        & !clr[j];
      end;
      -- The line ahead in stage 2 is not in the table yet
      if adm2.valid & adm2.line = adm1.line & Conflict(adm2.kind, adm1.kind) then
        nadm2.blk[adm2.entry] := true;
      end;
      if adm2.valid & adm2.kind = K_FILL & adm1.kind = K_RD & !IsEcc(adm1.line)
         & adm2.line = 2 + adm1.line then
        nadm2.blk[adm2.entry] := true;
      end;
    end;

    -- Arbiter grant register
    undefine nadm1;
    nadm1.valid := grant != 0;
    if grant != 0 then
      nadm1.kind := GrantKind(grant);
      nadm1.line := GrantLine(grant);
      if GrantKind(grant) = K_FILL then
        filling[EccOf(nadm1.line)] := true;
      elsif grant >= 7 then
        ecc_valid[EccOf(nadm1.line)] := false;
      end;
    end;

    -- Pick stage 1 from the current table
    for j : entry_t do
      ncand[j] := Pending(j) & Unblocked(j);
    end;

    -- Registered ready covers the lines still in flight to the table
    free := 0;
    for j : entry_t do
      if !nq[j].valid then
        free := free + 1;
      end;
    end;
    if nadm2.valid then
      free := free - 1;
    end;
    if nadm1.valid then
      free := free - 1;
    end;

    -- Register update
    q         := nq;
    adm1      := nadm1;
    adm2      := nadm2;
    ready     := free > 0;
    cand      := ncand;
    acc_prev  := acc;
    other_prev := other;
    other     := ann;
    if GrantKind(grant) = K_WR then
      beats_left := 3;
    elsif beats_left > 0 then
      beats_left := beats_left - 1;
    end;
    if ann then
      since_ann := 0;
    elsif since_ann < GAP then
      since_ann := since_ann + 1;
    end;
    cmd_valid := pick != ENTRIES;
    if pick != ENTRIES then
      cmd_entry := pick;
    else
      undefine cmd_entry;
    end;
  end;
end;
end;
end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
-- Without FILL_KEEP a bit may name a freed fill index until its data
-- arrives, which the checks allow so that the reuse itself can be reached.
invariant "every stored blocker is a live older entry of the same line or its fill"
  forall i : entry_t do forall j : entry_t do
    (q[i].valid & q[i].blk[j])
      -> ((Pending(j) & q[i].older[j] & q[j].line = q[i].line & Conflict(q[j].kind, q[i].kind))
          | (FillBlocks(j, q[i].kind, q[i].line) & q[i].older[j])
          | (!FILL_KEEP & FillInFlight(j)))
  endforall endforall;

invariant "blocker vector in flight names live entries"
  forall j : entry_t do
    (adm2.valid & adm2.blk[j])
      -> (Pending(j) | FillBlocks(j, adm2.kind, adm2.line) | (!FILL_KEEP & FillInFlight(j)))
  endforall;

invariant "a fill in flight is in the table until its data is in the cache"
  FILL_KEEP -> forall x : ecc_t do
    flight[x].valid -> (q[flight[x].entry].valid & q[flight[x].entry].kind = K_FILL
                        & q[flight[x].entry].final & filling[x])
  endforall;

invariant "admission index is free"
  adm2.valid -> !q[adm2.entry].valid;

-- Each cover belongs to one setting of ECC_TRAFFIC and is taken as reached
-- in the other.
cover "blocker in flight cleared in the cycle it is stored"
  exists j : entry_t do adm2.valid & adm2.blk[j] & cmd_valid & cmd_entry = j endexists;

cover "same-line write admitted behind a line in stage 2"
  ECC_TRAFFIC | adm2.valid & adm1.valid & adm2.line = adm1.line & (adm2.kind = K_WR | adm1.kind = K_WR);

cover "urgent pick"
  exists j : entry_t do Pending(j) & Urgent(j) endexists;

cover "queue full"
  FreeCount() = 0;

cover "read waiting on a fill whose RD has issued"
  !ECC_TRAFFIC | exists i : entry_t do exists j : entry_t do
    q[i].valid & q[i].blk[j] & FillInFlight(j)
  endexists endexists;

cover "fill blocked behind a write-back of its ECC line"
  !ECC_TRAFFIC | exists i : entry_t do exists j : entry_t do
    q[i].valid & q[i].kind = K_FILL & q[i].blk[j] & q[j].kind = K_WR & IsEcc(q[j].line)
  endexists endexists;
