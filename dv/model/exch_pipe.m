-- ============================================================================
-- exch_pipe.m : exchange unit pipeline of one tile, cycle by cycle
-- ============================================================================

-- One firing of "clock" is one cycle of clk_i, and its parameters are the
-- events of that cycle: the output buffer's ready, one control-path or APB
-- event with its value, and the pool and target of a token decoded in
-- the cycle. Budgets are in units (UNIT_SHIFT = 0).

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
  kind_t  : enum { Token, FloorToken, ResyncNew, Pass };
  phase_t : enum { NoStart, Started, Published };
  event_t : enum { EvNone, EvBoundary, EvBoundaryPublish, EvStart, EvPublish,
                    EvCommit };

var
  -- Registers of the tile group and EXCH_CFG.EN
  enable_q      : boolean;
  pending_q     : boolean;
  floor_q       : units_t;
  floor_shadow  : units_t;

  -- Member state
  member_q      : boolean;
  held_q        : units_t;
  cap_q         : units_t;

  -- Input buffer
  in_valid_q    : boolean;
  in_kind_q     : kind_t;

  -- Target stage
  target_valid_q : boolean;
  target_kind_q  : kind_t;

  -- Update stage
  update_valid_q : boolean;
  update_kind_q  : kind_t;
  update_held_q  : units_t;
  update_goal_q  : units_t;
  update_pool_q  : units_t;
  update_drain_q : units_t;
  update_count_q : units_t;
  update_adopt_q : boolean;

  -- Allocation view, loaded while a message is in the pipeline
  force_q       : units_t;
  minimum_q     : units_t;

  -- Sample window from the boundary to the run's sample
  wait_q        : boolean;

  -- Output buffer
  out_valid_q   : boolean;

  -- Capping controller
  run_q         : boolean;
  run_cap_q     : units_t;
  run_held_q    : units_t;
  run_minimum_q : power_t;
  budget_q      : power_t;
  excess_q      : boolean;

  -- Timebase of the environment
  phase         : phase_t;

-- ============================================================================
-- Arithmetic
-- ============================================================================

function ceil_units(power : power_t) : units_t;
begin
  return (power + UnitSteps - 1) / UnitSteps;
end;

function max2(a : 0..2 * MaxUnits + 2; b : 0..2 * MaxUnits + 2) : 0..2 * MaxUnits + 2;
begin
  if a > b then return a; else return b; endif;
end;

function min2(a : 0..2 * MaxUnits + 2; b : 0..2 * MaxUnits + 2) : 0..2 * MaxUnits + 2;
begin
  if a < b then return a; else return b; endif;
end;

-- Cap and held budget at the capping controller's inputs. A disabled tile
-- presents no cap, which is the largest value here.
function cap_out() : units_t;
begin
  if enable_q then return cap_q; else return MaxUnits; endif;
end;

function held_out() : units_t;
begin
  if enable_q then return held_q; else return MaxUnits; endif;
end;

-- In-force count from the capping controller's registers
function in_force() : units_t;
var
  count : units_t;
begin
  count := ceil_units(budget_q);
  if run_q then
    count := max2(count, max2(run_cap_q, ceil_units(run_minimum_q)));
  endif;
  return count;
end;

function pipeline_empty() : boolean;
begin
  return !in_valid_q & !target_valid_q & !update_valid_q;
end;

function decoding_token() : boolean;
begin
  return target_valid_q & target_kind_q = Token & member_q;
end;

-- ============================================================================
-- Environment
-- ============================================================================

-- A message is accepted at the clock edge that ends a cycle in which the
-- input buffer is empty or moves on, so this rule, between two firings of
-- "clock", is an accept at the edge just passed. A message that is only
-- forwarded (another epoch, a duplicate RESYNC) changes no register, so
-- the model sends it only as a token to a tile that is not a member.
ruleset kind : kind_t do
  rule "message"
    enable_q & !in_valid_q & kind != Pass
  ==>
    in_valid_q := true;
    in_kind_q  := kind;
  end;
end;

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
  case EvCommit:          return !(enable_q & pending_q) & value <= FloorMax;
  endswitch;
  return false;
end;

-- ============================================================================
-- One cycle
-- ============================================================================

-- A token's target is max(min(ask, F + L, C), F), which takes every value
-- from F to C as the ask (h + STEP or the granted sum plus MARGIN) and the
-- level L vary, so the model takes the target itself as a free value.
procedure cycle(ready : boolean; event : event_t; value : power_t;
                pool : units_t; target : units_t);
var
  out_free      : boolean;
  out_load      : boolean;
  update_done   : boolean;
  write         : boolean;
  held_d        : 0..2 * MaxUnits + 2;
  cap_d         : 0..2 * MaxUnits + 2;
  pool_d        : 0..2 * MaxUnits + 2;
  keep          : 0..2 * MaxUnits + 2;
  fill          : 0..2 * MaxUnits + 2;
  boundary      : boolean;
  start         : boolean;
  publish       : boolean;
  goal          : 0..2 * MaxUnits + 2;
  drain         : 0..2 * MaxUnits + 2;
  floor_d       : units_t;
  pending_d     : boolean;
  member_d      : boolean;
  epoch_act     : boolean;
  move_in       : boolean;
  force_now     : units_t;
  cap_sample    : units_t;
  held_sample   : units_t;
  old_held      : units_t;
  old_enable    : boolean;
  true_force    : units_t;
begin
  boundary    := event = EvBoundary | event = EvBoundaryPublish;
  start       := event = EvStart;
  publish     := event = EvPublish | event = EvBoundaryPublish;
  old_enable  := enable_q;
  cap_sample  := cap_out();
  held_sample := held_out();
  force_now   := in_force();
  if enable_q then old_held := held_q; endif;
  floor_d     := floor_q;
  pending_d   := pending_q;
  member_d    := member_q;
  write       := false;
  epoch_act   := false;
  if enable_q then
    held_d := held_q;
    cap_d  := cap_q;
  endif;

  -- Output buffer
  out_free := !out_valid_q | ready;
  out_load := false;

  -- Update stage
  update_done := false;
  if update_valid_q then
    assert enable_q "message in the update stage of a disabled tile";
    switch update_kind_q
    case Token:
      if !wait_q & out_free then
        if update_held_q < update_goal_q then
          held_d := update_held_q
                    + min2(update_pool_q, update_goal_q - update_held_q);
        else
          keep   := max2(update_goal_q, force_q);
          held_d := min2(update_held_q, keep);
        endif;
        pool_d := update_held_q + update_pool_q - held_d;
        assert pool_d <= Total "pool above the total";
        cap_d  := min2(held_d, update_goal_q);
        write       := true;
        out_load    := true;
        update_done := true;
      endif;
    case FloorToken:
      if !wait_q & out_free then
        keep   := max2(floor_q / FloorDiv, force_q);
        held_d := min2(held_q, keep);
        cap_d  := min2(held_d, floor_q / FloorDiv);
        write       := true;
        out_load    := true;
        update_done := true;
      endif;
    case ResyncNew:
      if !wait_q & out_free
         & force_q <= max2(update_drain_q, minimum_q) then
        held_d := max2(update_drain_q, force_q);
        assert max2(update_count_q, force_q) >= held_d "floor sum below the held budget";
        cap_d  := min2(cap_q, held_d);
        if update_adopt_q then
          floor_d   := floor_shadow;
          pending_d := false;
        endif;
        member_d    := true;
        epoch_act   := true;
        write       := true;
        out_load    := true;
        update_done := true;
      endif;
    case Pass:
      if out_free then
        out_load    := true;
        update_done := true;
      endif;
    endswitch;
  endif;

  -- Target stage. The interlock keeps the update stage empty here.
  if target_valid_q then
    assert enable_q "message in the target stage of a disabled tile";
    assert !update_valid_q "target stage behind a full update stage";
    update_kind_q := target_kind_q;
    switch target_kind_q
    case Token:
      if member_q then
        -- Step 1, minimum feasible budget above the held budget
        fill := held_q;
        if minimum_q > held_q then
          fill := held_q + min2(pool, minimum_q - held_q);
        endif;
        -- Step 2, target
        goal := target;
        update_held_q := fill;
        update_pool_q := pool - (fill - held_q);
        update_goal_q := goal;
      else
        update_kind_q := Pass;
      endif;
    case FloorToken:
      if !member_q then
        update_kind_q := Pass;
      endif;
    case ResyncNew:
      if pending_q then
        drain := min2(floor_q, floor_shadow);
        update_count_q := floor_shadow;
      else
        drain := floor_q;
        update_count_q := floor_q;
      endif;
      update_drain_q := drain;
      update_adopt_q := pending_q;
      cap_d := min2(cap_q, drain);
    else
    endswitch;
  endif;

  -- Input buffer and interlock
  move_in := in_valid_q & !target_valid_q & !update_valid_q;

  -- Allocation view
  if !pipeline_empty() then
    force_q   := force_now;
    minimum_q := ceil_units(run_minimum_q);
  endif;

  -- Stage moves
  if update_done then
    update_valid_q := false;
    undefine update_kind_q;
    undefine update_held_q;
    undefine update_goal_q;
    undefine update_pool_q;
    undefine update_drain_q;
    undefine update_count_q;
    undefine update_adopt_q;
  endif;
  if target_valid_q then
    update_valid_q := true;
    target_valid_q := false;
    undefine target_kind_q;
  endif;
  if move_in then
    target_valid_q := true;
    target_kind_q  := in_kind_q;
    in_valid_q     := false;
    undefine in_kind_q;
  endif;

  -- Output buffer
  if out_valid_q & ready then
    out_valid_q := false;
  endif;
  if out_load then
    out_valid_q := true;
  endif;

  -- Member registers
  if enable_q then
    held_q := held_d;
    cap_q  := cap_d;
  endif;
  floor_q   := floor_d;
  pending_q := pending_d;
  member_q  := member_d;
  if !pending_q then undefine floor_shadow; endif;

  -- Sample window
  if boundary then
    wait_q := true;
  elsif wait_q & run_q then
    wait_q := false;
  endif;

  -- Capping controller and allocator
  if start then
    run_q         := true;
    run_cap_q     := cap_sample;
    run_held_q    := held_sample;
    run_minimum_q := value;
    phase         := Started;
  endif;
  if publish then
    budget_q  := value;
    excess_q  := value = run_minimum_q & value > UnitSteps * run_held_q;
    run_q     := false;
    phase     := Published;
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
  endif;

  -- Software
  switch event
  case EvCommit:
    if enable_q then
      pending_q    := true;
      floor_shadow := value;
    else
      floor_q := value;
    endif;
  else
  endswitch;

  -- Idle registers
  if pipeline_empty() then
    undefine force_q;
    undefine minimum_q;
  endif;

  -- Local rule: a unit given back is never in force
  true_force := in_force();
  if old_enable & enable_q & write & member_q then
    if held_q < old_held | epoch_act then
      assert held_q >= true_force "deposited unit in force";
    endif;
  endif;

end;

-- A token in the target stage is decoded with a free pool and target. The
-- two rules share the cycle, and the split keeps the free values out of
-- the cycles that decode no token.
ruleset ready : boolean; event : event_t; value : power_t do
  rule "clock"
    event_allowed(event, value) & !decoding_token()
  ==>
    cycle(ready, event, value, 0, 0);
  end;
end;

ruleset ready : boolean; event : event_t; value : power_t;
        pool : units_t; target : units_t do
  rule "clock, token decoded"
    event_allowed(event, value) & decoding_token()
    & held_q + pool <= Total & target >= floor_q
  ==>
    cycle(ready, event, value, pool, target);
  end;
end;

-- ============================================================================
-- Reset
-- ============================================================================

-- The tile has just been enabled and is not yet a member. Its cap and held
-- budget are its floor, and nothing has been published since reset.
ruleset floor : 0..FloorMax do
  startstate "enabled"
    enable_q       := true;
    pending_q      := false;
    floor_q        := floor;
    member_q       := false;
    held_q         := floor;
    cap_q          := floor;
    in_valid_q     := false;
    target_valid_q := false;
    update_valid_q := false;
    wait_q         := true;
    out_valid_q    := false;
    run_q          := false;
    run_minimum_q  := 0;
    budget_q       := 0;
    excess_q       := false;
    phase          := NoStart;
  end;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "cap within the held budget"
  (enable_q & member_q) -> cap_q <= held_q;

-- The published budget is above h x U only where the run's minimum feasible
-- budget set it, and that run raised the cap throttle
invariant "budget within the held budget"
  (enable_q & member_q) -> (budget_q <= UnitSteps * held_q | excess_q);

liveness "pipeline drains"
  pipeline_empty() & !out_valid_q;
