-- Route update slots through the lookup walk

const
  AtVrf: 1;
  AtUpper: 2;
  AtRoute: 3;
  Addresses: 4;
  Vrfs: 1;
  FirstScenario: 1;
  LastScenario: 7;

  -- Protocol switches, each true as the block implements it
  OneSlotInFlight: true;
  OwnDefaultChild: true;
  ChildBeforeLink: true;
  MarkerAfterLoad: true;

  AddressBits: 3;
  Empty: 4;
  RouteEntries: 2;
  UpperEntries: 3;
  UpperBuckets: 2;
  RouteBuckets: 4;
  Hops: 7;
  NoRoute: 0;
  NoVrf: 8;
  StepsMax: 7;
  PrefixCount: 15;

type
  Stage: 0..AtRoute;
  AddressId: 0..Addresses - 1;
  Address: 0..7;
  Length: 0..AddressBits;
  EntryLength: 0..Empty;
  VrfId: 0..Vrfs - 1;
  Hop: 0..Hops;
  Answer: 0..NoVrf;
  PrefixId: 0..PrefixCount - 1;
  EntryIndex: 0..UpperEntries - 1;
  UpperIndex: 0..UpperBuckets - 1;
  BucketIndex: 0..RouteBuckets - 1;
  ScenarioId: FirstScenario..LastScenario;
  ScriptPc: 0..StepsMax;
  ChangeId: 0..2;
  Parity: 0..1;
  Age: 0..AtRoute + 1;

  Level: enum { LevelUpper, LevelRoute };
  TableId: enum { TableVrf, TableUpper, TableRoute };
  Target: enum { TargetUpper, TargetRoute, TargetDone };
  Kind: enum { KindKey, KindMarker };
  EnginePhase: enum { EngineIdle, EngineLoaded, EngineWaiting };

  -- Prefix bits are stored whole, left-aligned, in place of the suffix window
  Entry: record
    length: EntryLength;
    bits: Address;
    payload: Hop;
  end;

  Bucket: record
    pivot: Length;
    entries: array [EntryIndex] of Entry;
  end;

  VrfEntry: record
    valid: boolean;
    level: Level;
    index: BucketIndex;
  end;

  RouteSet: record
    valid: boolean;
    hops: array [PrefixId] of Hop;
  end;

  -- Age counts the cycles since the load and stops once a marker admitted
  -- after the load can reach the table
  SlotRegister: record
    pending: boolean;
    age: Age;
    index: BucketIndex;
    bucket: Bucket;
    vrfEntry: VrfEntry;
  end;

  Command: record
    table: TableId;
    index: BucketIndex;
    bucket: Bucket;
    vrfEntry: VrfEntry;
    change: ChangeId;
    first: boolean;
    last: boolean;
  end;

  -- A walk record is a key, a slot marker or a bubble (kind undefined)
  Walk: record
    kind: Kind;
    vrf: VrfId;
    address: AddressId;
    before: Answer;
    after: Answer;
    inWindow: boolean;
    parity: Parity;
    target: Target;
    index: BucketIndex;
    answer: Answer;
  end;

var
  scenario: ScenarioId;
  pipe: array [Stage] of Walk;
  slotCycle: boolean;
  keyReady: boolean;

  vrfTable: array [VrfId] of VrfEntry;
  upper: array [UpperIndex] of Bucket;
  route: array [BucketIndex] of Bucket;
  slots: array [TableId] of SlotRegister;

  engine: EnginePhase;
  pc: ScriptPc;
  loadedPc: ScriptPc;
  requestPc: ScriptPc;

  current: array [VrfId] of RouteSet;
  goal: RouteSet;
  changeVrf: VrfId;
  windowOpen: boolean;
  parity: Parity;
  switched: array [Parity] of array [VrfId] of array [AddressId] of boolean;

function Pow2(n: Length): 1..8;
begin
  switch n
  case 0: return 1;
  case 1: return 2;
  case 2: return 4;
  else return 8;
  endswitch;
end;

function AddressOf(a: AddressId): Address;
begin
  switch a
  case 0: return 0;
  case 1: return 4;
  case 2: return 6;
  else return 7;
  endswitch;
end;

-- Compare address bits from..length-1 with the entry's bits
function Covers(length: Length; bits: Address; address: Address;
                from: Length): boolean;
begin
  return (address / Pow2(AddressBits - length)) % Pow2(length - from)
         = (bits / Pow2(AddressBits - length)) % Pow2(length - from);
end;

function Matches(bucket: Bucket; e: EntryIndex; address: Address): boolean;
begin
  if bucket.entries[e].length = Empty then
    return false;
  elsif bucket.entries[e].length <= bucket.pivot then
    return true;
  else
    return Covers(bucket.entries[e].length, bucket.entries[e].bits, address,
                  bucket.pivot);
  endif;
end;

-- Index of the first matching entry, UpperEntries when none matches
function FirstMatch(bucket: Bucket; address: Address): 0..UpperEntries;
begin
  for e: EntryIndex do
    if Matches(bucket, e, address) then
      return e;
    endif;
  endfor;
  return UpperEntries;
end;

-- Reference answer, longest prefix match over the raw routes
function Lookup(routes: RouteSet; address: Address): Answer;
var
  answer: Answer;
  id: PrefixId;
begin
  if !routes.valid then
    return NoVrf;
  endif;
  answer := NoRoute;
  for length: Length do
    id := Pow2(length) - 1 + address / Pow2(AddressBits - length);
    if routes.hops[id] != 0 then
      answer := routes.hops[id];
    endif;
  endfor;
  return answer;
end;

procedure ClearRoutes(var routes: RouteSet; valid: boolean);
begin
  routes.valid := valid;
  for id: PrefixId do
    routes.hops[id] := 0;
  endfor;
end;

procedure AddRoute(var routes: RouteSet; length: Length; value: Address;
                   hop: Hop);
begin
  routes.hops[Pow2(length) - 1 + value] := hop;
end;

procedure ClearBucket(var bucket: Bucket; pivot: Length);
begin
  bucket.pivot := pivot;
  for e: EntryIndex do
    undefine bucket.entries[e];
    bucket.entries[e].length := Empty;
  endfor;
end;

-- Place an entry from the prefix's own length bits
procedure Place(var bucket: Bucket; e: EntryIndex; length: Length;
              value: Address; payload: Hop);
begin
  bucket.entries[e].length := length;
  bucket.entries[e].bits := value * Pow2(AddressBits - length);
  bucket.entries[e].payload := payload;
end;

procedure SetVrf(var entry: VrfEntry; valid: boolean; level: Level;
                 index: BucketIndex);
begin
  undefine entry;
  entry.valid := valid;
  if valid then
    entry.level := level;
    entry.index := index;
  endif;
end;

procedure BucketCommand(var command: Command; table: TableId;
                        index: BucketIndex; pivot: Length);
begin
  undefine command;
  command.table := table;
  command.index := index;
  ClearBucket(command.bucket, pivot);
end;

procedure VrfCommand(var command: Command; vrf: VrfId; valid: boolean;
                     level: Level; index: BucketIndex);
begin
  undefine command;
  command.table := TableVrf;
  command.index := vrf;
  SetVrf(command.vrfEntry, valid, level, index);
end;

procedure Mark(var command: Command; change: ChangeId; first: boolean;
               last: boolean);
begin
  command.change := change;
  command.first := first;
  command.last := last;
end;

-- Tree in place before each host sequence
procedure Initial(s: ScenarioId);
begin
  for v: VrfId do
    ClearRoutes(current[v], false);
    SetVrf(vrfTable[v], false, LevelUpper, 0);
  endfor;
  for u: UpperIndex do
    ClearBucket(upper[u], 0);
  endfor;
  for b: BucketIndex do
    ClearBucket(route[b], 0);
  endfor;

  -- Build the common base tree
  ClearRoutes(current[0], true);
  AddRoute(current[0], 0, 0, 1);
  AddRoute(current[0], 1, 1, 2);
  SetVrf(vrfTable[0], true, LevelUpper, 0);
  Place(upper[0], 0, 1, 1, 1);
  Place(upper[0], 1, 0, 0, 0);
  Place(route[0], 0, 0, 0, 1);
  route[1].pivot := 1;
  Place(route[1], 0, 1, 1, 2);

  switch s
  case 2, 4:
    AddRoute(current[0], 2, 3, 3);
    Place(route[1], 0, 2, 3, 3);
    Place(route[1], 1, 1, 1, 2);
    if s = 4 & Vrfs = 2 then
      ClearRoutes(current[Vrfs - 1], true);
      AddRoute(current[Vrfs - 1], 0, 0, 1);
      AddRoute(current[Vrfs - 1], 1, 1, 6);
      if OwnDefaultChild then
        SetVrf(vrfTable[Vrfs - 1], true, LevelRoute, 3);
        Place(route[3], 0, 1, 1, 6);
        Place(route[3], 1, 0, 0, 1);
      else
        -- Default entry shares the other tree's default child
        SetVrf(vrfTable[Vrfs - 1], true, LevelUpper, 1);
        Place(upper[1], 0, 1, 1, 3);
        Place(upper[1], 1, 0, 0, 0);
        route[3].pivot := 1;
        Place(route[3], 0, 1, 1, 6);
      endif;
    endif;
  case 3:
    SetVrf(vrfTable[0], true, LevelRoute, 0);
    ClearBucket(upper[0], 0);
    ClearBucket(route[1], 0);
    Place(route[0], 0, 1, 1, 2);
    Place(route[0], 1, 0, 0, 1);
  case 5:
    AddRoute(current[0], 3, 7, 3);
    Place(upper[0], 0, 2, 3, 2);
    Place(upper[0], 1, 1, 1, 1);
    Place(upper[0], 2, 0, 0, 0);
    route[2].pivot := 2;
    Place(route[2], 0, 3, 7, 3);
    Place(route[2], 1, 1, 1, 2);
  case 6:
    AddRoute(current[0], 1, 1, 0);
    AddRoute(current[0], 3, 5, 4);
    AddRoute(current[0], 3, 7, 3);
    Place(upper[0], 0, 2, 3, 2);
    Place(upper[0], 1, 2, 2, 1);
    Place(upper[0], 2, 0, 0, 0);
    route[1].pivot := 2;
    Place(route[1], 0, 3, 5, 4);
    Place(route[1], 1, 0, 0, 1);
    route[2].pivot := 2;
    Place(route[2], 0, 3, 7, 3);
    Place(route[2], 1, 0, 0, 1);
  case 7:
    ClearRoutes(current[0], false);
    SetVrf(vrfTable[0], false, LevelUpper, 0);
    ClearBucket(upper[0], 0);
    ClearBucket(route[0], 0);
    ClearBucket(route[1], 0);
  else
  endswitch;
end;

-- Route set after each change
procedure Goal(s: ScenarioId; change: ChangeId; var routes: RouteSet);
begin
  ClearRoutes(routes, true);
  AddRoute(routes, 0, 0, 1);
  AddRoute(routes, 1, 1, 2);
  switch s
  case 1, 3:
    AddRoute(routes, 2, 3, 3);
  case 2:
    AddRoute(routes, 2, 3, 3);
    AddRoute(routes, 2, 2, 4);
  case 4:
    if change = 1 then
      AddRoute(routes, 1, 0, 5);
    endif;
  case 5:
    AddRoute(routes, 1, 1, 7);
    AddRoute(routes, 3, 7, 3);
  case 6:
    AddRoute(routes, 1, 1, 7);
    AddRoute(routes, 3, 5, 4);
    AddRoute(routes, 3, 7, 3);
  else
    if change = 1 then
      ClearRoutes(routes, true);
      AddRoute(routes, 0, 0, 5);
      AddRoute(routes, 2, 3, 6);
    elsif change = 2 then
      ClearRoutes(routes, false);
    endif;
  endswitch;
end;

function Steps(s: ScenarioId): ScriptPc;
begin
  switch s
  case 1: return 1;
  case 2: return 3;
  case 3: return 4;
  case 4: return 4;
  case 5: return 2;
  case 6: return 3;
  else return 7;
  endswitch;
end;

-- Host write sequence, one slot command per step
procedure Script(s: ScenarioId; step: ScriptPc; var c: Command);
var
  order: ScriptPc;
begin
  switch s
  case 1:
    -- Insert 11/2 into a bucket with room
    BucketCommand(c, TableRoute, 1, 1);
    Place(c.bucket, 0, 2, 3, 3);
    Place(c.bucket, 1, 1, 1, 2);
    Mark(c, 0, true, true);
  case 2:
    -- Split for 10/2, children before the link
    order := step;
    if !ChildBeforeLink then
      order := (step + 2) % 3;
    endif;
    switch order
    case 0:
      BucketCommand(c, TableRoute, 2, 2);
      Place(c.bucket, 0, 2, 3, 3);
    case 1:
      BucketCommand(c, TableRoute, 3, 2);
      Place(c.bucket, 0, 2, 2, 4);
    else
      BucketCommand(c, TableUpper, 0, 0);
      Place(c.bucket, 0, 2, 3, 2);
      Place(c.bucket, 1, 2, 2, 3);
      Place(c.bucket, 2, 0, 0, 0);
    endswitch;
    Mark(c, 0, step = 0, step = 2);
  case 3:
    -- Split of a full start bucket, new upper bucket linked by the VRF
    switch step
    case 0:
      BucketCommand(c, TableRoute, 1, 1);
      Place(c.bucket, 0, 2, 3, 3);
      Place(c.bucket, 1, 1, 1, 2);
      Mark(c, 0, true, false);
    case 1:
      BucketCommand(c, TableUpper, 0, 0);
      Place(c.bucket, 0, 1, 1, 1);
      Place(c.bucket, 1, 0, 0, 0);
      Mark(c, 0, false, false);
    case 2:
      VrfCommand(c, 0, true, LevelUpper, 0);
      Mark(c, 0, false, true);
    else
      BucketCommand(c, TableRoute, 0, 0);
      Place(c.bucket, 0, 0, 0, 1);
      Mark(c, 1, true, true);
    endswitch;
  case 4:
    -- Withdraw 11/2 and merge, then reuse the freed bucket for 0/1
    switch step
    case 0:
      BucketCommand(c, TableRoute, 2, 0);
      Place(c.bucket, 0, 1, 1, 2);
      Place(c.bucket, 1, 0, 0, 1);
      Mark(c, 0, true, false);
    case 1:
      BucketCommand(c, TableUpper, 0, 0);
      Place(c.bucket, 0, 0, 0, 2);
      Mark(c, 0, false, true);
    case 2:
      BucketCommand(c, TableRoute, 0, 1);
      Place(c.bucket, 0, 1, 0, 5);
      Mark(c, 1, true, false);
    else
      BucketCommand(c, TableUpper, 0, 0);
      Place(c.bucket, 0, 1, 0, 0);
      Place(c.bucket, 1, 0, 0, 2);
      Mark(c, 1, false, true);
    endswitch;
  case 5:
    -- Next hop of 1/1 in its own bucket and as a default
    if step = 0 then
      BucketCommand(c, TableRoute, 1, 1);
      Place(c.bucket, 0, 1, 1, 7);
    else
      BucketCommand(c, TableRoute, 2, 2);
      Place(c.bucket, 0, 3, 7, 3);
      Place(c.bucket, 1, 1, 1, 7);
    endif;
    Mark(c, 0, step = 0, step = 1);
  case 6:
    -- Short route 1/1 above two route buckets
    switch step
    case 0:
      BucketCommand(c, TableRoute, 2, 2);
      Place(c.bucket, 0, 3, 7, 3);
      Place(c.bucket, 1, 1, 1, 7);
    case 1:
      BucketCommand(c, TableRoute, 1, 2);
      Place(c.bucket, 0, 3, 5, 4);
      Place(c.bucket, 1, 1, 1, 7);
    else
      BucketCommand(c, TableRoute, 0, 0);
      Place(c.bucket, 0, 1, 1, 7);
      Place(c.bucket, 1, 0, 0, 1);
    endswitch;
    Mark(c, 0, step = 0, step = 2);
  else
    -- VRF created at the route level, replaced by an upper tree, removed
    switch step
    case 0:
      BucketCommand(c, TableRoute, 0, 0);
      Place(c.bucket, 0, 1, 1, 2);
      Place(c.bucket, 1, 0, 0, 1);
      Mark(c, 0, true, false);
    case 1:
      VrfCommand(c, 0, true, LevelRoute, 0);
      Mark(c, 0, false, true);
    case 2:
      BucketCommand(c, TableRoute, 1, 0);
      Place(c.bucket, 0, 0, 0, 5);
      Mark(c, 1, true, false);
    case 3:
      BucketCommand(c, TableRoute, 2, 2);
      Place(c.bucket, 0, 2, 3, 6);
      Mark(c, 1, false, false);
    case 4:
      BucketCommand(c, TableUpper, 0, 0);
      Place(c.bucket, 0, 2, 3, 2);
      Place(c.bucket, 1, 0, 0, 1);
      Mark(c, 1, false, false);
    case 5:
      VrfCommand(c, 0, true, LevelUpper, 0);
      Mark(c, 1, false, true);
    else
      VrfCommand(c, 0, false, LevelUpper, 0);
      Mark(c, 2, true, true);
    endswitch;
  endswitch;
end;

function WindowKeys(p: Parity): boolean;
begin
  for k: Stage do
    if !isundefined(pipe[k].kind) & pipe[k].kind = KindKey
       & pipe[k].inWindow & pipe[k].parity = p then
      return true;
    endif;
  endfor;
  return false;
end;

-- Stage at which a walk record reads or writes the table
function StageOf(table: TableId): Stage;
begin
  switch table
  case TableVrf: return AtVrf;
  case TableUpper: return AtUpper;
  else return AtRoute;
  endswitch;
end;

-- Marker passes a table and the pending slot register acts
procedure Land(table: TableId);
var
  afterLoad: boolean;
begin
  if slots[table].pending then
    -- Compare the marker's admission with the load
    afterLoad := slots[table].age > StageOf(table);

    -- The front end has no age check. Every marker reaches the VRF table
    -- first, so none older than the load can still be ahead of it.
    if table = TableVrf & !afterLoad then
      error "marker older than the load reached the VRF table";
    endif;

    if afterLoad | !MarkerAfterLoad then
      switch table
      case TableVrf:
        vrfTable[slots[table].index] := slots[table].vrfEntry;
      case TableUpper:
        upper[slots[table].index] := slots[table].bucket;
      else
        route[slots[table].index] := slots[table].bucket;
      endswitch;
      undefine slots[table];
      slots[table].pending := false;
      if engine = EngineWaiting then
        engine := EngineIdle;
      endif;
    endif;
  endif;
end;

procedure Finish(var key: Walk);
var
  address: Address;
begin
  address := AddressOf(key.address);
  if key.target = TargetRoute then
    if FirstMatch(route[key.index], address) = UpperEntries then
      key.answer := NoRoute;
    else
      key.answer := route[key.index].entries[
                      FirstMatch(route[key.index], address)].payload;
    endif;
  endif;

  -- Check against the route sets around the key
  if key.answer != key.before & key.answer != key.after then
    error "key answer belongs to neither the old nor the new route set";
  endif;
  if key.before != key.after then
    if key.answer = key.after then
      switched[key.parity][key.vrf][key.address] := true;
    elsif switched[key.parity][key.vrf][key.address] then
      error "address answers from the old route set after the new one";
    endif;
  endif;
end;

ruleset scenarioStart: ScenarioId do
startstate "tree built"
begin
  scenario := scenarioStart;
  undefine pipe;
  slotCycle := false;
  keyReady := true;
  for t: TableId do
    undefine slots[t];
    slots[t].pending := false;
  endfor;
  Initial(scenario);
  engine := EngineIdle;
  pc := 0;
  undefine loadedPc;
  undefine requestPc;
  undefine goal;
  undefine changeVrf;
  windowOpen := false;
  parity := 0;
  for p: Parity do
    for v: VrfId do
      for a: AddressId do
        switched[p][v][a] := false;
      endfor;
    endfor;
  endfor;
end;
endruleset;

ruleset keyAddress: 0..Addresses; keyVrf: VrfId; commandReady: boolean do
rule "clock"
  keyAddress < Addresses | keyVrf = 0
==>
var
  key: Walk;
  command: Command;
  address: Address;
  match: 0..UpperEntries;
  requestNext: boolean;
  wasIdle: boolean;
begin
  wasIdle := engine = EngineIdle;

  -- Read the VRF table or land its slot
  if !isundefined(pipe[AtVrf].kind) then
    if pipe[AtVrf].kind = KindMarker then
      Land(TableVrf);
    elsif !vrfTable[pipe[AtVrf].vrf].valid then
      pipe[AtVrf].target := TargetDone;
      pipe[AtVrf].answer := NoVrf;
    else
      if vrfTable[pipe[AtVrf].vrf].level = LevelUpper then
        pipe[AtVrf].target := TargetUpper;
      else
        pipe[AtVrf].target := TargetRoute;
      endif;
      pipe[AtVrf].index := vrfTable[pipe[AtVrf].vrf].index;
    endif;
  endif;

  -- Read an upper bucket or land its slot
  if !isundefined(pipe[AtUpper].kind) then
    if pipe[AtUpper].kind = KindMarker then
      Land(TableUpper);
    elsif pipe[AtUpper].target = TargetUpper then
      address := AddressOf(pipe[AtUpper].address);
      match := FirstMatch(upper[pipe[AtUpper].index], address);
      if match = UpperEntries then
        pipe[AtUpper].target := TargetDone;
        pipe[AtUpper].answer := NoRoute;
        undefine pipe[AtUpper].index;
      else
        pipe[AtUpper].target := TargetRoute;
        pipe[AtUpper].index :=
          upper[pipe[AtUpper].index].entries[match].payload;
      endif;
    endif;
  endif;

  -- Read a route bucket or land its slot, then retire the key
  if !isundefined(pipe[AtRoute].kind) then
    if pipe[AtRoute].kind = KindMarker then
      Land(TableRoute);
    else
      Finish(pipe[AtRoute]);
    endif;
  endif;

  -- Advance the walk
  for k: Stage do
    if k < AtRoute then
      pipe[AtRoute - k] := pipe[AtRoute - k - 1];
    endif;
  endfor;
  undefine pipe[0];

  -- Send a slot marker or admit a key
  if slotCycle then
    if keyAddress < Addresses & keyReady then
      error "key admitted in a slot cycle";
    endif;
    Script(scenario, requestPc, command);
    pipe[0].kind := KindMarker;
    if command.first then
      parity := 1 - parity;
      if WindowKeys(parity) then
        error "keys of two changes back share a window";
      endif;
      for v: VrfId do
        for a: AddressId do
          switched[parity][v][a] := false;
        endfor;
      endfor;
      -- Every host sequence changes VRF 0
      changeVrf := 0;
      Goal(scenario, command.change, goal);
      windowOpen := true;
    endif;
    if command.last then
      current[changeVrf] := goal;
      undefine goal;
      undefine changeVrf;
      windowOpen := false;
    endif;
    undefine requestPc;
  elsif keyAddress < Addresses & keyReady then
    undefine key;
    key.kind := KindKey;
    key.vrf := keyVrf;
    key.address := keyAddress;
    key.before := Lookup(current[keyVrf], AddressOf(keyAddress));
    key.after := key.before;
    key.inWindow := false;
    if windowOpen & keyVrf = changeVrf then
      key.after := Lookup(goal, AddressOf(keyAddress));
      key.inWindow := true;
      key.parity := parity;
    endif;
    pipe[0] := key;
  endif;

  -- Age the pending slot registers
  for t: TableId do
    if slots[t].pending & slots[t].age <= StageOf(t) then
      slots[t].age := slots[t].age + 1;
    endif;
  endfor;

  -- Request the slot of the loaded command
  requestNext := false;
  if engine = EngineLoaded then
    requestNext := true;
    requestPc := loadedPc;
    undefine loadedPc;
    if OneSlotInFlight then
      engine := EngineWaiting;
    else
      engine := EngineIdle;
    endif;

  -- Load the next command into its table's slot register
  elsif wasIdle & engine = EngineIdle & commandReady & pc < Steps(scenario) then
    Script(scenario, pc, command);
    if slots[command.table].pending then
      error "slot register reloaded before its marker passed";
    endif;
    slots[command.table].pending := true;
    slots[command.table].age := 0;
    slots[command.table].index := command.index;
    if command.table = TableVrf then
      slots[command.table].vrfEntry := command.vrfEntry;
    else
      slots[command.table].bucket := command.bucket;
    endif;
    loadedPc := pc;
    pc := pc + 1;
    engine := EngineLoaded;
  endif;

  -- Plan the next cycle
  slotCycle := requestNext;
  keyReady := !requestNext;

  -- Clear the switch record of a window with no key left
  for p: Parity do
    if !(windowOpen & p = parity) & !WindowKeys(p) then
      for v: VrfId do
        for a: AddressId do
          switched[p][v][a] := false;
        endfor;
      endfor;
    endif;
  endfor;
end;
endruleset;

invariant "at most one slot register pending"
  OneSlotInFlight ->
    (slots[TableVrf].pending & !slots[TableUpper].pending
                             & !slots[TableRoute].pending)
    | (!slots[TableVrf].pending & (!slots[TableUpper].pending
                                   | !slots[TableRoute].pending));

liveness "host sequence completes"
  pc = Steps(scenario) & engine = EngineIdle & !windowOpen;
