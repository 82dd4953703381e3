-- Update command protocol

const
  FifoDepth: 3;
  ErrorBudget: 3;

  -- Protocol switches, each true as the block implements it
  HaltOnError: true;
  FlushOnClear: true;
  FlipWaitsSlot: true;
  ReadValidClearOnDrop: true;
  ReadValidOnLastRead: true;
  HostReadsEpochWhenIdle: true;
  HostWaitsReadValid: true;
  HostMayClearEarly: true;
  HostWatchesErrorWhileReading: true;

  -- Implementation choice, false as the block implements it
  EngineHoldsCommand: false;

type
  Epoch: 0..1;
  WordIndex: 0..1;
  FifoIndex: 0..FifoDepth - 1;
  FifoCount: 0..FifoDepth;
  EntryIndex: 0..1;

  -- Tags 1 to 5 name the host writes, 0 is a zeroed staging word
  Tag: 0..5;
  ScriptPc: 0..17;

  OpKind: enum { OpData, OpWrite, OpRead, OpFlip, OpBad };
  TableId: enum { TableNode, TableRule };

  -- Table views seen by a key: none, content A, content B
  View: 0..2;

  Command: record
    op: OpKind;
    word: WordIndex;
    tag: Tag;
    table: TableId;
    index: EntryIndex;
    newest: boolean;
  end;

  NodeEntry: record
    content: View;
    valid: array [Epoch] of boolean;
  end;

  Bus: record
    busy: boolean;
    landed: boolean;
    op: OpKind;
    table: TableId;
    index: EntryIndex;
    tag: Tag;
    words: array [WordIndex] of Tag;
    epoch: Epoch;
    newest: boolean;
  end;

  HostPhase: enum { HostSend, HostWaitRead, HostWaitEnd, HostRecover, HostDone };

var
  fifo: array [FifoIndex] of Command;
  fifoCount: FifoCount;
  staging: array [WordIndex] of Tag;
  bus: Bus;
  held: Command;
  draining: boolean;
  epoch: Epoch;
  overflow: boolean;
  invalid: boolean;
  discarded: boolean;
  readValid: boolean;
  readBack: NodeEntry;
  node: array [EntryIndex] of NodeEntry;
  ruleCopy: array [Epoch] of View;
  flips: 0..2;

  hostPhase: HostPhase;
  pc: ScriptPc;
  budget: 0..ErrorBudget;
  seenEpoch: Epoch;

-- Host writes and their contents
function TagTable(tag: Tag): TableId;
begin
  if tag = 3 then return TableRule; endif;
  return TableNode;
end;

function TagIndex(tag: Tag): EntryIndex;
begin
  if tag = 2 | tag = 5 then return 0; endif;
  return 1;
end;

function TagEntry(tag: Tag): NodeEntry;
var
  entry: NodeEntry;
begin
  switch tag
  case 1:
    entry.content := 2;
    entry.valid[0] := false;
    entry.valid[1] := true;
  case 2:
    entry.content := 1;
    entry.valid[0] := true;
    entry.valid[1] := false;
  case 4:
    entry.content := 2;
    entry.valid[0] := true;
    entry.valid[1] := true;
  else
    entry.content := 1;
    entry.valid[0] := false;
    entry.valid[1] := false;
  endswitch;
  return entry;
end;

function Data(word: WordIndex; tag: Tag): Command;
var
  command: Command;
begin
  undefine command;
  command.op := OpData;
  command.word := word;
  command.tag := tag;
  return command;
end;

function Access(op: OpKind; tag: Tag): Command;
var
  command: Command;
begin
  undefine command;
  command.op := op;
  command.tag := tag;
  command.table := TagTable(tag);
  command.index := TagIndex(tag);
  return command;
end;

function Bare(op: OpKind): Command;
var
  command: Command;
begin
  undefine command;
  command.op := op;
  return command;
end;

-- Update from epoch 0: new node 1, delete node 0, read, new rule, flip, retire, then two
-- reads back to back
function Script(step: ScriptPc): Command;
begin
  switch step
  case 0: return Data(0, 1);
  case 1: return Data(1, 1);
  case 2: return Access(OpWrite, 1);
  case 3: return Data(0, 2);
  case 4: return Data(1, 2);
  case 5: return Access(OpWrite, 2);
  case 6: return Access(OpRead, 1);
  case 7: return Data(0, 3);
  case 8: return Access(OpWrite, 3);
  case 9: return Bare(OpFlip);
  case 10: return Data(0, 4);
  case 11: return Data(1, 4);
  case 12: return Access(OpWrite, 4);
  case 13: return Data(0, 5);
  case 14: return Data(1, 5);
  case 15: return Access(OpWrite, 5);
  case 16: return Access(OpRead, 5);
  else return Access(OpRead, 4);
  endswitch;
end;

-- The host takes the data of every READ but the first of the pair
function HostChecks(step: ScriptPc): boolean;
begin
  return step != 16;
end;

function NodeView(entry: NodeEntry; e: Epoch): View;
begin
  if entry.valid[e] then return entry.content; endif;
  return 0;
end;

-- Intended views once the update is in place
function NextEpochComplete(e: Epoch): boolean;
begin
  return NodeView(node[0], e) = 0 & NodeView(node[1], e) = 2 & ruleCopy[e] = 2;
end;

function CommandError(): boolean;
begin
  return overflow | invalid | discarded;
end;

function Busy(): boolean;
begin
  return fifoCount > 0 | !isundefined(held.op) | bus.busy | draining;
end;

procedure Pop();
begin
  for i: FifoIndex do
    if i + 1 < fifoCount then
      fifo[i] := fifo[i + 1];
    endif;
  endfor;
  undefine fifo[fifoCount - 1];
  fifoCount := fifoCount - 1;
end;

procedure Flush();
begin
  undefine fifo;
  fifoCount := 0;
  for w: WordIndex do
    staging[w] := 0;
  endfor;
end;

procedure ClearStatus();
begin
  overflow := false;
  invalid := false;
  discarded := false;
  if FlushOnClear then
    Flush();
  endif;
end;

-- A READ pushed becomes the last READ, and every READ still open is an earlier one
procedure MarkEarlierReads();
begin
  for i: FifoIndex do
    if i < fifoCount & fifo[i].op = OpRead then
      fifo[i].newest := false;
    endif;
  endfor;
  if !isundefined(held.op) & held.op = OpRead then
    held.newest := false;
  endif;
  if bus.busy & bus.op = OpRead then
    bus.newest := false;
  endif;
end;

procedure Push(command: Command);
var
  entry: Command;
begin
  entry := command;
  if entry.op = OpRead & (fifoCount < FifoDepth | ReadValidClearOnDrop) then
    readValid := false;
  endif;
  if fifoCount = FifoDepth then
    overflow := true;
    budget := budget - 1;
  else
    if entry.op = OpRead then
      MarkEarlierReads();
      entry.newest := true;
    endif;
    fifo[fifoCount] := entry;
    fifoCount := fifoCount + 1;
  endif;
end;

procedure Start(command: Command);
begin
  if command.op = OpFlip then
    if flips > 0 then
      error "second FLIP in one update";
    endif;
    if !NextEpochComplete(1 - epoch) then
      error "FLIP runs behind a lost or unfinished command";
    endif;
    flips := flips + 1;
    epoch := 1 - epoch;
    draining := true;
  else
    bus.busy := true;
    bus.landed := false;
    bus.op := command.op;
    bus.table := command.table;
    bus.index := command.index;
    bus.tag := command.tag;
    bus.words[0] := staging[0];
    bus.words[1] := staging[1];
    bus.epoch := 1 - epoch;
    if command.op = OpRead then
      bus.newest := command.newest;
    endif;
  endif;
end;

startstate "reset"
begin
  undefine fifo;
  fifoCount := 0;
  for w: WordIndex do
    staging[w] := 0;
  endfor;
  undefine bus;
  bus.busy := false;
  undefine held;
  draining := false;
  epoch := 0;
  overflow := false;
  invalid := false;
  discarded := false;
  readValid := false;
  undefine readBack;
  node[0].content := 1;
  node[0].valid[0] := true;
  node[0].valid[1] := true;
  node[1].content := 1;
  node[1].valid[0] := false;
  node[1].valid[1] := false;
  ruleCopy[0] := 1;
  ruleCopy[1] := 1;
  flips := 0;
  hostPhase := HostSend;
  pc := 0;
  budget := ErrorBudget;
  seenEpoch := 0;
end;

-- Host pushes the next script command
rule "host push"
  hostPhase = HostSend & (fifoCount < FifoDepth | budget > 0)
==>
var
  command: Command;
begin
  command := Script(pc);
  Push(command);
  if command.op = OpRead & HostChecks(pc) then
    hostPhase := HostWaitRead;
  else
    pc := pc + 1;
  endif;
end;

-- Host pushes a command with a bad table code
rule "host push bad command"
  hostPhase = HostSend & fifoCount < FifoDepth & budget > 0
==>
begin
  Push(Bare(OpBad));
  budget := budget - 1;
end;

-- Host takes read-back data
rule "host reads back"
  hostPhase = HostWaitRead & (readValid | !HostWaitsReadValid)
==>
var
  command: Command;
begin
  command := Script(pc);
  if isundefined(readBack.content) then
    error "read-back data taken before any READ completed";
  endif;
  if readBack != TagEntry(command.tag) then
    error "read-back data belongs to another READ";
  endif;
  if pc = 17 then
    hostPhase := HostWaitEnd;
  else
    pc := pc + 1;
    hostPhase := HostSend;
  endif;
end;

-- Host checks the status at the end
rule "host finishes"
  hostPhase = HostWaitEnd & !Busy() & !CommandError()
==>
begin
  if epoch != 1 | !NextEpochComplete(0) | !NextEpochComplete(1) then
    error "update finished but not in place";
  endif;
  hostPhase := HostDone;
end;

-- Host sees a command error
rule "host sees error"
  (hostPhase = HostSend | hostPhase = HostWaitEnd
   | hostPhase = HostWaitRead & HostWatchesErrorWhileReading)
  & CommandError()
==>
begin
  seenEpoch := epoch;
  hostPhase := HostRecover;
end;

rule "host clears early"
  hostPhase = HostRecover & HostMayClearEarly & CommandError()
==>
begin
  ClearStatus();
end;

-- Recover: wait idle, read epoch, clear, resend
rule "host recovers"
  hostPhase = HostRecover & !Busy()
==>
begin
  if HostReadsEpochWhenIdle then
    seenEpoch := epoch;
  endif;
  ClearStatus();
  if seenEpoch = 0 then
    pc := 0;
  else
    pc := 10;
  endif;
  hostPhase := HostSend;
end;

-- Engine pops the head command
rule "engine pops"
  fifoCount > 0 & !draining & isundefined(held.op)
  & (CommandError() & HaltOnError
     | fifo[0].op = OpData | fifo[0].op = OpBad
     | fifo[0].op = OpFlip & !FlipWaitsSlot
     | !bus.busy | EngineHoldsCommand)
==>
var
  command: Command;
begin
  command := fifo[0];
  Pop();

  if CommandError() & HaltOnError then
    discarded := true;
  elsif command.op = OpData then
    staging[command.word] := command.tag;
  elsif command.op = OpBad then
    invalid := true;
  elsif !bus.busy | command.op = OpFlip & !FlipWaitsSlot then
    Start(command);
  else
    held := command;
  endif;
end;

-- Engine starts a held command once the bus is free
rule "engine starts held command"
  !isundefined(held.op) & !bus.busy & !draining
==>
begin
  Start(held);
  undefine held;
end;

-- Slot marker reaches the target table
rule "slot lands"
  bus.busy & !bus.landed
==>
var
  before: NodeEntry;
  after: NodeEntry;
begin
  if bus.op = OpRead then
    if readValid then
      error "read-back captured with no READ outstanding";
    endif;
    readBack := node[bus.index];
    if bus.newest | !ReadValidOnLastRead then
      readValid := true;
    endif;
  elsif bus.table = TableRule then
    if bus.words[0] != bus.tag then
      error "rule written with a stale or zeroed word";
    endif;
    if bus.epoch = epoch then
      error "rule write lands in the current epoch";
    endif;
    ruleCopy[bus.epoch] := 2;
  else
    if bus.words[0] != bus.tag | bus.words[1] != bus.tag then
      error "node written with a stale or half-staged word";
    endif;
    before := node[bus.index];
    after := TagEntry(bus.tag);
    if NodeView(before, epoch) != NodeView(after, epoch) then
      error "node write changes the current epoch";
    endif;
    node[bus.index] := after;
  endif;
  bus.landed := true;
end;

-- Bus is released once the marker has passed every table
rule "slot releases"
  bus.busy & bus.landed
==>
begin
  undefine bus;
  bus.busy := false;
end;

-- Drain ends and the flop-held copies retire
rule "drain ends"
  draining
==>
begin
  ruleCopy[1 - epoch] := ruleCopy[epoch];
  draining := false;
end;

invariant "fifo slots past the count are idle"
  forall i: FifoIndex do
    i >= fifoCount -> isundefined(fifo[i].op)
  endforall;

liveness "update always completes"
  hostPhase = HostDone;
