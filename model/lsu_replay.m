-- ============================================================================
-- lsu_replay.m : two harts under value-based load replay
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  HART_COUNT     : 2;
  PROGRAM_LENGTH : 4;
  WINDOW         : 3;
  LOCATION_COUNT : 3;
  VALUE_MAX      : 2;
  NODE_COUNT     : HART_COUNT * PROGRAM_LENGTH;

  LOCATION_X : 0;
  LOCATION_Y : 1;
  LOCATION_Z : 2;

-- ============================================================================
-- Types
-- ============================================================================

type
  Hart      : 0..HART_COUNT-1;
  Slot      : 0..PROGRAM_LENGTH-1;
  Location  : 0..LOCATION_COUNT-1;
  Value     : 0..VALUE_MAX;
  Node      : 0..NODE_COUNT-1;
  CoIndex   : 0..NODE_COUNT;

  -- NODE_COUNT names the initial value, NODE_COUNT+1 means no candidate
  Source    : 0..NODE_COUNT+1;

  OpKind    : enum { NOP, LOAD, STORE, FENCE, SC_AQRL };
  Stage     : enum { WAITING, EXECUTED, DONE, BUFFERED, PERFORMED };
  LineState : enum { ABSENT, SHARED, OWNED };
  Mode      : enum { RVWMO, TSO };
  Filter    : enum { REPLAY_ALL, NO_REORDER, NUS_NRS, NUS_NRM };
  Variant   : enum { FIXED, EARLY_DECISION, SC_WITHOUT_LQ };
  Litmus    : enum { MP, MP_FENCE, SB, LB, CORR, TWO_PLUS_TWO_W, IRIW_TWO_HART,
                     FORWARD_RACE, REVIEW_CASE, WRITE_RESTORE, SC_ORDER };

  Op : record
    kind       : OpKind;
    location   : Location;
    value      : Value;
    stage      : Stage;
    reordered  : boolean;
    unresolved : boolean;
    snoop_seen : boolean;
    fill_seen  : boolean;
    decided    : boolean;
    replay_due : boolean;
    co_index   : CoIndex;
  end;

  HartState : record
    op   : array[Slot] of Op;
    line : array[Location] of LineState;
  end;

  Graph     : array[Node] of array[Node] of boolean;
  Choice    : array[Node] of Source;

-- ============================================================================
-- State
-- ============================================================================

var
  litmus   : Litmus;
  mode     : Mode;
  filter   : Filter;
  variant  : Variant;
  hart     : array[Hart] of HartState;
  memory   : array[Location] of Value;
  co_count : array[Location] of CoIndex;

-- ============================================================================
-- Program helpers
-- ============================================================================

procedure SetOp(h : Hart; i : Slot; k : OpKind; l : Location; v : Value);
begin
  hart[h].op[i].kind     := k;
  hart[h].op[i].location := l;
  if k = STORE | k = SC_AQRL then
    hart[h].op[i].value := v;
  end;
end;

procedure ClearDynamic(h : Hart; i : Slot);
begin
  alias o : hart[h].op[i] do
    o.stage := WAITING;
    if o.kind = LOAD then
      undefine o.value;
    end;
    undefine o.reordered;
    undefine o.unresolved;
    undefine o.snoop_seen;
    undefine o.fill_seen;
    undefine o.decided;
    undefine o.replay_due;
    undefine o.co_index;
  end;
end;

procedure LoadProgram(t : Litmus);
begin
  for h : Hart do
    for i : Slot do
      undefine hart[h].op[i];
      hart[h].op[i].kind := NOP;
    end;
  end;

  switch t
  case MP:
    SetOp(0, 0, STORE,   LOCATION_X, 1);
    SetOp(0, 1, STORE,   LOCATION_Y, 1);
    SetOp(1, 0, LOAD,    LOCATION_Y, 0);
    SetOp(1, 1, LOAD,    LOCATION_X, 0);
  case MP_FENCE:
    SetOp(0, 0, STORE,   LOCATION_X, 1);
    SetOp(0, 1, FENCE,   LOCATION_X, 0);
    SetOp(0, 2, STORE,   LOCATION_Y, 1);
    SetOp(1, 0, LOAD,    LOCATION_Y, 0);
    SetOp(1, 1, FENCE,   LOCATION_X, 0);
    SetOp(1, 2, LOAD,    LOCATION_X, 0);
  case SB:
    SetOp(0, 0, STORE,   LOCATION_X, 1);
    SetOp(0, 1, LOAD,    LOCATION_Y, 0);
    SetOp(1, 0, STORE,   LOCATION_Y, 1);
    SetOp(1, 1, LOAD,    LOCATION_X, 0);
  case LB:
    SetOp(0, 0, LOAD,    LOCATION_X, 0);
    SetOp(0, 1, STORE,   LOCATION_Y, 1);
    SetOp(1, 0, LOAD,    LOCATION_Y, 0);
    SetOp(1, 1, STORE,   LOCATION_X, 1);
  case CORR:
    SetOp(0, 0, STORE,   LOCATION_X, 1);
    SetOp(0, 1, STORE,   LOCATION_X, 2);
    SetOp(1, 0, LOAD,    LOCATION_X, 0);
    SetOp(1, 1, LOAD,    LOCATION_X, 0);
    SetOp(1, 2, LOAD,    LOCATION_X, 0);
  case TWO_PLUS_TWO_W:
    SetOp(0, 0, STORE,   LOCATION_X, 1);
    SetOp(0, 1, STORE,   LOCATION_Y, 2);
    SetOp(1, 0, STORE,   LOCATION_Y, 1);
    SetOp(1, 1, STORE,   LOCATION_X, 2);
  case IRIW_TWO_HART:
    SetOp(0, 0, STORE,   LOCATION_X, 1);
    SetOp(0, 1, LOAD,    LOCATION_X, 0);
    SetOp(0, 2, LOAD,    LOCATION_Y, 0);
    SetOp(1, 0, STORE,   LOCATION_Y, 1);
    SetOp(1, 1, LOAD,    LOCATION_Y, 0);
    SetOp(1, 2, LOAD,    LOCATION_X, 0);
  case FORWARD_RACE:
    SetOp(0, 0, LOAD,    LOCATION_Y, 0);
    SetOp(0, 1, STORE,   LOCATION_X, 1);
    SetOp(0, 2, LOAD,    LOCATION_X, 0);
    SetOp(1, 0, STORE,   LOCATION_X, 2);
    SetOp(1, 1, STORE,   LOCATION_Y, 1);
  case REVIEW_CASE:
    SetOp(0, 0, LOAD,    LOCATION_Z, 0);
    SetOp(0, 1, LOAD,    LOCATION_X, 0);
    SetOp(0, 2, LOAD,    LOCATION_Y, 0);
    SetOp(1, 0, STORE,   LOCATION_X, 1);
    SetOp(1, 1, STORE,   LOCATION_Z, 1);
    SetOp(1, 2, STORE,   LOCATION_Y, 1);
    SetOp(1, 3, STORE,   LOCATION_X, 0);
  case WRITE_RESTORE:
    SetOp(0, 0, LOAD,    LOCATION_Y, 0);
    SetOp(0, 1, LOAD,    LOCATION_X, 0);
    SetOp(1, 0, STORE,   LOCATION_X, 1);
    SetOp(1, 1, STORE,   LOCATION_X, 0);
    SetOp(1, 2, STORE,   LOCATION_Y, 1);
  case SC_ORDER:
    SetOp(0, 0, SC_AQRL, LOCATION_X, 1);
    SetOp(0, 1, LOAD,    LOCATION_Y, 0);
    SetOp(1, 0, STORE,   LOCATION_Y, 1);
    SetOp(1, 1, FENCE,   LOCATION_X, 0);
    SetOp(1, 2, LOAD,    LOCATION_X, 0);
  end;

  for h : Hart do
    for i : Slot do
      if hart[h].op[i].kind != NOP then
        ClearDynamic(h, i);
      end;
    end;
  end;
end;

procedure Reset(t : Litmus);
begin
  LoadProgram(t);
  for h : Hart do
    for l : Location do
      hart[h].line[l] := ABSENT;
    end;
  end;
  for l : Location do
    memory[l]   := 0;
    co_count[l] := 0;
  end;
end;

-- ============================================================================
-- Queue views
-- ============================================================================

function IsStoreKind(k : OpKind) : boolean;
begin
  return k = STORE | k = SC_AQRL;
end;

function Retired(h : Hart; i : Slot) : boolean;
begin
  alias o : hart[h].op[i] do
    switch o.kind
    case NOP:     return true;
    case LOAD:    return o.stage = DONE;
    case STORE:   return o.stage = BUFFERED | o.stage = PERFORMED;
    case FENCE:   return o.stage = DONE;
    case SC_AQRL: return o.stage = DONE;
    end;
  end;
  return true;
end;

function InWindow(h : Hart; i : Slot) : boolean;
var first : 0..PROGRAM_LENGTH;
begin
  first := PROGRAM_LENGTH;
  for j : Slot do
    if first = PROGRAM_LENGTH & !Retired(h, j) then
      first := j;
    end;
  end;
  return i < first + WINDOW;
end;

function OlderRetired(h : Hart; i : Slot) : boolean;
begin
  return forall j : Slot do j >= i | Retired(h, j) end;
end;

function OlderStoresPerformed(h : Hart; i : Slot) : boolean;
begin
  return forall j : Slot do
    j >= i | !IsStoreKind(hart[h].op[j].kind)
           | hart[h].op[j].stage = PERFORMED | hart[h].op[j].stage = DONE
  end;
end;

-- An SC in the fixed design holds an LQ entry that stays unexecuted until the
-- head completes it, so younger loads count as reordered against it.
function InLoadQueue(k : OpKind) : boolean;
begin
  return k = LOAD | k = FENCE | (k = SC_AQRL & variant != SC_WITHOUT_LQ);
end;

function LqExecuted(h : Hart; j : Slot) : boolean;
begin
  alias o : hart[h].op[j] do
    if !InLoadQueue(o.kind) then
      return true;
    elsif o.kind = LOAD then
      return o.stage != WAITING;
    else
      return o.stage = DONE;
    end;
  end;
end;

function LqPassed(h : Hart; j : Slot) : boolean;
begin
  alias o : hart[h].op[j] do
    return !InLoadQueue(o.kind) | o.stage = DONE;
  end;
end;

function OlderLqExecuted(h : Hart; i : Slot) : boolean;
begin
  return forall j : Slot do j >= i | LqExecuted(h, j) end;
end;

function OlderLqPassed(h : Hart; i : Slot) : boolean;
begin
  return forall j : Slot do j >= i | LqPassed(h, j) end;
end;

function OlderStoreUnresolved(h : Hart; i : Slot) : boolean;
begin
  return exists j : Slot do
    j < i & IsStoreKind(hart[h].op[j].kind) & hart[h].op[j].stage = WAITING
  end;
end;

function OlderStoresBuffered(h : Hart; i : Slot) : boolean;
begin
  return forall j : Slot do
    j >= i | hart[h].op[j].kind != STORE
           | hart[h].op[j].stage = BUFFERED | hart[h].op[j].stage = PERFORMED
  end;
end;

-- ============================================================================
-- Load values
-- ============================================================================

-- Youngest older resolved store to the line that has not performed, or -1
function ForwardSlot(h : Hart; i : Slot) : -1..PROGRAM_LENGTH-1;
var found : -1..PROGRAM_LENGTH-1;
begin
  found := -1;
  for j : Slot do
    alias o : hart[h].op[j] do
      if j < i & IsStoreKind(o.kind) & o.location = hart[h].op[i].location
         & o.stage != WAITING & o.stage != PERFORMED & o.stage != DONE then
        found := j;
      end;
    end;
  end;
  return found;
end;

function NeedReplay(h : Hart; i : Slot) : boolean;
begin
  alias o : hart[h].op[i] do
    switch filter
    case REPLAY_ALL: return true;
    case NO_REORDER: return o.reordered | o.unresolved;
    case NUS_NRS:    return o.unresolved | (o.reordered & o.snoop_seen);
    case NUS_NRM:    return o.unresolved | (o.reordered & o.fill_seen);
    end;
  end;
  return true;
end;

-- Ordering pointer of the early design, deciding as soon as a load and every
-- older entry have executed
procedure AdvanceOrderPointer(h : Hart);
begin
  if variant = EARLY_DECISION then
    for i : Slot do
      alias o : hart[h].op[i] do
        if o.kind = LOAD & o.stage = EXECUTED & isundefined(o.decided)
           & OlderLqExecuted(h, i) then
          o.decided    := true;
          o.replay_due := NeedReplay(h, i);
          undefine o.reordered;
          undefine o.unresolved;
          undefine o.snoop_seen;
          undefine o.fill_seen;
        end;
      end;
    end;
  end;
end;

-- ============================================================================
-- Rule conditions
-- ============================================================================

-- A load forwards from its youngest older store in flight, waits on an SC in
-- flight, and otherwise needs its line
function ValueReady(h : Hart; i : Slot) : boolean;
var source : -1..PROGRAM_LENGTH-1;
begin
  source := ForwardSlot(h, i);
  if source >= 0 then
    return hart[h].op[source].kind = STORE;
  end;
  return hart[h].line[hart[h].op[i].location] != ABSENT;
end;

function LoadCanExecute(h : Hart; i : Slot) : boolean;
begin
  return hart[h].op[i].kind = LOAD & hart[h].op[i].stage = WAITING
         & InWindow(h, i) & ValueReady(h, i);
end;

function ReplayDue(h : Hart; i : Slot) : boolean;
begin
  if variant = EARLY_DECISION then
    return hart[h].op[i].replay_due;
  end;
  return NeedReplay(h, i);
end;

function ReplayValue(h : Hart; i : Slot) : Value;
var source : -1..PROGRAM_LENGTH-1;
begin
  source := ForwardSlot(h, i);
  if source >= 0 then
    return hart[h].op[source].value;
  end;
  return memory[hart[h].op[i].location];
end;

function LoadCanPass(h : Hart; i : Slot) : boolean;
begin
  if !(hart[h].op[i].kind = LOAD & hart[h].op[i].stage = EXECUTED
       & OlderLqPassed(h, i)) then
    return false;
  end;
  if variant = EARLY_DECISION & isundefined(hart[h].op[i].decided) then
    return false;
  end;
  return !ReplayDue(h, i) | (OlderStoresBuffered(h, i) & ValueReady(h, i));
end;

-- ============================================================================
-- Events seen by executed loads
-- ============================================================================

procedure SnoopLine(h : Hart; l : Location);
begin
  for i : Slot do
    alias o : hart[h].op[i] do
      if o.kind = LOAD & o.stage = EXECUTED & o.location = l & filter = NUS_NRS then
        o.snoop_seen := true;
      end;
    end;
  end;
end;

procedure FillSeen(h : Hart);
begin
  for i : Slot do
    alias o : hart[h].op[i] do
      if o.kind = LOAD & o.stage = EXECUTED & filter = NUS_NRM then
        o.fill_seen := true;
      end;
    end;
  end;
end;

-- A read fill downgrades an owner without an event, because the owner keeps
-- a readable copy
procedure ReadFill(h : Hart; l : Location);
begin
  hart[h].line[l] := SHARED;
  FillSeen(h);
  for r : Hart do
    if r != h & hart[r].line[l] = OWNED then
      hart[r].line[l] := SHARED;
    end;
  end;
end;

-- Write permission arrives as a fill and invalidates every other copy
procedure OwnFill(h : Hart; l : Location);
begin
  hart[h].line[l] := OWNED;
  FillSeen(h);
  for r : Hart do
    if r != h & hart[r].line[l] != ABSENT then
      hart[r].line[l] := ABSENT;
      SnoopLine(r, l);
    end;
  end;
end;

procedure PerformWrite(h : Hart; i : Slot);
begin
  alias o : hart[h].op[i] do
    memory[o.location]   := o.value;
    o.co_index           := co_count[o.location];
    co_count[o.location] := co_count[o.location] + 1;
  end;
end;

procedure Squash(h : Hart; i : Slot);
begin
  for j : Slot do
    if j > i & hart[h].op[j].kind != NOP then
      assert hart[h].op[j].stage = WAITING | hart[h].op[j].stage = EXECUTED
        "squash reaches a committed op";
      ClearDynamic(h, j);
    end;
  end;
end;

-- ============================================================================
-- Outcome check from the memory model definitions
-- ============================================================================

function NodeHart(n : Node) : Hart;
begin
  return n / PROGRAM_LENGTH;
end;

function NodeSlot(n : Node) : Slot;
begin
  return n % PROGRAM_LENGTH;
end;

function NodeKind(n : Node) : OpKind;
begin
  return hart[NodeHart(n)].op[NodeSlot(n)].kind;
end;

function NodeLoc(n : Node) : Location;
begin
  return hart[NodeHart(n)].op[NodeSlot(n)].location;
end;

function IsAccess(n : Node) : boolean;
begin
  return NodeKind(n) = LOAD | IsStoreKind(NodeKind(n));
end;

function ValidSource(n : Node; c : Source) : boolean;
begin
  if c = NODE_COUNT then
    return hart[NodeHart(n)].op[NodeSlot(n)].value = 0;
  elsif c > NODE_COUNT then
    return false;
  else
    return IsStoreKind(NodeKind(c)) & NodeLoc(c) = NodeLoc(n)
           & hart[NodeHart(c)].op[NodeSlot(c)].value
             = hart[NodeHart(n)].op[NodeSlot(n)].value;
  end;
end;

function NextSource(n : Node; start : Source) : Source;
var found : Source;
begin
  found := NODE_COUNT + 1;
  for c : Source do
    if found = NODE_COUNT + 1 & c >= start & ValidSource(n, c) then
      found := c;
    end;
  end;
  return found;
end;

function CoBefore(a : Source; b : Node) : boolean;
begin
  if a = NODE_COUNT then
    return true;
  end;
  return hart[NodeHart(a)].op[NodeSlot(a)].co_index
         < hart[NodeHart(b)].op[NodeSlot(b)].co_index;
end;

function FenceBetween(a : Node; b : Node) : boolean;
begin
  return exists k : Node do
    NodeHart(k) = NodeHart(a) & a < k & k < b & NodeKind(k) = FENCE
  end;
end;

function StoreBetween(a : Node; b : Node) : boolean;
begin
  return exists k : Node do
    NodeHart(k) = NodeHart(a) & a < k & k < b & IsStoreKind(NodeKind(k))
    & NodeLoc(k) = NodeLoc(a)
  end;
end;

-- Preserved program order of the mode for plain loads, stores, full fences
-- and SC.aqrl
function Preserved(a : Node; b : Node; choice : Choice) : boolean;
begin
  if FenceBetween(a, b) | NodeKind(a) = SC_AQRL | NodeKind(b) = SC_AQRL then
    return true;
  end;
  if mode = TSO then
    return !(NodeKind(a) = STORE & NodeKind(b) = LOAD);
  end;
  if NodeLoc(a) = NodeLoc(b) & IsStoreKind(NodeKind(b)) then
    return true;
  end;
  if NodeKind(a) = LOAD & NodeKind(b) = LOAD & NodeLoc(a) = NodeLoc(b)
     & !StoreBetween(a, b) & choice[a] != choice[b] then
    return true;
  end;
  return false;
end;

function Acyclic(g : Graph) : boolean;
var reach : Graph;
begin
  reach := g;
  for k : Node do
    for i : Node do
      for j : Node do
        if reach[i][k] & reach[k][j] then
          reach[i][j] := true;
        end;
      end;
    end;
  end;
  return forall n : Node do !reach[n][n] end;
end;

function Consistent(choice : Choice) : boolean;
var
  global_order : Graph;
  location     : Graph;
begin
  for a : Node do
    for b : Node do
      global_order[a][b] := false;
      location[a][b]     := false;
    end;
  end;

  -- program order
  for a : Node do
    for b : Node do
      if IsAccess(a) & IsAccess(b) & NodeHart(a) = NodeHart(b) & a < b then
        if Preserved(a, b, choice) then
          global_order[a][b] := true;
        end;
        if NodeLoc(a) = NodeLoc(b) then
          location[a][b] := true;
        end;
      end;
    end;
  end;

  -- read-from, coherence and from-read
  for r : Node do
    if NodeKind(r) = LOAD then
      if choice[r] != NODE_COUNT then
        location[choice[r]][r] := true;
        if NodeHart(choice[r]) != NodeHart(r) then
          global_order[choice[r]][r] := true;
        end;
      end;
      for w : Node do
        if IsStoreKind(NodeKind(w)) & NodeLoc(w) = NodeLoc(r)
           & choice[r] != w & CoBefore(choice[r], w) then
          global_order[r][w] := true;
          location[r][w]     := true;
        end;
      end;
    end;
  end;
  for a : Node do
    for b : Node do
      if IsStoreKind(NodeKind(a)) & IsStoreKind(NodeKind(b))
         & NodeLoc(a) = NodeLoc(b) & a != b & CoBefore(a, b) then
        global_order[a][b] := true;
        location[a][b]     := true;
      end;
    end;
  end;

  return Acyclic(location) & Acyclic(global_order);
end;

-- Some read-from choice among stores of equal value gives acyclic graphs
function Allowed() : boolean;
var
  choice : Choice;
  carry  : boolean;
  next   : Source;
begin
  for n : Node do
    if NodeKind(n) = LOAD then
      choice[n] := NextSource(n, 0);
      if choice[n] = NODE_COUNT + 1 then
        return false;
      end;
    else
      choice[n] := NODE_COUNT;
    end;
  end;

  while true do
    if Consistent(choice) then
      return true;
    end;
    carry := true;
    for n : Node do
      if carry & NodeKind(n) = LOAD then
        if choice[n] = NODE_COUNT then
          next := NODE_COUNT + 1;
        else
          next := NextSource(n, choice[n] + 1);
        end;
        if next != NODE_COUNT + 1 then
          choice[n] := next;
          carry     := false;
        else
          choice[n] := NextSource(n, 0);
        end;
      end;
    end;
    if carry then
      return false;
    end;
  end;
  return false;
end;

function AllDone() : boolean;
begin
  return forall h : Hart do forall i : Slot do
    Retired(h, i) & (hart[h].op[i].kind != STORE | hart[h].op[i].stage = PERFORMED)
  end end;
end;

function LoadValue(h : Hart; i : Slot) : Value;
begin
  return hart[h].op[i].value;
end;

-- ============================================================================
-- Start states
-- ============================================================================

ruleset t : Litmus; m : Mode; f : Filter do
  startstate "litmus"
    litmus  := t;
    mode    := m;
    filter  := f;
    variant := FIXED;
    Reset(t);
  end;
end;

startstate "decision at the ordering pointer"
  litmus  := REVIEW_CASE;
  mode    := TSO;
  filter  := NUS_NRS;
  variant := EARLY_DECISION;
  Reset(REVIEW_CASE);
end;

ruleset m : Mode do
  startstate "SC without an LQ entry"
    litmus  := SC_ORDER;
    mode    := m;
    filter  := NUS_NRS;
    variant := SC_WITHOUT_LQ;
    Reset(SC_ORDER);
  end;
end;

-- ============================================================================
-- Hart rules
-- ============================================================================

ruleset h : Hart; i : Slot do

  rule "load executes"
    LoadCanExecute(h, i)
  ==>
  var source : -1..PROGRAM_LENGTH-1;
  begin
    source := ForwardSlot(h, i);
    alias o : hart[h].op[i] do
      if source >= 0 then
        o.value := hart[h].op[source].value;
      else
        o.value := memory[o.location];
      end;
      o.stage := EXECUTED;
      if filter != REPLAY_ALL then
        o.reordered  := !OlderLqExecuted(h, i);
        o.unresolved := OlderStoreUnresolved(h, i);
      end;
      if filter = NUS_NRS then
        o.snoop_seen := false;
      end;
      if filter = NUS_NRM then
        o.fill_seen := false;
      end;
    end;
    AdvanceOrderPointer(h);
  end;

  rule "store address resolves"
    IsStoreKind(hart[h].op[i].kind) & hart[h].op[i].stage = WAITING
    & InWindow(h, i)
  ==>
  begin
    hart[h].op[i].stage := EXECUTED;
  end;

  rule "in-order check"
    LoadCanPass(h, i)
  ==>
  var value : Value;
  begin
    if !ReplayDue(h, i) then
      hart[h].op[i].stage := DONE;
      return;
    end;

    value := ReplayValue(h, i);
    -- A replay makes every younger executed load count as reordered, because
    -- the replayed value may be newer than theirs.
    if variant != EARLY_DECISION & filter != REPLAY_ALL then
      for j : Slot do
        if j > i & hart[h].op[j].kind = LOAD & hart[h].op[j].stage = EXECUTED then
          hart[h].op[j].reordered := true;
        end;
      end;
    end;

    if value != hart[h].op[i].value then
      hart[h].op[i].value := value;
      Squash(h, i);
    else
      cover "write and restore replays without a squash"
        litmus = WRITE_RESTORE & filter = NUS_NRS & hart[h].op[i].snoop_seen;
    end;
    hart[h].op[i].stage := DONE;
    AdvanceOrderPointer(h);
  end;

  rule "store commits"
    hart[h].op[i].kind = STORE & hart[h].op[i].stage = EXECUTED
    & OlderRetired(h, i)
  ==>
  begin
    hart[h].op[i].stage := BUFFERED;
  end;

  rule "store performs"
    hart[h].op[i].kind = STORE & hart[h].op[i].stage = BUFFERED
    & hart[h].line[hart[h].op[i].location] = OWNED
    & (mode = TSO -> OlderStoresPerformed(h, i))
    & (forall j : Slot do
         j >= i | !IsStoreKind(hart[h].op[j].kind)
                | hart[h].op[j].location != hart[h].op[i].location
                | hart[h].op[j].stage = PERFORMED | hart[h].op[j].stage = DONE
       end)
  ==>
  begin
    PerformWrite(h, i);
    hart[h].op[i].stage := PERFORMED;
  end;

  rule "fence completes at the head"
    hart[h].op[i].kind = FENCE & hart[h].op[i].stage = WAITING
    & OlderRetired(h, i) & OlderStoresPerformed(h, i)
  ==>
  begin
    hart[h].op[i].stage := DONE;
    AdvanceOrderPointer(h);
  end;

  rule "SC completes at the head"
    hart[h].op[i].kind = SC_AQRL & hart[h].op[i].stage = EXECUTED
    & OlderRetired(h, i) & OlderStoresPerformed(h, i)
    & hart[h].line[hart[h].op[i].location] = OWNED
  ==>
  begin
    PerformWrite(h, i);
    hart[h].op[i].stage := DONE;
    AdvanceOrderPointer(h);
  end;

end;

-- ============================================================================
-- Cache rules
-- ============================================================================

ruleset h : Hart; l : Location do

  rule "read fill"
    hart[h].line[l] = ABSENT
    & exists i : Slot do
        hart[h].op[i].kind = LOAD & hart[h].op[i].location = l
        & ((hart[h].op[i].stage = WAITING & InWindow(h, i))
           | hart[h].op[i].stage = EXECUTED)
        & ForwardSlot(h, i) < 0
      end
  ==>
  begin
    ReadFill(h, l);
  end;

  rule "write permission fill"
    hart[h].line[l] != OWNED
    & exists i : Slot do
        ((hart[h].op[i].kind = STORE & hart[h].op[i].stage = BUFFERED)
         | (hart[h].op[i].kind = SC_AQRL & hart[h].op[i].stage = EXECUTED
            & OlderRetired(h, i)))
        & hart[h].op[i].location = l
      end
  ==>
  begin
    OwnFill(h, l);
  end;

end;

rule "programs finish and restart"
  AllDone()
==>
begin
  Reset(litmus);
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "outcome allowed by the mode"
  (variant = FIXED & AllDone()) -> Allowed();

liveness "both programs finish"
  AllDone();

cover "review case: decision at the ordering pointer admits C=1 A=0 B=0"
  variant = EARLY_DECISION & AllDone()
  & LoadValue(0, 0) = 1 & LoadValue(0, 1) = 0 & LoadValue(0, 2) = 0
  & !Allowed();

cover "SC without an LQ entry admits the fenced SB outcome"
  variant = SC_WITHOUT_LQ & AllDone()
  & LoadValue(0, 1) = 0 & LoadValue(1, 2) = 0 & !Allowed();

cover "review case under the fixed rule ends C=1 A=0 B=1"
  variant = FIXED & litmus = REVIEW_CASE & mode = TSO & AllDone()
  & LoadValue(0, 0) = 1 & LoadValue(0, 1) = 0 & LoadValue(0, 2) = 1;

cover "SB relaxed outcome under TSO"
  variant = FIXED & litmus = SB & mode = TSO & AllDone()
  & LoadValue(0, 1) = 0 & LoadValue(1, 1) = 0;

cover "MP relaxed outcome under RVWMO"
  variant = FIXED & litmus = MP & mode = RVWMO & AllDone()
  & LoadValue(1, 0) = 1 & LoadValue(1, 1) = 0;

cover "2+2W relaxed outcome under RVWMO"
  variant = FIXED & litmus = TWO_PLUS_TWO_W & mode = RVWMO & AllDone()
  & memory[LOCATION_X] = 1 & memory[LOCATION_Y] = 1;
