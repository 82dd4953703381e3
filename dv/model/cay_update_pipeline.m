-- Update slots and epochs in the lookup pipeline

const
  Stages: 5;
  FirstReadPoint: 1;
  SecondReadPoint: 3;
  QueueDepth: 3;
  HoldCycles: 6;

  -- Protocol switches, each true as the block implements it
  SlotPlannedAhead: true;
  CreditsCountPipeline: true;
  FlipWaitsSlot: true;
  FlipWaitsDrain: true;

type
  Epoch: 0..1;
  Version: 0..2;
  StageIndex: 0..Stages - 1;
  QueueIndex: 0..QueueDepth - 1;
  QueueCount: 0..QueueDepth;
  KeyCount: 0..Stages + QueueDepth;
  KeyId: 0..QueueDepth;
  SlotTag: 0..1;
  ProgramPc: 0..4;

  EntryKind: enum { KindKey, KindMarker };
  TableId: enum { TableFirst, TableSecond };
  Phase: enum { PhaseRun, PhaseDrain };

  -- A key holds the versions and write counts it must see
  Entry: record
    kind: EntryKind;
    id: KeyId;
    epoch: Epoch;
    expectFirst: Version;
    expectSecond: Version;
    expectWrites: array [TableId] of SlotTag;
    table: TableId;
    tag: SlotTag;
  end;

  Bus: record
    busy: boolean;
    hold: 0..HoldCycles;
    read: boolean;
    table: TableId;
    epoch: Epoch;
    data: array [Epoch] of Version;
    tag: SlotTag;
  end;

var
  pipe: array [StageIndex] of Entry;
  queue: array [QueueIndex] of Entry;
  queueCount: QueueCount;
  credits: QueueCount;
  inFlight: array [Epoch] of KeyCount;
  keyReady: boolean;
  slotCycle: boolean;
  epoch: Epoch;

  first: array [Epoch] of Version;
  second: array [Epoch] of Version;
  logicalFirst: array [Epoch] of Version;
  logicalSecond: array [Epoch] of Version;

  -- Write counts modulo two, at the grant and at the table
  grantedWrites: array [TableId] of SlotTag;
  landedWrites: array [TableId] of SlotTag;

  bus: Bus;
  nextTag: SlotTag;
  phase: Phase;
  pc: ProgramPc;
  readBack: array [Epoch] of Version;
  readExpect: array [Epoch] of Version;
  readValid: boolean;

  nextId: KeyId;
  expectId: KeyId;

  -- Drain cycles since the sink last stalled
  drainRun: 0..Stages + QueueDepth + 1;

function Next(version: Version): Version;
begin
  if version = 2 then return 0; endif;
  return version + 1;
end;

function NextId(id: KeyId): KeyId;
begin
  if id = QueueDepth then return 0; endif;
  return id + 1;
end;

function IsKey(entry: Entry): boolean;
begin
  return !isundefined(entry.kind) & entry.kind = KindKey;
end;

function IsMarker(entry: Entry; table: TableId): boolean;
begin
  return !isundefined(entry.kind) & entry.kind = KindMarker & entry.table = table;
end;

function PipeKeys(): KeyCount;
var
  count: KeyCount;
begin
  count := 0;
  for s: StageIndex do
    if IsKey(pipe[s]) then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function EpochKeys(e: Epoch): KeyCount;
var
  count: KeyCount;
begin
  count := 0;
  for s: StageIndex do
    if IsKey(pipe[s]) & pipe[s].epoch = e then
      count := count + 1;
    endif;
  endfor;
  for q: QueueIndex do
    if q < queueCount & queue[q].epoch = e then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

-- Marker reaches a table and uses the bus. The first table is flop-held and
-- takes only its next-epoch copy, the second is an SRAM word written whole.
procedure LandSlot(var table: array [Epoch] of Version; marker: Entry);
begin
  if !bus.busy then
    error "bus released before its marker reached the table";
  elsif bus.tag != marker.tag then
    error "bus reloaded before its marker reached the table";
  elsif bus.read then
    if readValid then
      error "read-back captured with no READ outstanding";
    endif;
    readBack := table;
    readValid := true;
    if readBack != readExpect then
      error "READ returns data of another point in key order";
    endif;
  else
    landedWrites[marker.table] := 1 - landedWrites[marker.table];
    if marker.table = TableFirst then
      table[bus.epoch] := bus.data[bus.epoch];
    else
      table := bus.data;
    endif;
  endif;
end;

startstate "reset"
begin
  undefine pipe;
  undefine queue;
  queueCount := 0;
  credits := QueueDepth;
  for e: Epoch do
    inFlight[e] := 0;
    first[e] := 0;
    second[e] := 0;
    logicalFirst[e] := 0;
    logicalSecond[e] := 0;
  endfor;
  for t: TableId do
    grantedWrites[t] := 0;
    landedWrites[t] := 0;
  endfor;
  keyReady := false;
  slotCycle := false;
  epoch := 0;
  undefine bus;
  bus.busy := false;
  nextTag := 0;
  phase := PhaseRun;
  pc := 0;
  undefine readBack;
  undefine readExpect;
  readValid := false;
  nextId := 0;
  expectId := 0;
  drainRun := 0;
end;

ruleset keyValid: boolean; sinkReady: boolean; commandReady: boolean;
        writeFirst: boolean do
rule "clock"
  true
==>
var
  handshake: boolean;
  pop: boolean;
  grant: boolean;
  flip: boolean;
  entry: Entry;
  leaving: Entry;
  nextEpoch: Epoch;
  creditsNext: QueueCount;
begin
  handshake := keyValid & keyReady;
  pop := sinkReady & queueCount > 0;
  nextEpoch := 1 - epoch;

  -- Check admission
  if handshake & credits = 0 & CreditsCountPipeline then
    error "key accepted without a credit";
  endif;

  -- Sink takes the oldest result
  if pop then
    if queue[0].id != expectId then
      error "result lost, duplicated or out of order";
    endif;
    expectId := NextId(expectId);
    inFlight[queue[0].epoch] := inFlight[queue[0].epoch] - 1;
    for q: QueueIndex do
      if q + 1 < queueCount then
        queue[q] := queue[q + 1];
      endif;
    endfor;
    undefine queue[queueCount - 1];
    queueCount := queueCount - 1;
  endif;

  -- Keys read and markers use the tables at the read points
  if IsKey(pipe[FirstReadPoint])
     & first[pipe[FirstReadPoint].epoch] != pipe[FirstReadPoint].expectFirst then
    error "key sees a first-table copy of another epoch or version";
  endif;
  if IsKey(pipe[FirstReadPoint])
     & landedWrites[TableFirst] != pipe[FirstReadPoint].expectWrites[TableFirst] then
    error "first-table write not exactly between the keys around its slot";
  endif;
  if IsMarker(pipe[FirstReadPoint], TableFirst) then
    LandSlot(first, pipe[FirstReadPoint]);
  endif;
  if IsKey(pipe[SecondReadPoint])
     & second[pipe[SecondReadPoint].epoch] != pipe[SecondReadPoint].expectSecond then
    error "key sees a second-table copy of another epoch or version";
  endif;
  if IsKey(pipe[SecondReadPoint])
     & landedWrites[TableSecond] != pipe[SecondReadPoint].expectWrites[TableSecond] then
    error "second-table write not exactly between the keys around its slot";
  endif;
  if IsMarker(pipe[SecondReadPoint], TableSecond) then
    LandSlot(second, pipe[SecondReadPoint]);
  endif;

  -- Advance the pipeline into the result queue
  leaving := pipe[Stages - 1];
  for s: StageIndex do
    if s > 0 then
      pipe[Stages - s] := pipe[Stages - s - 1];
    endif;
  endfor;
  undefine pipe[0];
  if IsKey(leaving) then
    if queueCount = QueueDepth then
      error "result queue overflows";
    endif;
    queue[queueCount] := leaving;
    queueCount := queueCount + 1;
  endif;

  -- Take a key or send a slot marker
  if handshake & slotCycle then
    error "key and slot marker collide";
  endif;
  if handshake then
    undefine entry;
    entry.kind := KindKey;
    entry.id := nextId;
    entry.epoch := epoch;
    entry.expectFirst := logicalFirst[epoch];
    entry.expectSecond := logicalSecond[epoch];
    entry.expectWrites := grantedWrites;
    pipe[0] := entry;
    nextId := NextId(nextId);
    inFlight[epoch] := inFlight[epoch] + 1;
  elsif slotCycle then
    undefine entry;
    entry.kind := KindMarker;
    entry.table := bus.table;
    entry.tag := bus.tag;
    pipe[0] := entry;
  endif;

  -- Count down the bus hold
  if bus.busy then
    if bus.hold = 1 then
      undefine bus;
      bus.busy := false;
    else
      bus.hold := bus.hold - 1;
    endif;
  endif;

  -- Bound the drain once the sink stays ready
  if phase = PhaseDrain & sinkReady then
    if drainRun = Stages + QueueDepth + 1 then
      error "drain outlasts a ready sink";
    endif;
    drainRun := drainRun + 1;
  else
    drainRun := 0;
  endif;

  -- Engine issues the next command
  grant := false;
  flip := false;
  if phase = PhaseDrain then
    if inFlight[nextEpoch] = 0 | !FlipWaitsDrain then
      first[nextEpoch] := first[epoch];
      logicalFirst[nextEpoch] := logicalFirst[epoch];
      phase := PhaseRun;
    endif;
  elsif commandReady & pc = 2 & (!bus.busy | !FlipWaitsSlot) then
    flip := true;
    phase := PhaseDrain;
    pc := 3;
  elsif commandReady & pc = 1 & !writeFirst then
    pc := 2;
  elsif commandReady & pc != 2 & !bus.busy then
    grant := true;
    undefine bus;
    bus.busy := true;
    bus.hold := HoldCycles;
    bus.read := pc = 4;
    bus.epoch := nextEpoch;
    bus.tag := nextTag;
    nextTag := 1 - nextTag;
    switch pc
    case 0:
      bus.table := TableSecond;
      bus.data[epoch] := logicalSecond[epoch];
      bus.data[nextEpoch] := Next(logicalSecond[epoch]);
      logicalSecond := bus.data;
    case 1:
      bus.table := TableFirst;
      bus.data[epoch] := logicalFirst[epoch];
      bus.data[nextEpoch] := Next(logicalFirst[epoch]);
      logicalFirst := bus.data;
    case 3:
      bus.table := TableSecond;
      bus.data[epoch] := logicalSecond[epoch];
      bus.data[nextEpoch] := logicalSecond[epoch];
      logicalSecond := bus.data;
    else
      bus.table := TableSecond;
      undefine bus.data;
      readExpect := logicalSecond;
      readValid := false;
    endswitch;
    if pc != 4 then
      grantedWrites[bus.table] := 1 - grantedWrites[bus.table];
    endif;
    if pc = 4 then
      pc := 0;
    else
      pc := pc + 1;
    endif;
  endif;

  -- Update credits and plan the next cycle
  if CreditsCountPipeline then
    creditsNext := credits;
    if handshake then
      creditsNext := creditsNext - 1;
    endif;
    if pop then
      creditsNext := creditsNext + 1;
    endif;
  else
    creditsNext := QueueDepth - queueCount;
  endif;
  credits := creditsNext;
  slotCycle := grant;
  keyReady := creditsNext > 0 & (!grant | !SlotPlannedAhead);
  if flip then
    epoch := nextEpoch;
  endif;
end;
endruleset;

invariant "credits match free result places"
  CreditsCountPipeline -> credits + PipeKeys() + queueCount = QueueDepth;

invariant "result places never run short"
  PipeKeys() + queueCount <= QueueDepth;

invariant "in-flight counts match the keys of each epoch"
  forall e: Epoch do
    inFlight[e] = EpochKeys(e)
  endforall;

invariant "idle queue places are undefined"
  forall q: QueueIndex do
    q >= queueCount -> isundefined(queue[q].kind)
  endforall;

-- Covers a FLIP that never ends, a key that never leaves and a stuck engine
liveness "pipeline can always return to idle"
  phase = PhaseRun & pc = 0 & !bus.busy & queueCount = 0 & PipeKeys() = 0;
