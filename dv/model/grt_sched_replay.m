-- Scheduler load replay model

const
  -- Deliberate fault of the copy that must fail (0 is the real model)
  Fault: 0;

  NumOps: 4;
  NumSources: 2;
  NumSlots: 6;
  NumFills: 2;
  DelayStages: 3;
  LoadBroadcastStage: 3;
  StatusStage: 4;
  MaskStage: 5;
  MemEntries: 2;
  AluEntries: 2;
  QueueWrites: 2;
  MaxGroup: 3;
  Recoveries: 2;
  NumShapes: 4;
  AluBus: 0;
  LoadBus: 1;

type
  op_t: 0..NumOps - 1;
  op_or_none_t: 0..NumOps;
  count_t: 0..NumOps;
  source_index_t: 0..NumSources - 1;
  slot_t: 0..NumSlots - 1;
  fill_t: 0..NumFills - 1;
  stage_t: 1..MaskStage;
  delay_t: 1..DelayStages;
  bus_t: AluBus..LoadBus;
  group_t: 0..MaxGroup;
  shape_t: 0..NumShapes - 1;
  budget_t: 0..Recoveries;
  class_t: enum { Load, Alu, Branch };
  status_t: enum { NoStatus, Hit, MissFill0, MissFill1, Retry };
  location_t: enum { NotPresented, Buffered, Queued, Freed };

  -- Bit j names the load selected j cycles ago on the port
  vector_t: array [slot_t] of boolean;

  program_op_t: record
    class: class_t;
    producer: array [source_index_t] of op_or_none_t;
  end;

  source_t: record
    ready: boolean;
    vector: vector_t;
  end;

  entry_t: record
    location: location_t;
    source: array [source_index_t] of source_t;
    issued: boolean;
    fill_wait: boolean;
    fill: fill_t;
  end;

  load_stage_t: record
    valid: boolean;
    op: op_t;
    vector: vector_t;
    genuine: boolean;
    status: status_t;
    filled: boolean;
  end;

  alu_stage_t: record
    valid: boolean;
    op: op_t;
    vector: vector_t;
    genuine: boolean;
  end;

  broadcast_t: record
    valid: boolean;
    op: op_t;
    vector: vector_t;
  end;

  delay_line_t: array [bus_t] of array [delay_t] of broadcast_t;

var
  shape: shape_t;
  program: array [op_t] of program_op_t;
  entry: array [op_t] of entry_t;
  load_pipe: array [stage_t] of load_stage_t;
  alu_stage: alu_stage_t;
  delay_line: delay_line_t;
  rename_ready: array [op_t] of boolean;
  fill_pending: array [fill_t] of boolean;
  next_op: op_or_none_t;
  budget: budget_t;

  -- Checker state, not part of the design
  completed: array [op_t] of boolean;
  result_real: array [op_t] of boolean;

  -- Derived from the state above after every cycle, to keep the rule guards cheap
  quiet: boolean;
  status_due: boolean;
  branch_resolves: boolean;
  done_prefix: count_t;
  done_prefix_hit: count_t;

  -- Memory inputs of the coming cycle, chosen in a step of their own to keep the rule count low
  memory_chosen: boolean;
  chosen_status: status_t;
  chosen_fill: array [fill_t] of boolean;

-- Vector helpers

function Empty(vector: vector_t): boolean;
begin
  return forall slot: slot_t do !vector[slot] end;
end;

procedure ClearVector(var vector: vector_t);
begin
  for slot: slot_t do
    vector[slot] := false;
  end;
end;

procedure Merge(var vector: vector_t; other: vector_t);
begin
  for slot: slot_t do
    vector[slot] := vector[slot] | other[slot];
  end;
end;

-- A bit still set in its mask cycle would name the next load of the slot.
procedure Rotate(var vector: vector_t);
var
  oldest: boolean;
begin
  oldest := vector[MaskStage];
  assert !oldest "vector bit held past its mask cycle";
  for slot := NumSlots - 1 to 1 by -1 do
    vector[slot] := vector[slot - 1];
  end;
  vector[0] := oldest;
end;

-- Programs

procedure SetOp(u: op_t; class: class_t; first: op_or_none_t; second: op_or_none_t);
begin
  program[u].class := class;
  program[u].producer[0] := first;
  program[u].producer[1] := second;
end;

procedure LoadProgram(choice: shape_t);
begin
  switch choice
  case 0:
    -- Load chain through an ALU op
    SetOp(0, Load, NumOps, NumOps);
    SetOp(1, Alu, 0, NumOps);
    SetOp(2, Load, 1, NumOps);
    SetOp(3, Alu, 2, 1);
  case 1:
    -- Two loads, a branch in the shadow of the first
    SetOp(0, Load, NumOps, NumOps);
    SetOp(1, Load, NumOps, NumOps);
    SetOp(2, Branch, 0, NumOps);
    SetOp(3, Alu, 1, 0);
  case 2:
    -- An older result read again after a flush
    SetOp(0, Alu, NumOps, NumOps);
    SetOp(1, Load, 0, NumOps);
    SetOp(2, Alu, 1, NumOps);
    SetOp(3, Alu, 0, NumOps);
  case 3:
    -- Pointer chase, a load selected in the shadow of its address load
    SetOp(0, Load, NumOps, NumOps);
    SetOp(1, Load, 0, NumOps);
    SetOp(2, Alu, 1, NumOps);
    SetOp(3, Branch, 1, 0);
  end;
end;

procedure FreeEntry(u: op_t; location: location_t);
begin
  undefine entry[u];
  entry[u].location := location;
end;

procedure Reset(choice: shape_t);
begin
  shape := choice;
  LoadProgram(choice);
  for u: op_t do
    FreeEntry(u, NotPresented);
    rename_ready[u] := false;
    completed[u] := false;
    result_real[u] := false;
  end;
  for stage: stage_t do
    undefine load_pipe[stage];
    load_pipe[stage].valid := false;
  end;
  undefine alu_stage;
  alu_stage.valid := false;
  for bus: bus_t do
    for delay: delay_t do
      undefine delay_line[bus][delay];
      delay_line[bus][delay].valid := false;
    end;
  end;
  for fill: fill_t do
    fill_pending[fill] := false;
  end;
  next_op := 0;
  budget := Recoveries;
  memory_chosen := false;
  undefine chosen_status;
  undefine chosen_fill;
end;

-- What the environment may do in a cycle

function Cancel(): boolean;
begin
  return load_pipe[MaskStage].valid & load_pipe[MaskStage].status != Hit;
end;

function Survives(valid: boolean; vector: vector_t): boolean;
begin
  return valid & !(Cancel() & vector[MaskStage]);
end;

function StatusDue(): boolean;
begin
  return Survives(load_pipe[StatusStage].valid, load_pipe[StatusStage].vector);
end;

function AluWriteback(): boolean;
begin
  return Survives(alu_stage.valid, alu_stage.vector);
end;

function MissFill(status: status_t): fill_t;
begin
  if status = MissFill0 then return 0; else return 1; end;
end;

function IsMiss(status: status_t): boolean;
begin
  return status = MissFill0 | status = MissFill1;
end;

function DoneNow(u: op_t; hit: boolean): boolean;
begin
  return completed[u]
    | (AluWriteback() & alu_stage.op = u)
    | (hit & StatusDue() & load_pipe[StatusStage].op = u);
end;

function MemoryLegal(status: status_t; fill0: boolean; fill1: boolean): boolean;
begin
  return status_due = (status != NoStatus)
    & (!fill0 | fill_pending[0] | status = MissFill0)
    & (!fill1 | fill_pending[1] | status = MissFill1);
end;

function ClockLegal(group: group_t; redirect: boolean; flush: op_or_none_t): boolean;
begin
  return next_op + group <= NumOps
    & (!redirect | (budget > 0 & branch_resolves))
    & (flush = NumOps
       | (budget > 0 & (chosen_status = Hit -> flush < done_prefix_hit)
          & (chosen_status != Hit -> flush < done_prefix)));
end;

function Quiet(): boolean;
begin
  return next_op = NumOps
    & (forall u: op_t do completed[u] end)
    & (forall stage: stage_t do !load_pipe[stage].valid end)
    & !alu_stage.valid
    & (forall bus: bus_t do forall delay: delay_t do !delay_line[bus][delay].valid end end)
    & (forall fill: fill_t do !fill_pending[fill] end);
end;

procedure Derive();
var
  prefix: boolean;
  prefix_hit: boolean;
begin
  quiet := Quiet();
  status_due := StatusDue();
  branch_resolves := AluWriteback() & program[alu_stage.op].class = Branch;
  done_prefix := 0;
  done_prefix_hit := 0;
  prefix := true;
  prefix_hit := true;
  for u: op_t do
    prefix := prefix & DoneNow(u, false);
    prefix_hit := prefix_hit & DoneNow(u, true);
    if prefix then done_prefix := done_prefix + 1; end;
    if prefix_hit then done_prefix_hit := done_prefix_hit + 1; end;
  end;
end;

-- One clock cycle

procedure Cycle(group: group_t; status: status_t; fill0: boolean; fill1: boolean;
                redirect: boolean; flush: op_or_none_t);
var
  cancel: boolean;
  confirm: boolean;
  arrival_line: delay_line_t;
  unmasked_line: delay_line_t;
  bus: array [bus_t] of broadcast_t;
  wakeup: array [op_t] of boolean;
  fills: array [fill_t] of boolean;
  alu_pick: op_or_none_t;
  load_pick: op_or_none_t;
  pick_vector: vector_t;
  pick_real: boolean;
  new_load: load_stage_t;
  new_alu: alu_stage_t;
  arrival: array [op_t] of entry_t;
  mem_count: count_t;
  alu_count: count_t;
  mem_writes: count_t;
  alu_writes: count_t;
  writing: boolean;
  squash_from: op_or_none_t;
  p: op_or_none_t;
  u: op_or_none_t;
  matched: boolean;
begin
  -- Take the masks registered from the last status
  cancel := Cancel();
  confirm := load_pipe[MaskStage].valid & load_pipe[MaskStage].status = Hit;

  -- Count registered occupancy for the queue writes
  mem_count := 0;
  alu_count := 0;
  for v: op_t do
    if entry[v].location = Queued then
      if program[v].class = Load then mem_count := mem_count + 1;
      else alu_count := alu_count + 1; end;
    end;
  end;

  -- Keep the unmasked delay line for the faulty arrival match
  unmasked_line := delay_line;
  arrival_line := delay_line;

  -- Apply the masks to buffered and queued sources
  for v: op_t do
    if entry[v].location = Queued | entry[v].location = Buffered then
      for i: source_index_t do
        if entry[v].source[i].ready then
          if entry[v].source[i].vector[MaskStage] then
            if cancel & !(Fault = 2 & entry[v].location = Buffered) then
              cover "cancel takes ready from a buffered source" entry[v].location = Buffered;
              cover "cancel returns an issued entry" entry[v].issued;
              entry[v].source[i].ready := false;
              undefine entry[v].source[i].vector;
              if entry[v].issued then
                entry[v].issued := false;
              end;
            elsif confirm | cancel then
              entry[v].source[i].vector[MaskStage] := false;
            end;
          end;
        end;
      end;
    end;
  end;

  -- Apply the masks to load slots, the issue register and the delay line
  for stage: stage_t do
    if load_pipe[stage].valid & load_pipe[stage].vector[MaskStage] then
      if cancel then
        cover "cancel drops a load from its slot" true;
        undefine load_pipe[stage];
        load_pipe[stage].valid := false;
      elsif confirm then
        load_pipe[stage].vector[MaskStage] := false;
      end;
    end;
  end;
  if alu_stage.valid & alu_stage.vector[MaskStage] then
    if cancel then
      undefine alu_stage;
      alu_stage.valid := false;
    elsif confirm then
      alu_stage.vector[MaskStage] := false;
    end;
  end;
  for b: bus_t do
    for d: delay_t do
      if delay_line[b][d].valid & delay_line[b][d].vector[MaskStage] then
        if cancel then
          undefine delay_line[b][d];
          delay_line[b][d].valid := false;
        elsif confirm then
          delay_line[b][d].vector[MaskStage] := false;
        end;
      end;
      if arrival_line[b][d].valid & confirm then
        arrival_line[b][d].vector[MaskStage] := false;
      end;
    end;
  end;
  if Fault != 1 then
    arrival_line := delay_line;
  end;

  -- Write back the ALU op selected last cycle
  if alu_stage.valid then
    cover "ALU op completes after a confirm" confirm & alu_stage.op = load_pipe[MaskStage].op + 1;
    assert !completed[alu_stage.op] "micro-op completed twice";
    assert alu_stage.genuine "completed micro-op consumed a cancelled value";
    completed[alu_stage.op] := true;
    result_real[alu_stage.op] := true;
  end;

  -- Take the load status
  if load_pipe[StatusStage].valid then
    load_pipe[StatusStage].status := status;
    load_pipe[StatusStage].filled := false;
    if status = Hit then
      assert !completed[load_pipe[StatusStage].op] "micro-op completed twice";
      assert load_pipe[StatusStage].genuine "completed micro-op consumed a cancelled value";
      completed[load_pipe[StatusStage].op] := true;
      result_real[load_pipe[StatusStage].op] := true;
    elsif IsMiss(status) then
      cover "two loads wait for one fill" fill_pending[MissFill(status)];
      cover "fill in the status cycle" (status = MissFill0 & fill0) | (status = MissFill1 & fill1);
      fill_pending[MissFill(status)] := true;
    end;
  end;

  -- Deliver fills
  fills[0] := fill0;
  fills[1] := fill1;
  for f: fill_t do
    if fills[f] then
      fill_pending[f] := false;
      for v: op_t do
        if entry[v].location = Queued & program[v].class = Load then
          if entry[v].fill_wait & entry[v].fill = f then
            cover "fill wakes a waiting load" true;
            entry[v].fill_wait := false;
            undefine entry[v].fill;
          end;
        end;
      end;
      for stage := StatusStage to MaskStage do
        if load_pipe[stage].valid & IsMiss(load_pipe[stage].status) then
          if MissFill(load_pipe[stage].status) = f then
            load_pipe[stage].filled := true;
          end;
        end;
      end;
    end;
  end;

  -- Select the oldest ready entry of each queue
  alu_pick := NumOps;
  load_pick := NumOps;
  for v: op_t do
    if entry[v].location = Queued & !entry[v].issued
       & (forall i: source_index_t do entry[v].source[i].ready end) then
      if program[v].class = Load then
        if load_pick = NumOps & !entry[v].fill_wait then
          load_pick := v;
        end;
      elsif alu_pick = NumOps then
        alu_pick := v;
      end;
    end;
  end;

  -- Issue the ALU pick and broadcast it at once
  undefine new_alu;
  new_alu.valid := false;
  undefine bus[AluBus];
  bus[AluBus].valid := false;
  if alu_pick != NumOps then
    ClearVector(pick_vector);
    pick_real := true;
    for i: source_index_t do
      Merge(pick_vector, entry[alu_pick].source[i].vector);
      p := program[alu_pick].producer[i];
      if p != NumOps then
        pick_real := pick_real & result_real[p];
      end;
    end;
    new_alu.valid := true;
    new_alu.op := alu_pick;
    new_alu.vector := pick_vector;
    new_alu.genuine := pick_real;
    if program[alu_pick].class = Alu then
      bus[AluBus].valid := true;
      bus[AluBus].op := alu_pick;
      bus[AluBus].vector := pick_vector;
    end;
    entry[alu_pick].issued := true;
  end;

  -- Issue the load pick into slot 0
  undefine new_load;
  new_load.valid := false;
  if load_pick != NumOps then
    ClearVector(pick_vector);
    pick_real := true;
    for i: source_index_t do
      Merge(pick_vector, entry[load_pick].source[i].vector);
      p := program[load_pick].producer[i];
      if p != NumOps then
        pick_real := pick_real & result_real[p];
      end;
    end;
    new_load.valid := true;
    new_load.op := load_pick;
    new_load.vector := pick_vector;
    new_load.genuine := pick_real;
    undefine new_load.status;
    undefine new_load.filled;
    entry[load_pick].issued := true;
  end;

  -- Broadcast the load selected three cycles ago with its own bit
  undefine bus[LoadBus];
  bus[LoadBus].valid := false;
  if load_pipe[LoadBroadcastStage].valid then
    bus[LoadBus].valid := true;
    bus[LoadBus].op := load_pipe[LoadBroadcastStage].op;
    bus[LoadBus].vector := load_pipe[LoadBroadcastStage].vector;
    bus[LoadBus].vector[LoadBroadcastStage] := true;
  end;

  -- Send the confirmed wakeups leaving the delay line
  for v: op_t do
    wakeup[v] := false;
  end;
  for b: bus_t do
    if delay_line[b][DelayStages].valid then
      p := delay_line[b][DelayStages].op;
      assert Empty(delay_line[b][DelayStages].vector) "wakeup sent with an unresolved bit";
      assert result_real[p] "confirmed wakeup for a value that is not real";
      assert !rename_ready[p] "wakeup for a tag that is already ready";
      wakeup[p] := true;
    end;
  end;

  -- Capture this cycle's broadcasts
  for b: bus_t do
    if bus[b].valid then
      for v: op_t do
        if entry[v].location = Queued | entry[v].location = Buffered then
          for i: source_index_t do
            if program[v].producer[i] = bus[b].op then
              assert !entry[v].source[i].ready "broadcast for a source that is already ready";
              entry[v].source[i].ready := true;
              entry[v].source[i].vector := bus[b].vector;
            end;
          end;
        end;
      end;
    end;
  end;

  -- Match the presented group against the rename ready bits, the buses and the delay line
  for v: op_t do
    undefine arrival[v];
  end;
  for k := 0 to MaxGroup - 1 do
    if k < group then
      u := next_op + k;
      arrival[u].location := Buffered;
      arrival[u].issued := false;
      arrival[u].fill_wait := false;
      for i: source_index_t do
        p := program[u].producer[i];
        ClearVector(arrival[u].source[i].vector);
        if p = NumOps then
          arrival[u].source[i].ready := true;
        elsif p >= next_op then
          arrival[u].source[i].ready := false;
          undefine arrival[u].source[i].vector;
        elsif rename_ready[p] then
          cover "refetched source ready from the rename block" budget < Recoveries;
          arrival[u].source[i].ready := true;
        else
          cover "arrival in a cancel cycle finds its producer dropped"
            cancel & exists b: bus_t do exists d: delay_t do
              unmasked_line[b][d].valid & unmasked_line[b][d].op = p
              & unmasked_line[b][d].vector[MaskStage] end end;
          matched := false;
          for b: bus_t do
            if bus[b].valid & bus[b].op = p then
              matched := true;
              arrival[u].source[i].vector := bus[b].vector;
            end;
            for d: delay_t do
              if arrival_line[b][d].valid & arrival_line[b][d].op = p then
                cover "arrival matches a delay-line entry with a bit" !Empty(arrival_line[b][d].vector);
                cover "arrival matches a delay-line entry in a cancel cycle" cancel;
                matched := true;
                arrival[u].source[i].vector := arrival_line[b][d].vector;
              end;
            end;
          end;
          arrival[u].source[i].ready := matched;
          if !matched then
            undefine arrival[u].source[i].vector;
          end;
        end;
      end;
    end;
  end;

  -- Apply the registered status to its load entry
  if load_pipe[MaskStage].valid then
    u := load_pipe[MaskStage].op;
    cover "retry" load_pipe[MaskStage].status = Retry;
    if load_pipe[MaskStage].status = Hit then
      FreeEntry(u, Freed);
    else
      entry[u].issued := false;
      if IsMiss(load_pipe[MaskStage].status) & !load_pipe[MaskStage].filled then
        entry[u].fill_wait := true;
        entry[u].fill := MissFill(load_pipe[MaskStage].status);
      end;
    end;
  end;

  -- Free issued ALU entries whose vectors are empty
  for v: op_t do
    if entry[v].location = Queued & program[v].class != Load then
      if entry[v].issued
         & (forall i: source_index_t do Empty(entry[v].source[i].vector) end) then
        FreeEntry(v, Freed);
      end;
    end;
  end;

  -- Write buffered micro-ops into the queues in order
  mem_writes := 0;
  alu_writes := 0;
  writing := true;
  for v: op_t do
    if writing & entry[v].location = Buffered then
      if program[v].class = Load then
        if mem_count + mem_writes < MemEntries & mem_writes < QueueWrites then
          mem_writes := mem_writes + 1;
          entry[v].location := Queued;
        else
          writing := false;
        end;
      else
        if alu_count + alu_writes < AluEntries & alu_writes < QueueWrites then
          alu_writes := alu_writes + 1;
          entry[v].location := Queued;
        else
          writing := false;
        end;
      end;
    end;
  end;

  cover "full queue holds a micro-op in the skid buffer" !writing;

  -- Register the presented group and allocate its tags
  for k := 0 to MaxGroup - 1 do
    if k < group then
      u := next_op + k;
      entry[u] := arrival[u];
      rename_ready[u] := false;
    end;
  end;
  next_op := next_op + group;

  -- Mark confirmed tags ready in the rename block
  for v: op_t do
    if wakeup[v] then
      rename_ready[v] := true;
    end;
  end;

  -- Squash on a redirect or flush
  squash_from := NumOps;
  if flush != NumOps then
    squash_from := flush;
  end;
  if redirect & alu_stage.op + 1 < squash_from then
    squash_from := alu_stage.op + 1;
  end;
  if redirect | flush != NumOps then
    cover "redirect" redirect;
    cover "flush" flush != NumOps;
    cover "redirect and flush in one cycle" redirect & flush != NumOps;
    cover "flush keeps an older delay-line entry"
      exists b: bus_t do exists d: delay_t do
        delay_line[b][d].valid & delay_line[b][d].op < flush end end;
    budget := budget - 1;
    -- The group presented in this cycle is dropped whole
    for k := 0 to MaxGroup - 1 do
      if k < group then
        FreeEntry(next_op - group + k, NotPresented);
      end;
    end;
    if squash_from < next_op then
      next_op := squash_from;
    end;
    for v: op_t do
      if v >= squash_from then
        FreeEntry(v, NotPresented);
        completed[v] := false;
        result_real[v] := false;
      end;
    end;
    if next_op > squash_from then
      next_op := squash_from;
    end;
    for stage: stage_t do
      if load_pipe[stage].valid & load_pipe[stage].op >= squash_from then
        undefine load_pipe[stage];
        load_pipe[stage].valid := false;
      end;
    end;
    if new_load.valid & new_load.op >= squash_from then
      undefine new_load;
      new_load.valid := false;
    end;
    if new_alu.valid & new_alu.op >= squash_from then
      undefine new_alu;
      new_alu.valid := false;
    end;
    for b: bus_t do
      for d: delay_t do
        if delay_line[b][d].valid
           & ((delay_line[b][d].op >= squash_from & !(Fault = 4 & flush = NumOps))
              | (Fault = 3 & flush != NumOps)) then
          undefine delay_line[b][d];
          delay_line[b][d].valid := false;
        end;
      end;
      if bus[b].valid
         & ((bus[b].op >= squash_from & !(Fault = 4 & flush = NumOps))
            | (Fault = 3 & flush != NumOps)) then
        undefine bus[b];
        bus[b].valid := false;
      end;
    end;
  end;

  -- Advance the load pipe, the issue register and the delay line
  for stage := MaskStage to 2 by -1 do
    load_pipe[stage] := load_pipe[stage - 1];
  end;
  load_pipe[1] := new_load;
  alu_stage := new_alu;
  for b: bus_t do
    for d := DelayStages to 2 by -1 do
      delay_line[b][d] := delay_line[b][d - 1];
    end;
    delay_line[b][1] := bus[b];
  end;

  -- Rotate every vector by one slot
  for v: op_t do
    if entry[v].location = Queued | entry[v].location = Buffered then
      for i: source_index_t do
        if entry[v].source[i].ready then
          Rotate(entry[v].source[i].vector);
        end;
      end;
    end;
  end;
  for stage: stage_t do
    if load_pipe[stage].valid then
      Rotate(load_pipe[stage].vector);
    end;
  end;
  if alu_stage.valid then
    Rotate(alu_stage.vector);
  end;
  for b: bus_t do
    for d: delay_t do
      if delay_line[b][d].valid then
        Rotate(delay_line[b][d].vector);
      end;
    end;
  end;

  Derive();
end;

-- Rules

ruleset choice: shape_t do
  startstate "program"
  begin
    Reset(choice);
    Derive();
  end;
end;

ruleset status: status_t; fill0: boolean; fill1: boolean do
  rule "memory"
    !quiet & !memory_chosen & MemoryLegal(status, fill0, fill1)
  ==>
  begin
    memory_chosen := true;
    chosen_status := status;
    chosen_fill[0] := fill0;
    chosen_fill[1] := fill1;
  end;
end;

ruleset group: group_t; redirect: boolean; flush: op_or_none_t do
  rule "cycle"
    memory_chosen & ClockLegal(group, redirect, flush)
  ==>
  begin
    Cycle(group, chosen_status, chosen_fill[0], chosen_fill[1], redirect, flush);
    memory_chosen := false;
    undefine chosen_status;
    undefine chosen_fill;
  end;
end;

rule "restart"
  quiet
==>
begin
  Reset(shape);
  Derive();
end;

-- Properties

liveness "every micro-op completes or is squashed"
  next_op = NumOps & (forall u: op_t do completed[u] end);

invariant "no micro-op completes ahead of its dispatch"
  forall u: op_t do completed[u] -> u < next_op end;
