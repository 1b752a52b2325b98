-- ============================================================================
-- exch_ring.m : budget exchange messages on a ring of three tiles
-- ============================================================================

-- Tile i sends to tile i+1 through link[i], a one-message buffer

const
  NumTiles        : 3;
  MaxUnits        : 2;
  MaxFloor        : 2;
  MaxMf           : 2;
  MfTile          : 2;
  NumEpochs       : 8;
  MaxSum          : 6;
  MaxShift        : 3;
  LevelStep       : 1;
  MaxDisturbances : 2;
  MaxStarts       : 4;

type
  tile_t  : 0..NumTiles-1;
  units_t : 0..MaxUnits;
  floor_t : 0..MaxFloor;
  mf_t    : 0..MaxMf;
  epoch_t : 0..NumEpochs-1;
  sum_t   : 0..MaxSum;
  shift_t : 0..MaxShift;
  num_t   : -16..32;

  kind_t : enum { KindUnknown, KindToken, KindResync, KindFloor };

  -- Which disturbances a run may have (Protocol model)
  scenario_t : enum {
    ScenarioMain,
    ScenarioUnknown,
    ScenarioTwoMasters,
    ScenarioFloorSum
  };

  msg_t : record
    valid          : boolean;
    kind           : kind_t;
    epoch          : epoch_t;
    master         : tile_t;
    pool           : units_t;
    level          : units_t;
    shift          : shift_t;
    resync_request : boolean;
    shortfall      : boolean;
    capped         : boolean;
    floor_sum      : sum_t;
    duplicate      : boolean;
    -- Ghost: on the ring when tile t was last reset or disabled
    older          : array [tile_t] of boolean;
  end;

  role_t : enum { RoleOff, RoleJoining, RoleMember };

  phase_t : enum {
    PhaseOff,
    PhaseDrain,
    PhaseResyncOut,
    PhaseTokenOut,
    PhaseTokenHeld,
    PhaseStopped
  };

var
  -- Tile control
  in_reset     : array [tile_t] of boolean;
  enabled      : array [tile_t] of boolean;
  is_master    : array [tile_t] of boolean;
  role         : array [tile_t] of role_t;
  phase        : array [tile_t] of phase_t;

  -- Member state
  held         : array [tile_t] of units_t;
  counted      : array [tile_t] of units_t;
  raise        : array [tile_t] of boolean;
  pair_master  : array [tile_t] of tile_t;
  pair_epoch   : array [tile_t] of epoch_t;
  floor        : array [tile_t] of floor_t;
  floor_shadow : array [tile_t] of floor_t;
  tile_pending : array [tile_t] of boolean;
  in_force     : array [tile_t] of units_t;
  mf           : array [tile_t] of mf_t;
  cap          : array [tile_t] of units_t;
  drain        : array [tile_t] of msg_t;
  link         : array [tile_t] of msg_t;

  -- Master state
  epoch_count    : array [tile_t] of epoch_t;
  total          : units_t;
  total_shadow   : units_t;
  master_pending : boolean;
  level          : array [tile_t] of units_t;
  token          : array [tile_t] of msg_t;

  -- Ghost state of the checks
  total_bound        : units_t;
  quiet              : boolean;
  second_master_used : boolean;
  unknown_sent       : boolean;
  disturbances       : 0..MaxDisturbances;
  scenario           : scenario_t;
  quiet_starts       : 0..MaxStarts + 1;
  finished           : boolean;
  finished_toggle    : boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function Min(a : num_t; b : num_t) : num_t;
begin
  if a < b then return a; else return b; endif;
end;

function Max(a : num_t; b : num_t) : num_t;
begin
  if a > b then return a; else return b; endif;
end;

function Upstream(i : tile_t) : tile_t;
begin
  return (i + NumTiles - 1) % NumTiles;
end;

function Ceiling(i : tile_t) : units_t;
begin
  if i = 2 then return 1; else return MaxUnits; endif;
end;

-- The lower floor while a tile commit is pending
function LowFloor(i : tile_t) : floor_t;
begin
  if tile_pending[i] & floor_shadow[i] < floor[i] then
    return floor_shadow[i];
  endif;
  return floor[i];
end;

-- Cap in units presented to the capping controller (Cap and in-force count)
-- A drain only lowers the cap, to the lower floor
function CapOf(i : tile_t) : units_t;
var
  c : num_t;
begin
  if !enabled[i] then return MaxUnits; endif;
  if !is_master[i] & role[i] = RoleJoining then
    c := floor[i];
  else
    c := cap[i];
  endif;
  if (is_master[i] & phase[i] = PhaseDrain) | (!is_master[i] & drain[i].valid) then
    c := Min(c, LowFloor(i));
  endif;
  return c;
end;

-- A tile is drained when its in-force count is within the lower floor or m
function Drained(i : tile_t) : boolean;
begin
  return in_force[i] <= Max(LowFloor(i), mf[i]);
end;

function ShiftRight(x : num_t; s : shift_t) : num_t;
var
  v : num_t;
begin
  v := x;
  for k : 1..MaxShift do
    if k <= s then v := v / 2; endif;
  endfor;
  return v;
end;

function Budget() : num_t;
begin
  if scenario = ScenarioFloorSum then return 1; endif;
  return MaxDisturbances;
end;

function Spare() : boolean;
begin
  return disturbances < Budget();
end;

-- Every message on the ring waits for a tile in reset
function RingStalled() : boolean;
begin
  return forall j : tile_t do
    (link[j].valid -> in_reset[(j + 1) % NumTiles]) & !drain[j].valid
  endforall;
end;

-- Floor shift: h falls to the shifted floor or the in-force count, and
-- the cap to the shifted floor (Floor sum above the total)
procedure ShiftCut(i : tile_t; s : shift_t);
begin
  held[i] := Min(held[i], Max(ShiftRight(floor[i], s), in_force[i]));
  cap[i] := Min(held[i], ShiftRight(floor[i], s));
end;

procedure ClearMsg(var m : msg_t);
begin
  undefine m;
  m.valid := false;
end;

-- A message created now is older than no reset or disable
procedure NewMsg(var m : msg_t);
begin
  undefine m;
  m.valid := true;
  for t : tile_t do m.older[t] := false; endfor;
end;

-- Every message on the ring becomes older than tile t's reset or disable
procedure MarkOlder(t : tile_t);
begin
  for j : tile_t do
    if link[j].valid then link[j].older[t] := true; endif;
    if drain[j].valid then drain[j].older[t] := true; endif;
  endfor;
end;

procedure ForgetOlder(t : tile_t);
begin
  for j : tile_t do
    if link[j].valid then link[j].older[t] := false; endif;
    if drain[j].valid then drain[j].older[t] := false; endif;
    if token[j].valid then token[j].older[t] := false; endif;
  endfor;
end;

-- Software sets EN only TIMEOUT intervals after a reset or disable, by
-- which time every message then on the ring has reached the tile and been
-- dropped, unless it is stalled behind a tile in reset.
function FlushDone(t : tile_t) : boolean;
begin
  return forall j : tile_t do
    (link[j].valid & link[j].older[t] -> in_reset[(j + 1) % NumTiles])
    & (drain[j].valid -> !drain[j].older[t])
  endforall;
end;

-- A master start after the resets stopped
procedure CountStart();
begin
  if quiet then
    quiet_starts := quiet_starts + 1;
  endif;
end;

procedure ClearTile(i : tile_t);
begin
  enabled[i] := false;
  role[i] := RoleOff;
  phase[i] := PhaseOff;
  held[i] := 0;
  undefine counted[i];
  raise[i] := false;
  undefine pair_master[i];
  undefine pair_epoch[i];
  cap[i] := MaxUnits;
  ClearMsg(drain[i]);
  ClearMsg(token[i]);
  undefine level[i];
end;

-- Adoption of a pending group when EN is clear (Configuration changes)
procedure AdoptAtOnce(i : tile_t);
begin
  if tile_pending[i] then
    floor[i] := floor_shadow[i];
    tile_pending[i] := false;
    undefine floor_shadow[i];
  endif;
  if i = 0 & master_pending then
    total := total_shadow;
    master_pending := false;
    undefine total_shadow;
    total_bound := Max(total_bound, total);
  endif;
end;

-- ----------------------------------------------------------------------------
-- Token pass, the four steps (Token pass)
-- ----------------------------------------------------------------------------

procedure TokenPass(i : tile_t; var t : msg_t; ask : units_t);
var
  need    : num_t;
  take    : num_t;
  target  : num_t;
  limit   : num_t;
  deposit : num_t;
begin
  -- Step 1: minimum feasible budget above h
  if mf[i] > held[i] then
    need := mf[i] - held[i];
    take := Min(t.pool, need);
    held[i] := held[i] + take;
    t.pool := t.pool - take;
    if take < need then t.shortfall := true; endif;
  endif;

  -- Step 2: target
  limit := Min(floor[i] + t.level, Ceiling(i));
  target := Max(floor[i], Min(ask, limit));
  if ask > floor[i] + t.level & floor[i] + t.level < Ceiling(i) then
    t.capped := true;
  endif;

  -- Steps 3 and 4: units in force are never given back
  if held[i] > target then
    deposit := Max(0, held[i] - Max(target, in_force[i]));
    held[i] := held[i] - deposit;
    t.pool := t.pool + deposit;
    if deposit > 0 then
      assert held[i] >= in_force[i] "deposit of a unit in force";
    endif;
  elsif held[i] < target then
    need := target - held[i];
    take := Min(t.pool, need);
    held[i] := held[i] + take;
    t.pool := t.pool - take;
    if take < need then t.shortfall := true; endif;
  endif;
  cap[i] := Min(held[i], target);
end;

-- ----------------------------------------------------------------------------
-- Member and joining tile (Message handling)
-- ----------------------------------------------------------------------------

procedure MemberReceive(i : tile_t; m : msg_t; ask : units_t);
var
  out : msg_t;
begin
  out := m;
  switch m.kind
  case KindToken, KindFloor:
    if role[i] = RoleJoining then
      -- Joining: forward, ask for a resynchronization
      out.resync_request := true;
    elsif m.master = pair_master[i] & m.epoch = pair_epoch[i] then
      if m.kind = KindToken then
        -- Member pass, first raising h to the counted value
        if raise[i] then
          held[i] := counted[i];
          raise[i] := false;
          undefine counted[i];
        endif;
        TokenPass(i, out, ask);
      else
        -- Floor TOKEN only lowers h, keeping units in force
        ShiftCut(i, m.shift);
        if raise[i] then
          raise[i] := false;
          undefine counted[i];
        endif;
      endif;
    endif;
    if tile_pending[i] then out.resync_request := true; endif;
    link[i] := out;

  case KindResync:
    if m.duplicate then
      link[i] := out;
    elsif role[i] = RoleMember & m.master = pair_master[i]
          & m.epoch = pair_epoch[i] then
      -- Duplicate mark (X4)
      out.duplicate := true;
      link[i] := out;
    else
      -- New epoch: hold it while the in-force count drains
      drain[i] := m;
    endif;

  else
    error "member: message kind not handled";
  endswitch;
end;

-- Act on a drained RESYNC (Member action)
procedure MemberAct(i : tile_t);
var
  out   : msg_t;
  lower : num_t;
begin
  out := drain[i];
  lower := LowFloor(i);
  if tile_pending[i] then
    floor[i] := floor_shadow[i];
    tile_pending[i] := false;
    undefine floor_shadow[i];
  endif;
  if role[i] = RoleJoining then
    held[i] := 0;
  else
    held[i] := Min(held[i], Max(lower, in_force[i]));
  endif;
  counted[i] := Max(floor[i], in_force[i]);
  out.floor_sum := out.floor_sum + counted[i];
  pair_master[i] := out.master;
  pair_epoch[i] := out.epoch;
  raise[i] := true;
  role[i] := RoleMember;
  cap[i] := held[i];
  ClearMsg(drain[i]);
  link[i] := out;
end;

-- ----------------------------------------------------------------------------
-- Master (Resynchronization, Token pass)
-- ----------------------------------------------------------------------------

-- After the first return once resets stop, every state is folded into one
procedure Finish();
begin
  undefine in_reset;
  undefine enabled;
  undefine is_master;
  undefine role;
  undefine phase;
  undefine held;
  undefine counted;
  undefine raise;
  undefine pair_master;
  undefine pair_epoch;
  undefine floor;
  undefine floor_shadow;
  undefine tile_pending;
  undefine in_force;
  undefine mf;
  undefine cap;
  undefine drain;
  undefine link;
  undefine epoch_count;
  undefine total;
  undefine total_shadow;
  undefine master_pending;
  undefine level;
  undefine token;
  undefine total_bound;
  undefine second_master_used;
  undefine unknown_sent;
  undefine disturbances;
  undefine scenario;
  undefine quiet_starts;
  finished := true;
end;

procedure MasterReceive(i : tile_t; m : msg_t);
var
  sum   : num_t;
  own   : num_t;
  s     : num_t;
begin
  if phase[i] = PhaseStopped then
    return;
  endif;

  if m.kind != KindUnknown & m.master != i then
    -- A message naming another master
    phase[i] := PhaseStopped;
    ClearMsg(token[i]);
    return;
  endif;

  switch m.kind
  case KindToken, KindFloor:
    if m.epoch = epoch_count[i] & phase[i] = PhaseTokenOut then
      if m.kind != token[i].kind then
        error "master: token of the epoch with the other kind";
      endif;
      if i = 0 & quiet then
        Finish();
        return;
      endif;
      if m.resync_request then
        phase[i] := PhaseDrain;
        CountStart();
        ClearMsg(token[i]);
      else
        token[i] := m;
        phase[i] := PhaseTokenHeld;
        if m.kind = KindToken then
          -- Level update once per rotation
          if m.shortfall then
            level[i] := Max(0, level[i] - LevelStep);
          elsif m.capped & m.pool > 0 then
            level[i] := Min(total, level[i] + LevelStep);
          endif;
        endif;
      endif;
    elsif m.epoch = epoch_count[i] & phase[i] = PhaseTokenHeld then
      error "master: second token of its epoch";
    endif;

  case KindResync:
    if m.epoch = epoch_count[i] & phase[i] = PhaseResyncOut then
      if m.duplicate then
        -- Epoch collided with one held on the ring
        phase[i] := PhaseDrain;
        CountStart();
      else
        -- Unmarked return: count itself and form the token
        own := Max(floor[i], in_force[i]);
        sum := m.floor_sum + own;
        NewMsg(token[i]);
        token[i].epoch := epoch_count[i];
        token[i].master := i;
        token[i].resync_request := false;
        token[i].shortfall := false;
        token[i].capped := false;
        if sum <= total then
          token[i].kind := KindToken;
          token[i].pool := total - sum;
          token[i].level := total - sum;
          level[i] := total - sum;
          held[i] := own;
          cap[i] := held[i];
        else
          -- Floor sum above the total: smallest shift that fits
          s := 0;
          while ShiftRight(sum, s) > total do s := s + 1; endwhile;
          token[i].kind := KindFloor;
          token[i].pool := 0;
          token[i].shift := s;
          ShiftCut(i, s);
        endif;
        phase[i] := PhaseTokenHeld;
        -- A lowered total holds once a floor sum fits it
        if i = 0 & sum <= total then total_bound := total; endif;
      endif;
    endif;

  else
    -- Unknown kind: dropped, fault recorded
  endswitch;
end;

-- ----------------------------------------------------------------------------
-- Rules
-- ----------------------------------------------------------------------------

ruleset i : tile_t; ask : units_t do

  -- Message taken from the upstream link (Message handling)
  rule "receive"
    !finished & !in_reset[i] & link[Upstream(i)].valid
    & (is_master[i] | !enabled[i] | (!drain[i].valid & !link[i].valid))
    & (ask = 0 | (enabled[i] & !is_master[i] & role[i] = RoleMember
                  & link[Upstream(i)].kind = KindToken
                  & link[Upstream(i)].master = pair_master[i]
                  & link[Upstream(i)].epoch = pair_epoch[i]))
  ==>
  var
    m : msg_t;
  begin
    m := link[Upstream(i)];
    ClearMsg(link[Upstream(i)]);
    if !enabled[i] then
      -- Disabled: drop
    elsif m.kind = KindUnknown & !is_master[i] then
      -- Unknown kind: drop, fault recorded
    elsif is_master[i] then
      MasterReceive(i, m);
    else
      MemberReceive(i, m, ask);
    endif;
  end;

  -- Master releases its token (Token pass)
  rule "master release"
    !finished & is_master[i] & enabled[i] & phase[i] = PhaseTokenHeld & !link[i].valid
    & (ask = 0 | token[i].kind = KindToken)
  ==>
  var
    t : msg_t;
  begin
    t := token[i];
    t.resync_request := false;
    t.shortfall := false;
    t.capped := false;
    if t.kind = KindToken then
      t.level := level[i];
      TokenPass(i, t, ask);
    else
      ShiftCut(i, t.shift);
    endif;
    link[i] := t;
    token[i] := t;
    undefine token[i].pool;
    undefine token[i].level;
    undefine token[i].shift;
    undefine token[i].resync_request;
    undefine token[i].shortfall;
    undefine token[i].capped;
    phase[i] := PhaseTokenOut;
  end;

end;

ruleset i : tile_t do

  -- Reset of one tile, which loses what it held (Reset and disable)
  rule "reset"
    !finished & !quiet & !in_reset[i] & Spare()
  ==>
  begin
    disturbances := disturbances + 1;
    MarkOlder(i);
    in_reset[i] := true;
    ClearTile(i);
    ClearMsg(link[i]);
    if is_master[i] then epoch_count[i] := 0; endif;
    in_force[i] := 0;
    AdoptAtOnce(i);
  end;

  -- Reset ends with EN clear (Reset and disable)
  rule "reset release"
    !finished & in_reset[i]
  ==>
  begin
    in_reset[i] := false;
  end;

  -- Software sets EN (Joining, Resynchronization)
  rule "enable"
    !finished & !in_reset[i] & !enabled[i] & FlushDone(i)
  ==>
  begin
    ForgetOlder(i);
    enabled[i] := true;
    if is_master[i] then
      phase[i] := PhaseDrain;
    else
      role[i] := RoleJoining;
    endif;
  end;

  -- Software clears EN (Reset and disable)
  rule "disable"
    !finished & !quiet & !in_reset[i] & enabled[i] & Spare()
  ==>
  begin
    disturbances := disturbances + 1;
    MarkOlder(i);
    ClearTile(i);
    if is_master[i] then epoch_count[i] := 0; endif;
    AdoptAtOnce(i);
  end;

  -- Drained RESYNC acted on and forwarded (Member action)
  rule "member act"
    !finished & !in_reset[i] & drain[i].valid & Drained(i)
  ==>
  begin
    MemberAct(i);
  end;

  -- Master sends its RESYNC after its own drain (Resynchronization)
  rule "master send resync"
    !finished & !in_reset[i] & is_master[i] & enabled[i] & phase[i] = PhaseDrain
    & Drained(i) & !link[i].valid
  ==>
  var
    lower : num_t;
  begin
    lower := LowFloor(i);
    if tile_pending[i] then
      floor[i] := floor_shadow[i];
      tile_pending[i] := false;
      undefine floor_shadow[i];
    endif;
    if i = 0 & master_pending then
      total := total_shadow;
      master_pending := false;
      undefine total_shadow;
      total_bound := Max(total_bound, total);
    endif;
    held[i] := Min(held[i], Max(lower, in_force[i]));
    cap[i] := held[i];
    epoch_count[i] := (epoch_count[i] + 1) % NumEpochs;
    NewMsg(link[i]);
    link[i].kind := KindResync;
    link[i].epoch := epoch_count[i];
    link[i].master := i;
    link[i].floor_sum := 0;
    link[i].duplicate := false;
    ClearMsg(token[i]);
    phase[i] := PhaseResyncOut;
  end;

  -- Timeout once the message has left (Resynchronization, Timing). With
  -- TIMEOUT at or above its bound, every message still on the ring by then
  -- waits for a tile in reset. Any other timeout is an early one and
  -- counts as a disturbance.
  rule "master timeout"
    !finished & !in_reset[i] & is_master[i] & enabled[i] & !link[i].valid
    & (phase[i] = PhaseResyncOut | phase[i] = PhaseTokenOut)
    & (RingStalled() | (scenario = ScenarioMain & Spare()))
  ==>
  begin
    if !RingStalled() then
      disturbances := disturbances + 1;
    endif;
    phase[i] := PhaseDrain;
    CountStart();
    ClearMsg(token[i]);
  end;

  -- A pending commit on the master starts a resynchronization
  -- (Resynchronization)
  rule "master commit start"
    !finished & !in_reset[i] & is_master[i] & enabled[i]
    & (tile_pending[i] | (i = 0 & master_pending))
    & (phase[i] = PhaseTokenOut | phase[i] = PhaseTokenHeld)
  ==>
  begin
    phase[i] := PhaseDrain;
    CountStart();
    ClearMsg(token[i]);
  end;

  -- Software clears EXCH_FAULT.MASTER (Faults)
  rule "clear master fault"
    !finished & phase[i] = PhaseStopped
  ==>
  begin
    phase[i] := PhaseDrain;
    CountStart();
  end;


  -- Unknown word on a link, once (Message handling)
  rule "unknown message"
    !finished & !quiet & scenario = ScenarioUnknown & !unknown_sent
    & !in_reset[i] & !link[i].valid
    & !drain[i].valid & Spare()
  ==>
  begin
    disturbances := disturbances + 1;
    NewMsg(link[i]);
    link[i].kind := KindUnknown;
    unknown_sent := true;
  end;

end;

-- Capping run with its allocation as one step (Cap and in-force count).
-- Its budget is the minimum feasible budget or the cap above it.
ruleset i : tile_t; v : units_t do
  rule "capping run"
    !finished & !in_reset[i] & v >= mf[i] & v <= Max(mf[i], CapOf(i)) & v != in_force[i]
    & (!quiet | v < in_force[i]) & (v = mf[i] | v = Max(mf[i], CapOf(i)))
  ==>
  begin
    in_force[i] := v;
  end;
end;

-- Minimum feasible budget rises above the floor, once (Cap and in-force
-- count)
ruleset i : tile_t; v : mf_t do
  rule "minimum feasible budget"
    !finished & !quiet & i = MfTile & !in_reset[i] & mf[i] = 0 & v = MaxMf
    & Spare()
  ==>
  begin
    disturbances := disturbances + 1;
    mf[i] := v;
  end;
end;

-- Floor commit (Configuration changes)
ruleset i : tile_t; f : floor_t do
  rule "floor commit"
    !finished & !quiet & (scenario = ScenarioMain | scenario = ScenarioFloorSum)
    & !in_reset[i] & !tile_pending[i] & f != floor[i]
    & Spare()
  ==>
  begin
    disturbances := disturbances + 1;
    if enabled[i] then
      floor_shadow[i] := f;
      tile_pending[i] := true;
    else
      floor[i] := f;
    endif;
  end;
end;

-- Total commit on the master (Configuration changes)
ruleset t : 1..MaxUnits do
  rule "total commit"
    !finished & !quiet & scenario = ScenarioMain
    & !in_reset[0] & !master_pending & t != total
    & Spare()
  ==>
  begin
    disturbances := disturbances + 1;
    if enabled[0] then
      total_shadow := t;
      master_pending := true;
    else
      total := t;
      total_bound := Max(total_bound, total);
    endif;
  end;
end;

-- Tile 1 made a second master while disabled, once (Faults)
rule "second master"
  !finished & !quiet & scenario = ScenarioTwoMasters & !second_master_used
  & !in_reset[1] & !enabled[1]
  & Spare()
==>
begin
  disturbances := disturbances + 1;
  is_master[1] := true;
  epoch_count[1] := 0;
  second_master_used := true;
end;

-- Software removes the second master, EN cleared, then MASTER (Faults)
rule "second master removed"
  !finished & is_master[1] & !in_reset[1]
==>
begin
  MarkOlder(1);
  ClearTile(1);
  AdoptAtOnce(1);
  is_master[1] := false;
  undefine epoch_count[1];
end;

-- Resets stop. From here on there is no disturbance, every tile is
-- enabled, and capping runs only lower the in-force count.
rule "resets stop"
  !finished & !quiet & !is_master[1]
  & forall j : tile_t do !in_reset[j] & enabled[j] endforall
==>
begin
  quiet := true;
  quiet_starts := 0;
end;

-- The check ends at the first TOKEN of the epoch that comes back
rule "finished"
  finished
==>
begin
  finished_toggle := !finished_toggle;
end;

-- ----------------------------------------------------------------------------
-- Start state: every tile out of reset with exchange disabled
-- ----------------------------------------------------------------------------

ruleset start : scenario_t do
startstate "scenario"
begin
  scenario := start;
  for i : tile_t do
    in_reset[i] := false;
    is_master[i] := (i = 0);
    ClearTile(i);
    ClearMsg(link[i]);
    floor_shadow[i] := 0;
    undefine floor_shadow[i];
    tile_pending[i] := false;
    in_force[i] := 0;
    mf[i] := 0;
    if i = 1 & start != ScenarioFloorSum then
      floor[i] := 0;
    else
      floor[i] := 1;
    endif;
    if i = 0 then epoch_count[i] := 0; else undefine epoch_count[i]; endif;
  endfor;
  total := MaxUnits;
  undefine total_shadow;
  master_pending := false;
  total_bound := MaxUnits;
  quiet := false;
  second_master_used := false;
  unknown_sent := false;
  disturbances := 0;
  quiet_starts := 0;
  finished := false;
  finished_toggle := false;
end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

function PoolSum() : num_t;
var
  s : num_t;
begin
  s := 0;
  for i : tile_t do
    if link[i].valid & link[i].kind = KindToken then
      s := s + link[i].pool;
    endif;
    if phase[i] = PhaseTokenHeld & token[i].kind = KindToken then
      s := s + token[i].pool;
    endif;
  endfor;
  return s;
end;

function HeldSum() : num_t;
var
  s : num_t;
begin
  s := 0;
  for i : tile_t do
    s := s + held[i];
  endfor;
  return s;
end;

function LiveTokens() : num_t;
var
  n : num_t;
begin
  n := 0;
  for i : tile_t do
    if link[i].valid & link[i].kind != KindUnknown & link[i].kind != KindResync
       & link[i].master = 0 & link[i].epoch = epoch_count[0] then
      n := n + 1;
    endif;
  endfor;
  if phase[0] = PhaseTokenHeld then n := n + 1; endif;
  return n;
end;

-- Conservation: held budgets plus every pool on the ring within T
invariant "conservation"
  finished | HeldSum() + PoolSum() <= total_bound;

invariant "one token of the current epoch"
  finished | LiveTokens() <= 1;

invariant "one message per member tile"
  finished
  | forall i : tile_t do
      drain[i].valid -> !link[i].valid
    endforall;

-- Bounded progress: once resets stop, the master starts at most MaxStarts
-- resynchronizations before a TOKEN of its epoch comes back. Every other
-- rule left in that phase moves a message on or lowers an in-force count,
-- so a run without a return would need endless starts, and a state in
-- which nothing moves is a deadlock.
invariant "token comes back"
  finished | quiet_starts <= MaxStarts;

-- ----------------------------------------------------------------------------
-- Cover points: the runs of the stated scenarios are reached
-- ----------------------------------------------------------------------------

cover "RESYNC marked as a duplicate"
  !finished
  & exists j : tile_t do
      link[j].valid & link[j].kind = KindResync & link[j].duplicate
    endexists;

cover "stale TOKEN of the epoch while its RESYNC is out"
  !finished & phase[0] = PhaseResyncOut
  & exists j : tile_t do
      link[j].valid & link[j].kind = KindToken & link[j].master = 0
      & link[j].epoch = epoch_count[0]
    endexists;

cover "master in reset while a neighbour is in reset"
  !finished & in_reset[0] & (in_reset[1] | in_reset[2]);

cover "floor TOKEN on the ring"
  !finished
  & exists j : tile_t do link[j].valid & link[j].kind = KindFloor endexists;

cover "master stopped by a second master"
  !finished & phase[0] = PhaseStopped;

cover "unknown word taken by an enabled tile"
  !finished & scenario = ScenarioUnknown & unknown_sent
  & forall j : tile_t do enabled[j] & !link[j].valid endforall;

cover "member drains with a floor commit pending"
  !finished
  & exists j : tile_t do drain[j].valid & tile_pending[j] endexists;

cover "minimum feasible budget above the held budget"
  !finished
  & exists j : tile_t do
      role[j] = RoleMember & mf[j] > held[j]
    endexists;

cover "total commit pending during a resynchronization"
  !finished & master_pending & phase[0] = PhaseResyncOut;

cover "token back after the resets stopped"
  finished;
