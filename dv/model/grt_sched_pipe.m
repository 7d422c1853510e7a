-- Scheduler execution pipe model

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
  WbNotice: 3;
  MemEntries: 2;
  AluEntries: 2;
  QueueWrites: 2;
  MaxGroup: 3;
  Recoveries: 2;
  NumShapes: 4;
  IntBus: 0;
  FpBus: 1;
  LoadBus: 2;

type
  op_t: 0..NumOps - 1;
  op_or_none_t: 0..NumOps;
  count_t: 0..NumOps;
  source_index_t: 0..NumSources - 1;
  slot_t: 0..NumSlots - 1;
  fill_t: 0..NumFills - 1;
  stage_t: 1..MaskStage;
  delay_t: 1..DelayStages;
  notice_stage_t: 1..WbNotice;
  reserve_t: 1..WbNotice - 1;
  bus_t: IntBus..LoadBus;
  group_t: 0..MaxGroup;
  shape_t: 0..NumShapes - 1;
  budget_t: 0..Recoveries;
  class_t: enum { Load, Alu, IntToFp, Divide };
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

  -- An op in execution, with its copy of the vector
  exec_t: record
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
  issue_stage: exec_t;
  convert_pending: broadcast_t;
  convert_stage: exec_t;
  divider: exec_t;
  divide_record: broadcast_t;
  divide_pipe: array [notice_stage_t] of exec_t;
  reserved: array [reserve_t] of boolean;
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
  notice_allowed: boolean;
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

procedure Drop(var stage: exec_t);
begin
  undefine stage;
  stage.valid := false;
end;

procedure DropBroadcast(var broadcast: broadcast_t);
begin
  undefine broadcast;
  broadcast.valid := false;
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
    -- Divide in the shadow of a load whose slot is reused
    SetOp(0, Load, NumOps, NumOps);
    SetOp(1, Divide, 0, NumOps);
    SetOp(2, Load, NumOps, NumOps);
    SetOp(3, Alu, NumOps, NumOps);
  case 1:
    -- Two-cycle result broadcast in the cancel cycle
    SetOp(0, Load, NumOps, NumOps);
    SetOp(1, IntToFp, 0, NumOps);
    SetOp(2, Alu, 1, NumOps);
    SetOp(3, Divide, 2, NumOps);
  case 2:
    -- Divide result read after a flush
    SetOp(0, Alu, NumOps, NumOps);
    SetOp(1, Load, 0, NumOps);
    SetOp(2, Divide, 1, NumOps);
    SetOp(3, Alu, 2, 0);
  case 3:
    -- Two divides, the second in the shadow of a load
    SetOp(0, Divide, NumOps, NumOps);
    SetOp(1, Load, NumOps, NumOps);
    SetOp(2, Divide, 1, NumOps);
    SetOp(3, Alu, 0, NumOps);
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
  Drop(issue_stage);
  DropBroadcast(convert_pending);
  Drop(convert_stage);
  Drop(divider);
  DropBroadcast(divide_record);
  for stage: notice_stage_t do
    Drop(divide_pipe[stage]);
  end;
  for slot: reserve_t do
    reserved[slot] := false;
  end;
  for bus: bus_t do
    for delay: delay_t do
      DropBroadcast(delay_line[bus][delay]);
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
    | (Survives(issue_stage.valid, issue_stage.vector) & issue_stage.op = u
       & program[u].class = Alu)
    | (Survives(convert_stage.valid, convert_stage.vector) & convert_stage.op = u)
    | (Survives(divide_pipe[WbNotice].valid, divide_pipe[WbNotice].vector)
       & divide_pipe[WbNotice].op = u)
    | (hit & StatusDue() & load_pipe[StatusStage].op = u);
end;

function MemoryLegal(status: status_t; fill0: boolean; fill1: boolean): boolean;
begin
  return status_due = (status != NoStatus)
    & (!fill0 | fill_pending[0] | status = MissFill0)
    & (!fill1 | fill_pending[1] | status = MissFill1);
end;

function ClockLegal(group: group_t; notice: boolean; flush: op_or_none_t): boolean;
begin
  return next_op + group <= NumOps
    & (!notice | notice_allowed)
    & (flush = NumOps
       | (budget > 0 & (chosen_status = Hit -> flush < done_prefix_hit)
          & (chosen_status != Hit -> flush < done_prefix)));
end;

function Quiet(): boolean;
begin
  return next_op = NumOps
    & (forall u: op_t do completed[u] end)
    & (forall stage: stage_t do !load_pipe[stage].valid end)
    & !issue_stage.valid & !convert_stage.valid & !divider.valid & !divide_record.valid
    & (forall stage: notice_stage_t do !divide_pipe[stage].valid end)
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
  notice_allowed := Survives(divider.valid, divider.vector);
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

-- Mask helpers

procedure MaskExec(var stage: exec_t; cancel: boolean; confirm: boolean);
begin
  if stage.valid & stage.vector[MaskStage] then
    if cancel then
      Drop(stage);
    elsif confirm then
      stage.vector[MaskStage] := false;
    end;
  end;
end;

procedure MaskBroadcast(var broadcast: broadcast_t; cancel: boolean; confirm: boolean);
begin
  if broadcast.valid & broadcast.vector[MaskStage] then
    if cancel then
      DropBroadcast(broadcast);
    elsif confirm then
      broadcast.vector[MaskStage] := false;
    end;
  end;
end;

procedure Complete(u: op_t; genuine: boolean);
begin
  assert !completed[u] "micro-op completed twice";
  assert genuine "completed micro-op consumed a cancelled value";
  completed[u] := true;
  result_real[u] := true;
end;

procedure RotateExec(var stage: exec_t);
begin
  if stage.valid then
    Rotate(stage.vector);
  end;
end;

procedure RotateBroadcast(var broadcast: broadcast_t);
begin
  if broadcast.valid then
    Rotate(broadcast.vector);
  end;
end;

-- One clock cycle

procedure Cycle(group: group_t; status: status_t; fill0: boolean; fill1: boolean;
                notice: boolean; flush: op_or_none_t);
var
  cancel: boolean;
  confirm: boolean;
  arrival_line: delay_line_t;
  stale_convert: broadcast_t;
  bus: array [bus_t] of broadcast_t;
  wakeup: array [op_t] of boolean;
  fills: array [fill_t] of boolean;
  alu_pick: op_or_none_t;
  load_pick: op_or_none_t;
  pick_vector: vector_t;
  pick_real: boolean;
  new_load: load_stage_t;
  new_issue: exec_t;
  new_divider: exec_t;
  new_convert: exec_t;
  new_notice: exec_t;
  arrival: array [op_t] of entry_t;
  mem_count: count_t;
  alu_count: count_t;
  mem_writes: count_t;
  alu_writes: count_t;
  writing: boolean;
  eligible: boolean;
  divider_busy: boolean;
  int_results: count_t;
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

  -- Take divide eligibility from the registered record, so a cancel frees the divider a cycle later
  divider_busy := divide_record.valid;

  -- Keep the unmasked convert broadcast for the faulty bus
  stale_convert := convert_pending;
  if confirm & stale_convert.valid then
    stale_convert.vector[MaskStage] := false;
  end;

  -- Apply the masks to buffered and queued sources
  for v: op_t do
    if entry[v].location = Queued | entry[v].location = Buffered then
      for i: source_index_t do
        if entry[v].source[i].ready then
          if entry[v].source[i].vector[MaskStage] then
            if cancel then
              cover "cancel returns an issued divide" entry[v].issued & program[v].class = Divide;
              entry[v].source[i].ready := false;
              undefine entry[v].source[i].vector;
              if entry[v].issued then
                entry[v].issued := false;
              end;
            elsif confirm then
              entry[v].source[i].vector[MaskStage] := false;
            end;
          end;
        end;
      end;
    end;
  end;

  -- Apply the masks to load slots, execution, pending broadcasts, the record and the delay line
  for stage: stage_t do
    if load_pipe[stage].valid & load_pipe[stage].vector[MaskStage] then
      if cancel then
        undefine load_pipe[stage];
        load_pipe[stage].valid := false;
      elsif confirm then
        load_pipe[stage].vector[MaskStage] := false;
      end;
    end;
  end;
  cover "cancel drops a two-cycle broadcast in its bus cycle"
    cancel & convert_pending.valid & convert_pending.vector[MaskStage];
  MaskExec(issue_stage, cancel,
           confirm & !(Fault = 2 & issue_stage.valid & program[issue_stage.op].class = Divide));
  MaskExec(convert_stage, cancel, confirm);
  MaskExec(divider, cancel, confirm & Fault != 2);
  for stage: notice_stage_t do
    MaskExec(divide_pipe[stage], cancel, confirm);
  end;
  MaskBroadcast(convert_pending, cancel, confirm);
  MaskBroadcast(divide_record, cancel, confirm);
  for b: bus_t do
    for d: delay_t do
      MaskBroadcast(delay_line[b][d], cancel, confirm);
    end;
  end;
  arrival_line := delay_line;

  -- Write back the results due this cycle
  int_results := 0;
  undefine new_convert;
  new_convert.valid := false;
  undefine new_divider;
  new_divider.valid := false;
  if issue_stage.valid then
    switch program[issue_stage.op].class
    case Alu:
      Complete(issue_stage.op, issue_stage.genuine);
      int_results := int_results + 1;
    case IntToFp:
      new_convert := issue_stage;
    case Divide:
      new_divider := issue_stage;
    end;
  end;
  if convert_stage.valid then
    Complete(convert_stage.op, convert_stage.genuine);
  end;
  if divide_pipe[WbNotice].valid then
    cover "divide completes" true;
    Complete(divide_pipe[WbNotice].op, divide_pipe[WbNotice].genuine);
    int_results := int_results + 1;
  end;
  assert int_results <= 1 "two results on one writeback port";

  -- Take the divider notice
  undefine new_notice;
  new_notice.valid := false;
  if notice then
    assert divide_record.valid & divide_record.op = divider.op "notice without a matching divider record";
    new_notice := divider;
    new_notice.vector := divide_record.vector;
    Drop(divider);
    DropBroadcast(divide_record);
  end;

  -- Take the load status
  if load_pipe[StatusStage].valid then
    load_pipe[StatusStage].status := status;
    load_pipe[StatusStage].filled := false;
    if status = Hit then
      Complete(load_pipe[StatusStage].op, load_pipe[StatusStage].genuine);
    elsif IsMiss(status) then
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

  -- Select the oldest ready entry of each queue whose class is eligible
  alu_pick := NumOps;
  load_pick := NumOps;
  for v: op_t do
    if entry[v].location = Queued & !entry[v].issued
       & (forall i: source_index_t do entry[v].source[i].ready end) then
      switch program[v].class
      case Load:
        if load_pick = NumOps & !entry[v].fill_wait then
          load_pick := v;
        end;
      case Alu:
        eligible := !reserved[1] | Fault = 3;
        cover "reservation holds back an ALU op" reserved[1];
        if alu_pick = NumOps & eligible then alu_pick := v; end;
      case IntToFp:
        if alu_pick = NumOps then alu_pick := v; end;
      case Divide:
        cover "busy divider holds back a divide" divider_busy;
        if alu_pick = NumOps & !divider_busy then alu_pick := v; end;
      end;
    end;
  end;

  -- Issue the ALU port pick
  undefine new_issue;
  new_issue.valid := false;
  undefine bus[IntBus];
  bus[IntBus].valid := false;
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
    new_issue.valid := true;
    new_issue.op := alu_pick;
    new_issue.vector := pick_vector;
    new_issue.genuine := pick_real;
    entry[alu_pick].issued := true;
    switch program[alu_pick].class
    case Alu:
      bus[IntBus].valid := true;
      bus[IntBus].op := alu_pick;
      bus[IntBus].vector := pick_vector;
    case Divide:
      divide_record.valid := true;
      divide_record.op := alu_pick;
      divide_record.vector := pick_vector;
    else
    end;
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

  -- Broadcast the convert selected last cycle and the divide noticed two cycles ago
  if Fault = 1 then
    bus[FpBus] := stale_convert;
  else
    bus[FpBus] := convert_pending;
  end;
  if divide_pipe[WbNotice - 1].valid then
    assert !bus[IntBus].valid "two broadcasts on one writeback port";
    bus[IntBus].valid := true;
    bus[IntBus].op := divide_pipe[WbNotice - 1].op;
    bus[IntBus].vector := divide_pipe[WbNotice - 1].vector;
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
          arrival[u].source[i].ready := true;
        else
          matched := false;
          for b: bus_t do
            if bus[b].valid & bus[b].op = p then
              matched := true;
              arrival[u].source[i].vector := bus[b].vector;
            end;
            for d: delay_t do
              if arrival_line[b][d].valid & arrival_line[b][d].op = p then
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

  -- Free issued ALU port entries whose vectors are empty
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

  -- Advance the execution stages and the pending broadcasts
  DropBroadcast(convert_pending);
  if new_issue.valid & program[new_issue.op].class = IntToFp then
    convert_pending.valid := true;
    convert_pending.op := new_issue.op;
    convert_pending.vector := new_issue.vector;
  end;
  convert_stage := new_convert;
  if new_divider.valid then
    assert !divider.valid "divide issued to a busy divider";
    divider := new_divider;
  end;
  for stage := WbNotice to 2 by -1 do
    divide_pipe[stage] := divide_pipe[stage - 1];
  end;
  divide_pipe[1] := new_notice;
  for slot := 1 to WbNotice - 2 do
    reserved[slot] := reserved[slot + 1];
  end;
  reserved[WbNotice - 1] := new_notice.valid;
  issue_stage := new_issue;

  -- Squash on a flush
  if flush != NumOps then
    cover "flush" true;
    cover "flush keeps an older delay-line entry"
      exists b: bus_t do exists d: delay_t do
        delay_line[b][d].valid & delay_line[b][d].op < flush end end;
    cover "flush drops a divide in flight" divider.valid & divider.op >= flush;
    budget := budget - 1;
    squash_from := flush;
    -- The group presented in this cycle is dropped whole
    for k := 0 to MaxGroup - 1 do
      if k < group then
        FreeEntry(next_op - group + k, NotPresented);
      end;
    end;
    next_op := squash_from;
    for v: op_t do
      if v >= squash_from then
        FreeEntry(v, NotPresented);
        completed[v] := false;
        result_real[v] := false;
      end;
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
    if issue_stage.valid & issue_stage.op >= squash_from then Drop(issue_stage); end;
    if convert_stage.valid & convert_stage.op >= squash_from then Drop(convert_stage); end;
    if divider.valid & divider.op >= squash_from then Drop(divider); end;
    for stage: notice_stage_t do
      if divide_pipe[stage].valid & divide_pipe[stage].op >= squash_from then
        Drop(divide_pipe[stage]);
      end;
    end;
    if convert_pending.valid & convert_pending.op >= squash_from then
      DropBroadcast(convert_pending);
    end;
    if divide_record.valid & divide_record.op >= squash_from & Fault != 4 then
      DropBroadcast(divide_record);
    end;
    for b: bus_t do
      for d: delay_t do
        if delay_line[b][d].valid & delay_line[b][d].op >= squash_from then
          DropBroadcast(delay_line[b][d]);
        end;
      end;
      if bus[b].valid & bus[b].op >= squash_from then
        DropBroadcast(bus[b]);
      end;
    end;
  end;

  -- Advance the load pipe and the delay line
  for stage := MaskStage to 2 by -1 do
    load_pipe[stage] := load_pipe[stage - 1];
  end;
  load_pipe[1] := new_load;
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
  RotateExec(issue_stage);
  RotateExec(convert_stage);
  RotateExec(divider);
  for stage: notice_stage_t do
    RotateExec(divide_pipe[stage]);
  end;
  RotateBroadcast(convert_pending);
  RotateBroadcast(divide_record);
  for b: bus_t do
    for d: delay_t do
      RotateBroadcast(delay_line[b][d]);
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

ruleset group: group_t; notice: boolean; flush: op_or_none_t do
  rule "cycle"
    memory_chosen & ClockLegal(group, notice, flush)
  ==>
  begin
    Cycle(group, chosen_status, chosen_fill[0], chosen_fill[1], notice, flush);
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

invariant "divider record and divider agree"
  divide_record.valid -> divider.valid | issue_stage.valid;
