-- ============================================================================
-- exch_pipe.m : exchange unit pipeline of one tile, cycle by cycle
-- ============================================================================

-- One firing of a clock rule is one cycle of clk_i. Its parameters are the
-- events of that cycle: one control-path or APB event with its value, the
-- downstream ready, and a message taken at the input with the pool and
-- target of a token. Budgets are in units (UNIT_SHIFT = 0).

const
  MaxUnits  : 2;
  MaxPower  : 2;
  UnitSteps : 1;
  Total     : 2;
  Ceiling   : 2;
  FloorMax  : 1;
  FloorDiv  : 2;

type
  units_t : 0..MaxUnits;
  power_t : 0..MaxPower;
  wide_t  : 0..2 * MaxUnits + 2;
  kind_t  : enum { NoMsg, Token, FloorToken, ResyncNew };
  stage_t : enum { Idle, Pass1, Pass2, Pass3, Drain, Out };
  phase_t : enum { NoStart, Started, Published };
  event_t : enum { EvNone, EvBoundary, EvBoundaryPublish, EvStart, EvPublish,
                   EvCommit };

var
  -- Tile group with its commit
  pending_q     : boolean;
  floor_q       : units_t;
  floor_shadow  : units_t;

  -- Member state
  member_q      : boolean;
  held_q        : units_t;
  raise_q       : boolean;
  count_q       : units_t;
  cap_q         : units_t;

  -- The one message the tile holds, and what its pass read in cycle a
  stage_q       : stage_t;
  kind_q        : kind_t;
  fill_q        : units_t;
  rest_q        : units_t;
  target_q      : units_t;
  force_q       : units_t;
  minimum_q     : units_t;

  -- Capping controller
  run_q         : boolean;
  run_cap_q     : units_t;
  run_held_q    : units_t;
  run_minimum_q : power_t;
  budget_q      : power_t;
  excess_q      : boolean;

  -- Ghost: the run in progress, or the run that set the published budget,
  -- sampled the cap of a joining tile or the count R while RAISE was set.
  -- A floor TOKEN that drops R can leave h below such a run's budget (the
  -- joining cap or a minimum feasible budget above h) until a run that
  -- samples the new h is published and raises the cap throttle.
  count_run_q    : boolean;
  count_budget_q : boolean;
  dropped_q      : boolean;

  -- Environment
  phase         : phase_t;

-- ============================================================================
-- Arithmetic
-- ============================================================================

function ceil_units(power : power_t) : units_t;
begin
  return (power + UnitSteps - 1) / UnitSteps;
end;

function max2(a : wide_t; b : wide_t) : wide_t;
begin
  if a > b then return a; else return b; endif;
end;

function min2(a : wide_t; b : wide_t) : wide_t;
begin
  if a < b then return a; else return b; endif;
end;

-- F', the lower of the active and shadow floors while a commit is pending
function drain_floor() : units_t;
begin
  if pending_q then return min2(floor_q, floor_shadow); endif;
  return floor_q;
end;

-- Held budget as counted: while RAISE is set the count R stands for h
function held_count() : units_t;
begin
  if !member_q then return floor_q; endif;
  if raise_q then return count_q; endif;
  return held_q;
end;

-- Cap at the capping controller's input
function cap_out() : units_t;
begin
  switch stage_q
  case Pass1, Pass2, Pass3: return min2(cap_q, force_q);
  case Drain:               return min2(cap_q, drain_floor());
  else                      return cap_q;
  endswitch;
end;

-- ============================================================================
-- Environment
-- ============================================================================

-- Budget of a publication: the loops' minimum with the cap, clamped up to
-- the run's minimum feasible budget
function publishable(budget : power_t) : boolean;
begin
  return phase = Started & run_q
         & budget >= run_minimum_q
         & budget <= max2(run_minimum_q, UnitSteps * run_cap_q);
end;

function event_allowed(event : event_t; value : power_t) : boolean;
begin
  switch event
  case EvNone:            return value = 0;
  case EvBoundary:        return phase != NoStart & value = 0;
  case EvBoundaryPublish: return publishable(value);
  case EvStart:           return phase = NoStart;
  case EvPublish:         return publishable(value);
  case EvCommit:          return !pending_q & value <= FloorMax;
  endswitch;
  return false;
end;

-- ============================================================================
-- One cycle
-- ============================================================================

-- A token's target is max(min(ask, F + L, C), F), which takes every value
-- from F to C as the ask (h + STEP or the granted sum plus MARGIN) and the
-- level L vary, so the model takes the target itself as a free value.
procedure cycle(event : event_t; value : power_t; ready : boolean;
                kind : kind_t; pool : units_t; target : units_t);
var
  start      : boolean;
  publish    : boolean;
  boundary   : boolean;
  cap_now    : units_t;
  held_now   : units_t;
  force_now  : units_t;
  min_now    : units_t;
  run_now    : boolean;
  base       : wide_t;
  fill       : wide_t;
  rest       : wide_t;
  kept       : wide_t;
  decreased  : boolean;
  old_count  : units_t;
  acted      : boolean;
begin
  start    := event = EvStart;
  publish  := event = EvPublish | event = EvBoundaryPublish;
  boundary := event = EvBoundary | event = EvBoundaryPublish;
  cap_now  := cap_out();
  held_now := held_count();
  old_count := held_now;
  decreased := false;
  acted     := false;

  -- In-force count and m as the capping controller shows them, a run that
  -- starts in this cycle included
  force_now := ceil_units(budget_q);
  run_now   := run_q | start;
  if start then
    force_now := max2(force_now, max2(cap_now, ceil_units(value)));
    min_now   := ceil_units(value);
  else
    if run_q then
      force_now := max2(force_now, max2(run_cap_q, ceil_units(run_minimum_q)));
    endif;
    min_now := ceil_units(run_minimum_q);
  endif;

  -- Message stages
  switch stage_q
  case Idle:
    if kind != NoMsg then
      force_q  := force_now;
      minimum_q := min_now;
      kind_q := kind;
      switch kind
      case Token:
        -- Steps 1 and 2 on what the tile shows in the cycle it takes the
        -- token. Step 4 is made at the write.
        if member_q then
          base := held_now;
          fill := base;
          if min_now > base then
            fill := base + min2(pool, min_now - base);
          endif;
          fill_q   := fill;
          rest_q   := pool - (fill - base);
          target_q := target;
        endif;
        stage_q := Pass1;
      case FloorToken:
        stage_q := Pass1;
      case ResyncNew:
        stage_q := Drain;
      endswitch;
    endif;
  case Pass1, Pass2:
    force_q := max2(force_q, force_now);
    if stage_q = Pass1 then stage_q := Pass2; else stage_q := Pass3; endif;
  case Pass3:
    -- The write keeps the largest in-force count seen since the message
    -- was taken, so it waits in a cycle in which a capping run samples
    if start then
      force_q := max2(force_q, force_now);
    else
      if member_q & kind_q = Token then
        if fill_q >= target_q then
          kept := min2(fill_q, max2(target_q, force_q));
        else
          kept := fill_q + min2(rest_q, target_q - fill_q);
        endif;
        assert rest_q + fill_q - kept <= Total "pool above the total";
        held_q  := kept;
        cap_q   := min2(kept, target_q);
        raise_q := false;
        undefine count_q;
        decreased := held_q < old_count;
      elsif member_q & kind_q = FloorToken then
        -- Units in force stay held, so h falls to F >> s only as the
        -- in-force count does. The count R is dropped and h never rises,
        -- because the shifted floor sum has no room for R.
        old_count := held_q;
        dropped_q := dropped_q | raise_q;
        kept    := min2(held_q, max2(floor_q / FloorDiv, force_q));
        held_q  := kept;
        cap_q   := min2(kept, floor_q / FloorDiv);
        raise_q := false;
        undefine count_q;
        decreased := held_q < old_count;
      endif;
      stage_q := Out;
    endif;
  case Drain:
    -- The act reads the in-force count of the cycle before, so it waits in
    -- a cycle in which a capping run samples
    if !start & force_q <= max2(drain_floor(), minimum_q) then
      -- Act, with the values read in the cycle before
      dropped_q := false;
      if !member_q then
        held_q := 0;
      else
        held_q := min2(held_q, max2(drain_floor(), force_q));
      endif;
      if pending_q then
        floor_q   := floor_shadow;
        pending_q := false;
        undefine floor_shadow;
      endif;
      count_q  := max2(floor_q, force_q);
      raise_q  := true;
      member_q := true;
      cap_q    := held_q;
      acted    := true;
      stage_q  := Out;
    else
      force_q   := force_now;
      minimum_q := min_now;
    endif;
  case Out:
    if ready then
      stage_q := Idle;
    endif;
  endswitch;

  if stage_q = Idle | stage_q = Out then
    undefine kind_q;
    undefine fill_q;
    undefine rest_q;
    undefine target_q;
    undefine force_q;
    undefine minimum_q;
  endif;

  -- Capping controller and allocator
  if start then
    run_q         := true;
    run_cap_q     := cap_now;
    run_held_q    := held_now;
    run_minimum_q := value;
    count_run_q   := !member_q | raise_q;
    phase         := Started;
  endif;
  if publish then
    budget_q := value;
    excess_q := value = run_minimum_q & value > UnitSteps * run_held_q;
    count_budget_q := count_run_q;
    run_q    := false;
    phase    := Published;
  endif;
  if boundary then
    if run_q & !publish then
      run_q := false;
    endif;
    phase := NoStart;
  endif;
  if !run_q then
    undefine run_cap_q;
    undefine run_held_q;
    count_run_q := false;
  endif;

  -- Software
  if event = EvCommit then
    pending_q    := true;
    floor_shadow := value;
  endif;

  -- Local rule: a unit given back is never in force, which counts a run in
  -- progress with its sampled cap and its minimum feasible budget
  if decreased | acted then
    assert UnitSteps * held_count() >= budget_q | excess_q | (dropped_q & count_budget_q)
      "deposited unit in the published budget";
    if run_q & !(dropped_q & count_run_q) then
      assert held_count() >= run_cap_q "deposited unit under a sampled cap";
      assert held_count() >= ceil_units(run_minimum_q)
        "deposited unit in the minimum feasible budget of a run in progress";
    endif;
  endif;
end;

ruleset event : event_t; value : power_t; ready : boolean do
  rule "clock"
    event_allowed(event, value) & (ready -> stage_q = Out)
  ==>
    cycle(event, value, ready, NoMsg, 0, 0);
  end;
end;

ruleset event : event_t; value : power_t; kind : kind_t do
  rule "clock, message taken"
    event_allowed(event, value) & stage_q = Idle
    & (kind = FloorToken | kind = ResyncNew)
  ==>
    cycle(event, value, false, kind, 0, 0);
  end;
end;

ruleset event : event_t; value : power_t; pool : units_t; target : units_t do
  rule "clock, token taken"
    event_allowed(event, value) & stage_q = Idle
    & held_count() + pool <= Total & target >= floor_q
  ==>
    cycle(event, value, false, Token, pool, target);
  end;
end;

-- ============================================================================
-- Reset
-- ============================================================================

-- The tile has just been enabled and is joining. Nothing has been
-- published since reset.
ruleset floor : 0..FloorMax do
  startstate "joining"
    pending_q     := false;
    floor_q       := floor;
    member_q      := false;
    raise_q       := false;
    held_q        := floor;
    cap_q         := floor;
    stage_q       := Idle;
    run_q         := false;
    run_minimum_q := 0;
    budget_q      := 0;
    excess_q      := false;
    count_run_q    := false;
    count_budget_q := false;
    dropped_q      := false;
    phase         := NoStart;
  end;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "cap within the held budget"
  member_q -> cap_out() <= held_count();

invariant "sampled cap within the held budget"
  (member_q & run_q & !(dropped_q & count_run_q)) -> run_cap_q <= held_count();

-- The published budget is above h x U only where the run's minimum feasible
-- budget set it, and that run raised the cap throttle
invariant "budget within the held budget"
  member_q -> (budget_q <= UnitSteps * held_count() | excess_q | (dropped_q & count_budget_q));

liveness "message leaves"
  stage_q = Idle;
