-- =============================================================================
-- chan_pipe.m : scheduler admission, pick and issue pipeline
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Size and timing
-- -----------------------------------------------------------------------------
const
  ENTRIES : 3;
  WR_DONE : 3;
  STARVE  : 4;
  GAP     : 8;
  -- STARVE + 3 * ENTRIES + 3 * 2, as two announces fit in the window at GAP
  BOUND   : 19;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------
type
  entry_t : 0..ENTRIES - 1;
  pick_t  : 0..ENTRIES;
  line_t  : 0..1;
  kind_t  : enum {K_RD, K_WR};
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

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
function Conflict(ka : kind_t; kb : kind_t) : boolean;
begin
  return ka = K_WR | kb = K_WR;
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
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------
-- grant: 0 none, 1 to 4 a line granted by the arbiter in this cycle, no
--        write while the beats of the last one are still moving
-- ann:   a higher source announces its command for the next cycle
-- pick:  the stage 2 choice, ENTRIES for none
-- track: start timing the entry that stage 2 writes in this cycle
ruleset track : boolean do
ruleset grant : 0..4 do
ruleset ann : boolean do
ruleset pick : pick_t do
  rule "cycle"
    (grant = 0 | ready) & (grant <= 2 | beats_left = 0)
    & (!ann | since_ann = GAP) & PickLegal(pick, ann)
    & (!track | (adm2.valid & !watching))
  ==>
  var nq      : array[entry_t] of entry_r;
      clr     : vec_t;
      ncand   : vec_t;
      nadm1   : line_r;
      nadm2   : stage_r;
      acc     : boolean;
      e       : entry_t;
      found   : boolean;
      free    : -2..ENTRIES;
  begin
    nq := q;

    -- Accept of the presented command
    acc := cmd_valid;
    for j : entry_t do
      clr[j] := acc & cmd_entry = j;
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
        Release(nq[e]);
      else
        nq[e].final := true;
        nq[e].left  := WR_DONE;
        nq[e].wait  := 0;
      end;
    end;

    -- Write data leaving the data RAM
    for j : entry_t do
      if q[j].valid & q[j].final then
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
      if Pending(j) & !clr[j] & q[j].wait < STARVE then
        nq[j].wait := q[j].wait + 1;
      end;
    end;

    -- One entry at a time is timed against the bound
    if watching then
      if clr[watch] then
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
        nadm2.blk[j] := (Pending(j) & q[j].line = adm1.line & Conflict(q[j].kind, adm1.kind))
                        & !clr[j];
      end;
      -- The line ahead in stage 2 is not in the table yet
      if adm2.valid & adm2.line = adm1.line & Conflict(adm2.kind, adm1.kind) then
        nadm2.blk[adm2.entry] := true;
      end;
    end;

    -- Arbiter grant register
    undefine nadm1;
    nadm1.valid := grant != 0;
    if grant != 0 then
      nadm1.kind := grant <= 2 ? K_RD : K_WR;
      nadm1.line := (grant = 2 | grant = 4) ? 1 : 0;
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
    if grant > 2 then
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
invariant "every stored blocker is a live older entry of the same line"
  forall i : entry_t do forall j : entry_t do
    (q[i].valid & q[i].blk[j])
      -> (Pending(j) & q[i].older[j] & q[j].line = q[i].line & Conflict(q[j].kind, q[i].kind))
  endforall endforall;

invariant "blocker vector in flight names live entries"
  forall j : entry_t do
    (adm2.valid & adm2.blk[j]) -> Pending(j)
  endforall;

invariant "admission index is free"
  adm2.valid -> !q[adm2.entry].valid;

cover "blocker in flight cleared in the cycle it is stored"
  exists j : entry_t do adm2.valid & adm2.blk[j] & cmd_valid & cmd_entry = j endexists;

cover "same-line write admitted behind a line in stage 2"
  adm2.valid & adm1.valid & adm2.line = adm1.line & (adm2.kind = K_WR | adm1.kind = K_WR);

cover "urgent pick"
  exists j : entry_t do Pending(j) & Urgent(j) endexists;

cover "queue full"
  FreeCount() = 0;
