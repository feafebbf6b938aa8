-- agreement and bank commit, message level

const
  ModeCount: 3;

  -- rules the specification must state, each also checked undone by make model
  CheckCycle: true;
  SnapshotOnce: true;
  StoppedSwitchBank: true;
  RejoinFromDecision: true;

type
  tile_t: scalarset(3);
  att_t: 0 .. 1;
  mode_t: 0 .. ModeCount - 1;
  bank_t: 0 .. 1;
  dist_t: 0 .. 3;
  status_t: enum { Idle, Running, Stopped };
  phase_t: enum { Early, Late };

  -- which report copy the manager takes first
  report_outcome_t: enum { BothLost, FirstTaken, SecondTaken };

  -- decision copy at the branch instant, where only copy A is ever delayed
  -- because that is enough for an old copy to meet a new one
  copy_outcome_t: enum { Arrived, Lost, Delayed };
  copy_b_outcome_t: enum { ArrivedB, LostB };

  ctx_t: record
    slack: boolean;
    fault: boolean;
  end;

  decision_t: record
    mode: mode_t;
    ctx: ctx_t;
    old: boolean;
  end;

  tile_rec_t: record
    status: status_t;
    mode: mode_t;
    bank: bank_t;
    reported: boolean;
    branched: boolean;
    next_run: boolean;
    next_mode: mode_t;
    delayed: boolean;
    context: ctx_t;
  end;

  manager_t: record
    running: boolean;
    mode: mode_t;
    bank: bank_t;
    slack: boolean;
    current: decision_t;
    previous: decision_t;
  end;

  commit_t: record
    valid: boolean;
    dist: dist_t;
    bank: bank_t;
  end;

  active_t: record
    valid: boolean;
    bank: bank_t;
  end;

var
  tile: array [tile_t] of tile_rec_t;
  manager: manager_t;
  phase: phase_t;
  active: active_t;
  pending: boolean;
  target: bank_t;
  wire: commit_t;
  wire_prev: boolean;
  armed: commit_t;
  resets_left: 0 .. 1;

-- branch chains of the two banks
function chain(bank: bank_t; mode: mode_t; ctx: ctx_t): mode_t;
begin
  if bank = 0 then
    if ctx.fault then return 2; end;
    if mode != 2 & ctx.slack then return 1; end;
    return 0;
  else
    if mode = 2 then
      if ctx.slack then return 2; end;
      return 1;
    end;
    if ctx.fault then return 1; end;
    if mode = 0 & ctx.slack then return 2; end;
    return 0;
  end;
end;

function any_delayed(): boolean;
begin
  return exists t: tile_t do tile[t].delayed end;
end;

procedure clear_cycle(t: tile_t);
begin
  tile[t].reported := false;
  tile[t].branched := false;
  undefine tile[t].next_run;
  undefine tile[t].next_mode;
end;

-- noc reset leaves no bank active and nothing sent
procedure noc_reset();
begin
  for t: tile_t do
    tile[t].status := Idle;
    undefine tile[t].mode;
    undefine tile[t].bank;
    clear_cycle(t);
    tile[t].delayed := false;
    undefine tile[t].context;
  end;
  manager.running := false;
  undefine manager.mode;
  undefine manager.bank;
  manager.slack := false;
  undefine manager.current;
  undefine manager.previous;
  phase := Early;
  active.valid := false;
  undefine active.bank;
  pending := false;
  undefine target;
  wire.valid := false;
  undefine wire.dist;
  undefine wire.bank;
  wire_prev := false;
  armed.valid := false;
  undefine armed.dist;
  undefine armed.bank;
end;

startstate "power-on reset"
begin
  noc_reset();
  resets_left := 1;
end;

-- firmware and registers

ruleset bank: bank_t do
  rule "start network"
    !manager.running
  ==>
  begin
    for t: tile_t do
      tile[t].status := Running;
      tile[t].mode := 0;
      tile[t].bank := bank;
      if !RejoinFromDecision then
        tile[t].context.slack := false;
        tile[t].context.fault := false;
      end;
    end;
    manager.running := true;
    manager.mode := 0;
    manager.bank := bank;
    active.valid := true;
    active.bank := bank;
  end;
end;

ruleset dist: dist_t; bank: bank_t do
  rule "COMMIT_AT_CYCLE accepted"
    manager.running & dist >= 2 & !pending & bank != active.bank
  ==>
  begin
    pending := true;
    target := bank;
    wire.valid := true;
    wire.dist := dist;
    wire.bank := bank;
    wire_prev := false;
  end;
end;

-- equal latency, so every tile and the manager arm on the same tick
rule "commit reaches every tile"
  wire.valid
==>
begin
  assert wire.dist >= 1 "commit arrives after its cycle";
  assert !armed.valid "second commit armed";
  armed := wire;
  wire.valid := false;
  undefine wire.dist;
  undefine wire.bank;
  wire_prev := false;
end;

rule "ACTIVE_BANK changes"
  pending &
  manager.bank = target &
  forall t: tile_t do tile[t].bank = target end
==>
begin
  active.bank := target;
  pending := false;
  undefine target;
end;

rule "noc reset"
  resets_left > 0 & manager.running
==>
begin
  noc_reset();
  resets_left := resets_left - 1;
end;

-- tiles

ruleset t: tile_t do
  -- levels at the two report instants are free, so an event may change
  -- anywhere, including between the two copies
  ruleset first_level: boolean; second_level: boolean; outcome: report_outcome_t do
    rule "report instants"
      tile[t].status = Running & phase = Early & !tile[t].reported
    ==>
    var
      level: boolean;
    begin
      tile[t].reported := true;
      if outcome != BothLost then
        if SnapshotOnce | outcome = FirstTaken then
          level := first_level;
        else
          level := second_level;
        end;
        assert level = first_level "report copy not the level at the cut-off";
        manager.slack := manager.slack | level;
      end;
    end;
  end;

  ruleset copy_a: copy_outcome_t; copy_b: copy_b_outcome_t; old_a: boolean do
    rule "branch instant"
      phase = Late &
      tile[t].status != Idle &
      !tile[t].branched &
      (old_a -> tile[t].delayed) &
      !(wire.valid & wire_prev)
    ==>
    var
      heard: 0 .. 4;
      conflict: boolean;
      valid: boolean;
      staged: decision_t;
      copy: decision_t;
    begin
      -- staging of new copies and of late copies from the previous cycle
      heard := 0;
      conflict := false;
      undefine staged;
      for a: att_t do
        for old: boolean do
          if (old & a = 0 & old_a) |
             (!old & ((a = 0 & copy_a = Arrived) | (a = 1 & copy_b = ArrivedB))) then
            if old then
              copy := manager.previous;
            else
              copy := manager.current;
            end;
            if CheckCycle & copy.old then
              cover "copy of an earlier cycle dropped" true;
            else
              if heard > 0 & staged != copy then
                conflict := true;
              end;
              heard := heard + 1;
              staged := copy;
            end;
          end;
        end;
      end;
      tile[t].delayed := copy_a = Delayed;

      tile[t].branched := true;
      valid := heard > 0 & !conflict;

      -- every TX instant of the cycle lies before the branch instant
      if tile[t].status = Running then
        for u: tile_t do
          if tile[u].status = Running then
            assert tile[u].mode = tile[t].mode & tile[u].bank = tile[t].bank "message sent under mixed modes";
          end;
        end;
      end;

      if !RejoinFromDecision then
        -- the tile follows its own chain with the last context it heard and
        -- only withholds TT
        if valid then
          tile[t].context := staged.ctx;
        end;
        tile[t].next_mode := chain(tile[t].bank, tile[t].mode, tile[t].context);
        tile[t].next_run := valid & staged.mode = tile[t].mode;
      elsif tile[t].status = Running then
        if !valid then
          cover "running tile stops" true;
          tile[t].next_run := false;
        elsif staged.mode != tile[t].mode then
          tile[t].next_run := false;
        else
          tile[t].next_run := true;
          tile[t].next_mode := chain(tile[t].bank, tile[t].mode, staged.ctx);
          if armed.valid & armed.dist = 1 & tile[t].next_mode != tile[t].mode then
            cover "commit meets a mode switch" true;
          end;
        end;
      else
        if valid then
          tile[t].next_run := true;
          tile[t].next_mode := chain(tile[t].bank, staged.mode, staged.ctx);
          if armed.valid & armed.dist = 1 then
            cover "stopped tile rejoins across a bank switch" true;
          end;
        else
          tile[t].next_run := false;
        end;
      end;

      -- rejoin bound of one boundary
      if valid & !staged.old then
        assert tile[t].next_run "tile heard the decision but does not run in the next cycle";
      end;
    end;
  end;
end;

-- manager

ruleset fault: boolean do
  rule "first decision slot"
    manager.running &
    phase = Early &
    forall t: tile_t do tile[t].status != Running | tile[t].reported end
  ==>
  begin
    if any_delayed() then
      manager.previous := manager.current;
      manager.previous.old := true;
    else
      undefine manager.previous;
    end;
    manager.current.mode := manager.mode;
    manager.current.ctx.slack := manager.slack;
    manager.current.ctx.fault := fault;
    manager.current.old := false;
    manager.slack := false;
    phase := Late;
  end;
end;

-- cycle boundary
rule "boundary"
  manager.running &
  phase = Late &
  !(wire.valid & wire_prev) &
  forall t: tile_t do tile[t].branched end
==>
var
  bank_change: boolean;
begin
  bank_change := armed.valid & armed.dist = 1;

  manager.mode := chain(manager.bank, manager.mode, manager.current.ctx);
  if bank_change then
    manager.bank := armed.bank;
  end;
  if !any_delayed() then
    undefine manager.current;
  end;
  undefine manager.previous;

  for t: tile_t do
    if tile[t].next_run then
      tile[t].status := Running;
      tile[t].mode := tile[t].next_mode;
    else
      tile[t].status := Stopped;
      if RejoinFromDecision then
        undefine tile[t].mode;
      else
        tile[t].mode := tile[t].next_mode;
      end;
    end;
    if bank_change & (StoppedSwitchBank | tile[t].status = Running) then
      tile[t].bank := armed.bank;
    end;
    clear_cycle(t);
  end;

  if bank_change then
    armed.valid := false;
    undefine armed.dist;
    undefine armed.bank;
  elsif armed.valid then
    armed.dist := armed.dist - 1;
  end;

  if wire.valid then
    wire.dist := wire.dist - 1;
    wire_prev := true;
  end;

  phase := Early;
end;

-- properties

invariant "running tiles agree with the manager on mode and bank"
  forall t: tile_t do
    tile[t].status = Running -> (tile[t].mode = manager.mode & tile[t].bank = manager.bank)
  end;

invariant "no two sending tiles in different modes or banks"
  forall t: tile_t do forall u: tile_t do
    (tile[t].status = Running & tile[u].status = Running) ->
      (tile[t].mode = tile[u].mode & tile[t].bank = tile[u].bank)
  end end;

invariant "nothing sent while the network is down"
  !manager.running -> forall t: tile_t do tile[t].status = Idle end;

-- a reset is spent before the goal counts, so no path reaches it through one
liveness "every tile can run again with no commit pending"
  resets_left = 0 &
  manager.running &
  !pending &
  forall t: tile_t do tile[t].status = Running end;

cover "network restarted after a reset"
  resets_left = 0 & manager.running;

cover "all three tiles stopped"
  forall t: tile_t do tile[t].status = Stopped end;
