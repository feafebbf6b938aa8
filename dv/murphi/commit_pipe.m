-- boundary pipeline of the scheduler, one clock rule per NoC cycle

-- Decision copies and the commit are latched by the clock rule and seen one
-- tick later, because the pipeline has no bypass.

const
  CycleTicks: 8;
  DecisionTick: 1;
  CtlLatency: 2;
  EntryTicks: 1;
  RootTicks: 1;
  HeaderTicks: 1;

  -- rules the specification must state, each also checked undone by make model
  MinCommitDistance: 2;
  ProtectPendingBank: true;
  RejoinMargin: true;

type
  tile_t: 0 .. 2;
  mode_t: 0 .. 2;
  bank_t: 0 .. 1;
  tick_t: 0 .. CycleTicks - 1;
  dist_t: 0 .. 3;
  count_t: 0 .. 4;
  status_t: enum { Running, Stopped };

  -- one tile's boundary pipeline
  stage_t: enum { Idle, Locate, Wait, Walk, Fetch, Done, Out };

  ctx_t: record
    slack: boolean;
    fault: boolean;
  end;

  roots_t: record
    bank: bank_t;
    mode: mode_t;
    version: boolean;
  end;

  tile_rec_t: record
    status: status_t;
    mode: mode_t;
    bank: bank_t;
    arriving: boolean;
    heard: boolean;
    stage: stage_t;
    left: count_t;
    next_mode: mode_t;
    roots: roots_t;
  end;

  commit_t: record
    valid: boolean;
    dist: dist_t;
    bank: bank_t;
  end;

var
  tick: tick_t;
  tile: array [tile_t] of tile_rec_t;
  net_mode: mode_t;
  net_bank: bank_t;
  ctx: ctx_t;
  version: array [bank_t] of boolean;
  active: bank_t;
  pending: boolean;
  target: bank_t;
  wire: commit_t;
  wire_left: 0 .. CtlLatency;
  armed: commit_t;

-- branch chains, with the entries walked for a context
function entries(bank: bank_t; mode: mode_t): count_t;
begin
  if (bank = 0 & mode = 2) | (bank = 1 & mode = 1) then
    return 1;
  end;
  return 2;
end;

function first_hit(bank: bank_t; mode: mode_t; c: ctx_t): boolean;
begin
  if bank = 0 then
    if mode = 0 then return c.slack; end;
    if mode = 1 then return c.fault; end;
    return true;
  else
    if mode = 0 then return c.fault; end;
    if mode = 1 then return true; end;
    return c.slack;
  end;
end;

function walked(bank: bank_t; mode: mode_t; c: ctx_t): count_t;
begin
  if first_hit(bank, mode, c) then
    return 1;
  end;
  return entries(bank, mode);
end;

function chain(bank: bank_t; mode: mode_t; c: ctx_t): mode_t;
begin
  if bank = 0 then
    if mode = 0 then
      if c.slack then return 1; end;
      return 0;
    end;
    if mode = 1 then
      if c.fault then return 2; end;
      return 0;
    end;
    return 0;
  else
    if mode = 0 then
      if c.fault then return 2; end;
      return 1;
    end;
    if mode = 1 then return 0; end;
    if c.slack then return 2; end;
    return 0;
  end;
end;

-- room left after the branch instant for the walk, the roots read and the
-- header read of a rejoining tile
function margin(bank: bank_t; mode: mode_t): count_t;
begin
  if RejoinMargin then
    return entries(bank, mode) * EntryTicks + RootTicks + HeaderTicks;
  end;
  return entries(bank, mode) * EntryTicks + RootTicks;
end;

function branch_instant(t: tile_t; bank: bank_t; mode: mode_t): tick_t;
begin
  return CycleTicks - margin(bank, mode) - ((t + bank + mode) % 2);
end;

-- bank the roots prefetch reads for the next cycle
function next_bank(t: tile_t): bank_t;
begin
  if armed.valid & armed.dist = 1 then
    return armed.bank;
  end;
  return tile[t].bank;
end;

procedure clear_pipe(t: tile_t);
begin
  tile[t].arriving := false;
  tile[t].heard := false;
  tile[t].stage := Idle;
  tile[t].left := 0;
  undefine tile[t].next_mode;
  undefine tile[t].roots;
end;

procedure start_walk(t: tile_t);
begin
  tile[t].next_mode := chain(tile[t].bank, net_mode, ctx);
  tile[t].left := walked(tile[t].bank, net_mode, ctx) * EntryTicks;
  tile[t].stage := Walk;
end;

startstate "network running in bank 0"
begin
  tick := 0;
  for t: tile_t do
    tile[t].status := Running;
    tile[t].mode := 0;
    tile[t].bank := 0;
    clear_pipe(t);
  end;
  net_mode := 0;
  net_bank := 0;
  undefine ctx;
  for b: bank_t do
    version[b] := false;
  end;
  active := 0;
  pending := false;
  undefine target;
  wire.valid := false;
  undefine wire.dist;
  undefine wire.bank;
  wire_left := 0;
  armed.valid := false;
  undefine armed.dist;
  undefine armed.bank;
end;

-- environment inside a tick

ruleset t: tile_t do
  rule "decision copy reaches the tile"
    tick > DecisionTick &
    !tile[t].heard &
    !tile[t].arriving &
    tile[t].stage = Idle &
    (tile[t].status = Stopped | tick < branch_instant(t, tile[t].bank, tile[t].mode))
  ==>
  begin
    tile[t].arriving := true;
  end;
end;

ruleset dist: dist_t; bank: bank_t do
  rule "COMMIT_AT_CYCLE accepted"
    dist >= MinCommitDistance & !pending & bank != active
  ==>
  begin
    pending := true;
    target := bank;
    wire.valid := true;
    wire.dist := dist;
    wire.bank := bank;
    wire_left := CtlLatency;
  end;
end;

ruleset bank: bank_t do
  rule "APB writes a bank header"
    bank != active & (!ProtectPendingBank | !pending)
  ==>
  begin
    for t: tile_t do
      assert tile[t].bank != bank "APB writes the bank a tile runs";
    end;
    assert !(armed.valid & armed.bank = bank) "APB writes the bank armed for the next boundary";
    version[bank] := !version[bank];
  end;
end;

rule "ACTIVE_BANK changes"
  pending & net_bank = target & forall t: tile_t do tile[t].bank = target end
==>
begin
  active := target;
  pending := false;
  undefine target;
end;

-- one NoC cycle

ruleset slack: boolean; fault: boolean do
  rule "clock"
    tick = DecisionTick | (!slack & !fault)
  ==>
  var
    instant: tick_t;
    bank_change: boolean;
  begin
    -- first decision slot
    if tick = DecisionTick then
      ctx.slack := slack;
      ctx.fault := fault;
    end;

    for t: tile_t do
      alias tl: tile[t] do
        -- branch instant evaluation
        if tl.status = Running then
          instant := branch_instant(t, tl.bank, tl.mode);
          if tick = instant then
            if tl.heard then
              start_walk(t);
            else
              cover "running tile stops" true;
              tl.stage := Out;
            end;
          end;
        else
          if tl.stage = Idle & tl.heard then
            tl.stage := Locate;
            tl.left := HeaderTicks;
          end;
        end;

        -- stopped tile reads the decision's mode header, then waits for
        -- that mode's branch instant
        if tl.stage = Locate then
          tl.left := tl.left - 1;
          if tl.left = 0 then
            instant := branch_instant(t, tl.bank, net_mode);
            if tick + 1 - HeaderTicks > instant then
              cover "late copy dropped by a stopped tile" true;
              tl.stage := Out;
            else
              tl.stage := Wait;
            end;
          end;
        elsif tl.stage = Wait then
          if tick >= branch_instant(t, tl.bank, net_mode) then
            start_walk(t);
          end;
        end;

        -- branch chain walk, then roots prefetch of the next mode
        if tl.stage = Walk then
          tl.left := tl.left - 1;
          if tl.left = 0 then
            tl.stage := Fetch;
            tl.left := RootTicks;
          end;
        elsif tl.stage = Fetch then
          tl.left := tl.left - 1;
          if tl.left = 0 then
            tl.roots.bank := next_bank(t);
            tl.roots.mode := tl.next_mode;
            tl.roots.version := version[next_bank(t)];
            tl.stage := Done;
          end;
        end;

        -- staging register
        if tl.arriving then
          tl.arriving := false;
          tl.heard := true;
        end;
      end;
    end;

    -- commit distribution, equal latency to every tile
    if wire.valid then
      wire_left := wire_left - 1;
      if wire_left = 0 then
        assert wire.dist >= 1 "commit arrives after its cycle";
        assert !armed.valid "second commit armed";
        armed := wire;
        wire.valid := false;
        undefine wire.dist;
        undefine wire.bank;
      end;
    end;

    if tick < CycleTicks - 1 then
      tick := tick + 1;
    else
      -- boundary update of mode and bank
      bank_change := armed.valid & armed.dist = 1;
      for t: tile_t do
        alias tl: tile[t] do
          assert tl.stage != Walk & tl.stage != Fetch & tl.stage != Locate "branch pipeline overran the boundary";
          if tl.status = Stopped & tl.stage = Wait then
            assert false "stopped tile missed its rejoin";
          end;
          if bank_change then
            tl.bank := armed.bank;
          end;
          if tl.stage = Done then
            assert tl.roots.bank = tl.bank & tl.roots.mode = tl.next_mode "roots fetched for another bank or mode";
            assert tl.roots.version = version[tl.bank] "roots fetched before the header changed";
            if tl.status = Stopped then
              cover "stopped tile rejoins" true;
              if bank_change then
                cover "stopped tile rejoins across a bank switch" true;
              end;
            end;
            if bank_change & tl.status = Running & tl.next_mode != tl.mode then
              cover "commit meets a mode switch" true;
            end;
            tl.status := Running;
            tl.mode := tl.next_mode;
          else
            tl.status := Stopped;
            undefine tl.mode;
          end;
          clear_pipe(t);
        end;
      end;

      net_mode := chain(net_bank, net_mode, ctx);
      if bank_change then
        net_bank := armed.bank;
        armed.valid := false;
        undefine armed.dist;
        undefine armed.bank;
      elsif armed.valid then
        armed.dist := armed.dist - 1;
      end;
      if wire.valid then
        wire.dist := wire.dist - 1;
      end;
      undefine ctx;
      tick := 0;
    end;
  end;
end;

-- properties

invariant "running tiles agree with the network on mode and bank"
  forall t: tile_t do
    tile[t].status = Running -> (tile[t].mode = net_mode & tile[t].bank = net_bank)
  end;

invariant "every tile follows the bank"
  forall t: tile_t do tile[t].bank = net_bank end;

liveness "every tile can run again with no commit pending"
  !pending & forall t: tile_t do tile[t].status = Running end;

cover "commit armed before its last cycle"
  armed.valid & armed.dist = 2;
