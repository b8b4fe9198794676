-- ============================================================================
-- lsu_pipe.m : load pipe, replay and store buffer per cycle
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  STORE_COUNT   : 2;
  HOLD_CYCLES   : 2;
  RETRY_WAIT    : 2;
  BUSY_WAIT     : 2;
  REMOTE_WRITES : 1;
  VALUE_MAX     : 3;
  REMOTE_VALUE  : 3;
  LOCK_TIMEOUT  : 3;
  DEFER_LIMIT   : LOCK_TIMEOUT + 3;
  LOAD_COUNT    : 3;
  RUN_WRITES    : 2;
  RUN_FLUSHES   : 1;
  SQ_ENTRIES    : 3;
  CHUNK_MAX     : 11;
  LINE_CHUNKS   : 4;
  GRANULE_MAX   : 5;
  SET_COUNT     : 2;
  WAY_COUNT     : 2;
  TAG_MAX       : 2;
  SEQ_COUNT     : 8;
  OPTION_MAX    : 4;

-- ============================================================================
-- Types
-- ============================================================================

type
  Line        : enum { LINE_A, LINE_B };
  Value       : 0..VALUE_MAX;
  StoreId     : 0..STORE_COUNT-1;
  StoreChoice : 0..STORE_COUNT;
  Count       : 0..2;
  ValueSet    : array[Value] of boolean;

  Mode        : enum { RVWMO, TSO };
  Where       : enum { IN_SQ, IN_SB, RETIRED };
  SbState     : enum { SB_READY, SB_SENT, SB_REFUSED, SB_HOLD };
  Refusal     : enum { REFUSE_MISS, REFUSE_ORDER, REFUSE_BUSY };
  LoadPhase   : enum { LOAD_IDLE, LOAD_L1, LOAD_L2, LOAD_L3, LOAD_PARKED,
                       LOAD_EXECUTED, LOAD_CHECKED, LOAD_DONE };
  Search      : enum { SEARCH_NONE, SEARCH_FORWARD, SEARCH_WAIT };
  ParkCause   : enum { PARK_MISS, PARK_RETRY, PARK_TLB, PARK_STORE, PARK_PRED };
  ReplayPhase : enum { REPLAY_IDLE, REPLAY_SENT, REPLAY_WAIT_FILL };
  Scenario    : enum { PIPE, LR_SPIN, RUN, ACHK };
  Second      : enum { NO_SECOND, SECOND_A, SECOND_B, SECOND_A_PARTIAL };
  LockPhase   : enum { LOCK_IDLE, LOCK_READ, LOCK_HELD, LOCK_UNLOCK, LOCK_SC,
                       LOCK_DONE };
  HeadOp      : enum { HEAD_NONE, HEAD_LR, HEAD_SC };

  Store : record
    used      : boolean;
    line      : Line;
    value     : Value;
    partial   : boolean;
    resolved  : boolean;
    data      : boolean;
    committed : boolean;
    where     : Where;
    sb        : SbState;
    refusal   : Refusal;
    count     : Count;
    woken     : boolean;
    performed : boolean;
  end;

  StoreArray : array[StoreId] of Store;

  Load : record
    phase         : LoadPhase;
    read_hit      : boolean;
    read_data     : Value;
    tlb_hit       : boolean;
    search        : Search;
    forward_value : Value;
    wait_store    : StoreId;
    wait_data     : boolean;
    sb_hit        : boolean;
    sb_held       : boolean;
    sb_value      : Value;
    unresolved    : boolean;
    snoop         : boolean;
    window        : ValueSet;
    value         : Value;
    value_ok      : boolean;
    cause         : ParkCause;
    count         : Count;
    woken         : boolean;
  end;

  Replay : record
    phase     : ReplayPhase;
    count     : Count;
    sb_hit    : boolean;
    sb_held   : boolean;
    sb_value  : Value;
    read_hit  : boolean;
    read_data : Value;
    window    : ValueSet;
  end;

  Lock : record
    phase       : LockPhase;
    count       : Count;
    timer       : 0..LOCK_TIMEOUT;
    reservation : boolean;
    value_seen  : Value;
    locked      : boolean;
    deferred    : boolean;
    defer_age   : 0..DEFER_LIMIT+1;
  end;

  LoadId      : 0..LOAD_COUNT-1;
  LoadChoice  : 0..LOAD_COUNT;
  Version     : 0..RUN_WRITES;
  Filter      : enum { FILTER_SNOOP, FILTER_MISS, FILTER_NO_REORDER,
                       FILTER_ALL };
  RunPhase    : enum { RUN_WAIT, RUN_EXECUTED, RUN_CHECKED };
  ReadState   : enum { READ_NONE, READ_SENT, READ_DATA, READ_MISS,
                       READ_RETRY };
  Extra       : enum { EXTRA_NONE, EXTRA_BARRIER, EXTRA_FLUSH };
  Variant     : enum { VARIANT_PLAN, VARIANT_PASS_BARRIER, VARIANT_NO_HOLD };

  RunLoad : record
    line       : Line;
    phase      : RunPhase;
    value      : Value;
    value_ok   : boolean;
    reordered  : boolean;
    snoop      : boolean;
    filled     : boolean;
    replayed   : boolean;
    forced     : boolean;
    read       : ReadState;
    count      : Count;
    hit        : boolean;
    data       : Value;
    read_ok    : boolean;
    sb_hit     : boolean;
    sb_held    : boolean;
    sb_value   : Value;
    since      : Version;
  end;

  Run : record
    variant         : Variant;
    filter          : Filter;
    barrier         : boolean;
    barrier_done    : boolean;
    flushing        : boolean;
    store_version   : Version;
    pointer         : LoadChoice;
    squash_out      : boolean;
    squash_sent     : boolean;
    squashed        : LoadId;
    version         : Version;
    history         : array[Version] of array[Line] of Value;
    writes_left     : 0..RUN_WRITES;
    flushes_left    : 0..RUN_FLUSHES;
    broken          : boolean;
  end;

  -- Address check: 4-byte chunks, 8-byte granules, 16-byte lines
  Chunk       : 0..CHUNK_MAX;
  GranuleId   : 0..GRANULE_MAX;
  GranuleHalf : 0..1;
  SetId       : 0..SET_COUNT-1;
  WayId       : 0..WAY_COUNT-1;
  WayChoice   : 0..WAY_COUNT;
  Tag         : 0..TAG_MAX;
  SeqNumber   : 0..SEQ_COUNT-1;
  SeqStart    : 0..3;
  EntryId     : 0..SQ_ENTRIES-1;
  EntryChoice : 0..SQ_ENTRIES;
  Distance    : 0..SQ_ENTRIES;
  Half        : 0..1;
  Option      : 0..OPTION_MAX;
  Shape       : enum { SHAPE_CROSS, SHAPE_SPLIT, SHAPE_NEXT, SHAPE_FAR };
  CheckRule   : enum { CHECK_PLAN, CHECK_FENCE_UNNUMBERED, CHECK_YOUNGER_HALF,
                       CHECK_FIRST_PASS, CHECK_NO_WRAP_MARK, CHECK_COUNT_PASSES,
                       CHECK_EARLY };
  AddrPhase   : enum { ADDR_NONE, ADDR_HALF, ADDR_DONE };
  DrainPhase  : enum { DRAIN_NONE, DRAIN_HALF, DRAIN_LEFT };
  CheckPhase  : enum { CL_IDLE, CL_L1, CL_L2, CL_L2_HIGH, CL_L3, CL_PARKED,
                       CL_EXECUTED, CL_PASSED, CL_COMMITTED };

  SqEntry : record
    fence     : boolean;
    first     : Chunk;
    last      : Chunk;
    addr      : AddrPhase;
    committed : boolean;
    drain     : DrainPhase;
  end;

  SqArray : array[EntryId] of SqEntry;

  GranuleWay : record
    valid  : boolean;
    tag    : Tag;
    number : SeqNumber;
    mask   : array[GranuleHalf] of boolean;
  end;

  GranuleSet : record
    way           : array[WayId] of GranuleWay;
    evicted_valid : boolean;
    evicted       : SeqNumber;
    last          : WayId;
  end;

  GranuleTable : array[SetId] of GranuleSet;

  CheckedLoad : record
    phase           : CheckPhase;
    value           : array[Half] of Value;
    half_unresolved : array[Half] of boolean;
    half_distance   : array[Half] of Distance;
    wait_entry      : EntryChoice;
    unresolved      : boolean;
    distance        : Distance;
    wrap_seen       : boolean;
    wrapped         : boolean;
  end;

  AddressCheck : record
    form      : CheckRule;
    shape     : Shape;
    enabled   : boolean;
    seq_start : SeqNumber;
    seq       : SeqNumber;
    table     : GranuleTable;
    expect    : array[EntryId] of SeqNumber;
    memory    : array[Chunk] of Value;
    broken    : boolean;
  end;

  Cache : record
    memory      : array[Line] of Value;
    present     : array[Line] of boolean;
    mshr_valid  : boolean;
    mshr_line   : Line;
    mshr_named  : boolean;
    order_block : boolean;
    order_line  : Line;
    tlb_valid   : boolean;
    walk_valid  : boolean;
    walk_named  : boolean;
    remote_left : 0..REMOTE_WRITES;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  scenario   : Scenario;
  mode       : Mode;
  replay_all : boolean;
  predicted  : boolean;
  a_initial  : boolean;
  b_initial  : boolean;
  store      : StoreArray;
  load       : Load;
  replay     : Replay;
  cache      : Cache;
  lock       : Lock;
  run        : Run;
  run_load   : array[LoadId] of RunLoad;
  achk       : AddressCheck;
  sq         : SqArray;
  check_load : CheckedLoad;

-- ============================================================================
-- Helpers
-- ============================================================================

-- Expected value of line A, from the youngest own store not yet performed or
-- else from memory
function View() : Value;
var found : StoreChoice;
begin
  found := STORE_COUNT;
  for k : StoreId do
    if store[k].used & store[k].line = LINE_A & !store[k].performed then
      found := k;
    end;
  end;
  if found != STORE_COUNT then
    return store[found].value;
  end;
  return cache.memory[LINE_A];
end;

procedure ClearSet(var s : ValueSet);
begin
  for v : Value do
    s[v] := false;
  end;
end;

procedure ClearPass();
begin
  undefine load.read_hit;
  undefine load.read_data;
  undefine load.tlb_hit;
  undefine load.search;
  undefine load.forward_value;
  undefine load.wait_store;
  undefine load.wait_data;
  undefine load.sb_hit;
  undefine load.sb_held;
  undefine load.sb_value;
  undefine load.window;
end;

procedure ClearPark();
begin
  undefine load.cause;
  undefine load.count;
  undefine load.woken;
  undefine load.wait_store;
  undefine load.wait_data;
end;

procedure StartPass();
begin
  ClearPark();
  load.phase  := LOAD_L1;
  load.snoop  := false;
  ClearSet(load.window);
end;

procedure Park(c : ParkCause);
var keep_store : StoreId;
    keep_data  : boolean;
    has_store  : boolean;
begin
  has_store := c = PARK_STORE;
  if has_store then
    keep_store := load.wait_store;
    keep_data  := load.wait_data;
  end;
  ClearPass();
  undefine load.unresolved;
  undefine load.snoop;
  load.phase := LOAD_PARKED;
  load.cause := c;
  if has_store then
    load.wait_store := keep_store;
    load.wait_data  := keep_data;
  end;
end;

procedure Complete(v : Value);
begin
  load.value    := v;
  load.value_ok := load.window[v];
  load.phase    := LOAD_EXECUTED;
  ClearPass();
end;

function OlderStoresLeft() : boolean;
begin
  return forall k : StoreId do !store[k].used | store[k].where != IN_SQ end;
end;

function YoungestInSb(l : Line) : StoreChoice;
var found : StoreChoice;
begin
  found := STORE_COUNT;
  for k : StoreId do
    if store[k].used & store[k].where = IN_SB & store[k].line = l then
      found := k;
    end;
  end;
  return found;
end;

function CommitCandidate() : boolean;
begin
  for k : StoreId do
    if store[k].used & !store[k].committed then
      return store[k].resolved & store[k].data;
    end;
  end;
  return load.phase = LOAD_CHECKED;
end;

function AllDone() : boolean;
begin
  return load.phase = LOAD_DONE
         & forall k : StoreId do !store[k].used | store[k].where = RETIRED end;
end;

-- Wake refused entries, release held ones, take line write responses in
-- request order, insert the store leaving the SQ and pick one line write
procedure StoreBufferCycle(old_store : StoreArray; left_sq : StoreChoice;
                           fill : boolean);
var oldest   : StoreChoice;
    sent     : boolean;
    eligible : boolean;
begin
  -- wake refused entries, release held ones
  for k : StoreId do
    if old_store[k].used & old_store[k].where = IN_SB then
      if old_store[k].sb = SB_REFUSED & old_store[k].refusal != REFUSE_ORDER
         & !old_store[k].woken then
        if old_store[k].refusal = REFUSE_MISS then
          store[k].woken := fill;
        elsif old_store[k].refusal = REFUSE_BUSY then
          store[k].woken := fill | old_store[k].count = 1;
          if !store[k].woken then
            store[k].count := old_store[k].count - 1;
          end;
        end;
      elsif old_store[k].sb = SB_HOLD then
        if old_store[k].count = 1 then
          store[k].where := RETIRED;
          undefine store[k].sb;
          undefine store[k].count;
        else
          store[k].count := old_store[k].count - 1;
        end;
      end;
    end;
  end;

  -- line write responses in request order
  for k : StoreId do
    if old_store[k].used & old_store[k].where = IN_SB
       & old_store[k].sb = SB_SENT then
      if old_store[k].count = 2 then
        store[k].count := 1;
      else
        alias s : store[k] do
          if mode = TSO & cache.order_block & cache.order_line != s.line then
            s.sb      := SB_REFUSED;
            s.refusal := REFUSE_ORDER;
            undefine s.count;
            undefine s.woken;
          else
            if mode = TSO & cache.order_block then
              cache.order_block := false;
              undefine cache.order_line;
            end;
            if cache.present[s.line] then
              for j : StoreId do
                if j > k & store[j].used
                   & (mode = TSO | store[j].line = s.line) then
                  assert !store[j].performed "line writes perform out of order";
                end;
              end;
              cache.memory[s.line] := s.value;
              s.performed := true;
              s.sb        := SB_HOLD;
              s.count     := HOLD_CYCLES;
              undefine s.refusal;
              undefine s.woken;
            else
              s.sb    := SB_REFUSED;
              s.woken := false;
              if !cache.mshr_valid | cache.mshr_line = s.line then
                if !cache.mshr_valid then
                  cache.mshr_valid := true;
                  cache.mshr_line  := s.line;
                end;
                cache.mshr_named := true;
                s.refusal := REFUSE_MISS;
                undefine s.count;
              else
                s.refusal := REFUSE_BUSY;
                s.count   := BUSY_WAIT;
              end;
              if mode = TSO & !cache.order_block then
                cache.order_block := true;
                cache.order_line  := s.line;
              end;
            end;
          end;
        end;
      end;
    end;
  end;

  -- insert, then pick one line write
  if left_sq != STORE_COUNT then
    store[left_sq].where := IN_SB;
    store[left_sq].sb    := SB_READY;
  end;

  -- In TSO the oldest unsent entry goes first, so entries refused for order
  -- are sent again in age order right behind the oldest refused one.
  oldest := STORE_COUNT;
  sent   := false;
  for k : StoreId do
    if !sent & store[k].used & store[k].where = IN_SB
       & (store[k].sb = SB_READY | store[k].sb = SB_REFUSED) then
      eligible := store[k].sb = SB_READY
                  | (store[k].refusal = REFUSE_ORDER & oldest = STORE_COUNT)
                  | (store[k].refusal != REFUSE_ORDER & store[k].woken);
      -- An older entry for the same line must be acknowledged first, in
      -- both modes. In TSO the L1D lifts its order block on the next ordered
      -- write of the refused line, which must then be the refused entry.
      for j : StoreId do
        if j < k & store[j].used & store[j].where = IN_SB
           & store[j].line = store[k].line & store[j].sb != SB_HOLD then
          eligible := false;
        end;
      end;
      if eligible & (mode = RVWMO | oldest = STORE_COUNT) then
        store[k].sb    := SB_SENT;
        store[k].count := 2;
        undefine store[k].refusal;
        undefine store[k].woken;
        sent := true;
      end;
      if oldest = STORE_COUNT then
        oldest := k;
      end;
    end;
  end;
end;

-- ============================================================================
-- Start states
-- ============================================================================

procedure SetStore(k : StoreId; l : Line; v : Value; p : boolean);
begin
  store[k].used      := true;
  store[k].line      := l;
  store[k].value     := v;
  store[k].partial   := p;
  store[k].resolved  := false;
  store[k].data      := false;
  store[k].committed := false;
  store[k].where     := IN_SQ;
  store[k].performed := false;
end;

procedure ResetCache();
begin
  undefine cache;
  cache.memory[LINE_A]  := 0;
  cache.memory[LINE_B]  := 0;
  cache.present[LINE_A] := a_initial;
  cache.present[LINE_B] := b_initial;
  cache.mshr_valid      := false;
  cache.order_block     := false;
  cache.tlb_valid       := false;
  cache.walk_valid      := false;
  cache.remote_left     := REMOTE_WRITES;
end;

ruleset m : Mode; first : Line; second : Second; all : boolean; pred : boolean;
        a_present : boolean; b_present : boolean do
  startstate "one load behind one or two stores"
    scenario   := PIPE;
    undefine lock;
    mode       := m;
    replay_all := all;
    predicted  := pred;

    for k : StoreId do
      undefine store[k];
      store[k].used := false;
    end;
    SetStore(0, first, 1, false);
    if second = SECOND_A then
      SetStore(1, LINE_A, 2, false);
    elsif second = SECOND_B then
      SetStore(1, LINE_B, 2, false);
    elsif second = SECOND_A_PARTIAL then
      SetStore(1, LINE_A, 2, true);
    end;

    undefine load;
    load.phase := LOAD_IDLE;
    undefine replay;
    replay.phase := REPLAY_IDLE;
    undefine run;
    undefine run_load;
    undefine achk;
    undefine sq;
    undefine check_load;

    a_initial  := a_present;
    b_initial  := b_present;
    ResetCache();
  end;
end;

-- ============================================================================
-- One clock cycle
-- ============================================================================

ruleset issue : boolean; resolve : StoreChoice; arrive : StoreChoice;
        commit : boolean; remote : boolean; fill : boolean; walk : boolean do

  rule "cycle"
    scenario = PIPE
    & (issue -> load.phase = LOAD_IDLE)
    & (resolve != STORE_COUNT -> (store[resolve].used & !store[resolve].resolved))
    & (arrive != STORE_COUNT -> (store[arrive].used & !store[arrive].data))
    & (commit -> CommitCandidate())
    & (remote -> cache.remote_left > 0)
    & (fill -> (cache.mshr_valid & cache.mshr_named))
    & (walk -> (cache.walk_valid & cache.walk_named))
    & !AllDone()
  ==>
  var
    old_store  : StoreArray;
    old_load   : Load;
    old_replay : Replay;
    old_cache  : Cache;
    view_start : Value;
    invalidate : boolean;
    left_sq    : StoreChoice;
    found      : StoreChoice;
    unresolved : boolean;
    hit        : boolean;
    miss       : boolean;
    value      : Value;
  begin
    old_store  := store;
    old_load   := load;
    old_replay := replay;
    old_cache  := cache;
    view_start := View();

    -- ------------------------------------------------------------------------
    -- Store queue to store buffer, decided from registers
    -- ------------------------------------------------------------------------
    left_sq := STORE_COUNT;
    for k : StoreId do
      if left_sq = STORE_COUNT & old_store[k].used & old_store[k].where = IN_SQ then
        left_sq := k;
      end;
    end;
    if left_sq != STORE_COUNT then
      if !old_store[left_sq].committed then
        left_sq := STORE_COUNT;
      end;
    end;

    -- ------------------------------------------------------------------------
    -- Events of this cycle
    -- ------------------------------------------------------------------------

    -- invalidation reported in the cycle it takes effect
    invalidate := false;
    if remote then
      cache.remote_left    := cache.remote_left - 1;
      cache.memory[LINE_A] := REMOTE_VALUE;
      if cache.present[LINE_A] then
        cache.present[LINE_A] := false;
        invalidate            := true;
      end;
    end;

    if fill then
      cache.present[cache.mshr_line] := true;
      cache.mshr_valid := false;
      undefine cache.mshr_line;
      undefine cache.mshr_named;
    end;

    if walk then
      cache.tlb_valid  := true;
      cache.walk_valid := false;
      undefine cache.walk_named;
    end;

    if resolve != STORE_COUNT then
      store[resolve].resolved := true;
    end;
    if arrive != STORE_COUNT then
      store[arrive].data := true;
    end;

    -- the stamp was taken before this cycle's events, so they count
    if invalidate & (old_load.phase = LOAD_L1 | old_load.phase = LOAD_L2
                     | old_load.phase = LOAD_L3 | old_load.phase = LOAD_EXECUTED) then
      load.snoop := true;
    end;

    -- ------------------------------------------------------------------------
    -- Load pipe
    -- ------------------------------------------------------------------------
    switch old_load.phase

    case LOAD_IDLE:
      if issue then
        StartPass();
      end;

    case LOAD_L1:
      -- a read requested in an invalidation cycle misses
      load.read_hit := old_cache.present[LINE_A] & !invalidate;
      if load.read_hit then
        load.read_data := old_cache.memory[LINE_A];
      end;
      load.window[view_start] := true;
      load.phase := LOAD_L2;

    case LOAD_L2:
      load.window[view_start] := true;
      load.tlb_hit := old_cache.tlb_valid;
      if !old_cache.tlb_valid & !cache.walk_valid then
        cache.walk_valid := true;
        cache.walk_named := true;
      end;

      -- store queue search, with this cycle's resolves and data included
      found      := STORE_COUNT;
      unresolved := false;
      for k : StoreId do
        if old_store[k].used & old_store[k].where = IN_SQ then
          if !store[k].resolved then
            unresolved := true;
          elsif store[k].line = LINE_A then
            found := k;
          end;
        end;
      end;
      load.unresolved := unresolved;
      if found = STORE_COUNT then
        load.search := SEARCH_NONE;
      elsif store[found].partial then
        -- a store covering only part of the load is waited out of the SQ
        load.search     := SEARCH_WAIT;
        load.wait_store := found;
        load.wait_data  := false;
      elsif store[found].data then
        load.search        := SEARCH_FORWARD;
        load.forward_value := store[found].value;
      else
        load.search     := SEARCH_WAIT;
        load.wait_store := found;
        load.wait_data  := true;
      end;

      -- store buffer search
      found := STORE_COUNT;
      for k : StoreId do
        if old_store[k].used & old_store[k].where = IN_SB
           & old_store[k].line = LINE_A then
          found := k;
        end;
      end;
      load.sb_hit := found != STORE_COUNT;
      if load.sb_hit then
        load.sb_value := old_store[found].value;
        load.sb_held  := old_store[found].sb = SB_HOLD;
      end;
      load.phase := LOAD_L3;

    case LOAD_L3:
      load.window[view_start] := true;
      load.window[View()]     := true;

      if !old_load.tlb_hit then
        -- walk-done comes strictly after the miss response, at the earliest now
        Park(PARK_TLB);
        load.woken := walk;

      elsif predicted & old_store[0].where = IN_SQ & !old_store[0].resolved then
        Park(PARK_PRED);
        load.woken := resolve = 0 | left_sq = 0;

      elsif old_load.search = SEARCH_WAIT then
        Park(PARK_STORE);
        if load.wait_data then
          load.woken := old_store[load.wait_store].data | arrive = load.wait_store;
        else
          load.woken := old_store[load.wait_store].where != IN_SQ
                        | left_sq = load.wait_store;
        end;

      elsif old_load.search = SEARCH_FORWARD then
        Complete(old_load.forward_value);

      -- Bytes of an acknowledged entry complete a read only with an L1D hit,
      -- because a remote write after the acknowledge makes the read miss.
      elsif old_load.sb_hit
            & (!old_load.sb_held | old_load.read_hit) then
        Complete(old_load.sb_value);

      elsif old_load.read_hit then
        Complete(old_load.read_data);

      else
        -- The L1D answers retry when its one MSHR holds another line, and for
        -- a line filled since the request, because a miss response must never
        -- name an MSHR whose fill has been seen.
        miss := !cache.present[LINE_A]
                & (!cache.mshr_valid | cache.mshr_line = LINE_A);
        if miss then
          if !cache.mshr_valid then
            cache.mshr_valid := true;
            cache.mshr_line  := LINE_A;
          end;
          cache.mshr_named := true;
          Park(PARK_MISS);
          load.woken := false;
        else
          Park(PARK_RETRY);
          load.count := RETRY_WAIT;
          load.woken := fill;
        end;
      end;

    case LOAD_PARKED:
      if old_load.woken then
        StartPass();
      else
        switch old_load.cause
        case PARK_MISS:
          load.woken := fill;
        case PARK_RETRY:
          load.woken := fill | old_load.count = 1;
          if !load.woken then
            load.count := old_load.count - 1;
          end;
        case PARK_TLB:
          load.woken := walk;
        case PARK_STORE:
          if old_load.wait_data then
            load.woken := arrive = old_load.wait_store;
          else
            load.woken := left_sq = old_load.wait_store;
          end;
        case PARK_PRED:
          load.woken := resolve = 0 | left_sq = 0;
        end;
      end;

    case LOAD_EXECUTED:
      if !(replay_all | old_load.unresolved) then
        load.phase := LOAD_CHECKED;
        undefine load.unresolved;
        undefine load.snoop;
      end;

    else
    end;

    -- ------------------------------------------------------------------------
    -- Replay stage
    -- ------------------------------------------------------------------------
    if old_load.phase = LOAD_EXECUTED & (replay_all | old_load.unresolved) then
      switch old_replay.phase

      case REPLAY_IDLE:
        if OlderStoresLeft() then
          -- store buffer bytes are sampled in the request cycle
          found := YoungestInSb(LINE_A);
          replay.sb_hit := found != STORE_COUNT;
          if replay.sb_hit then
            replay.sb_value := old_store[found].value;
            replay.sb_held  := old_store[found].sb = SB_HOLD;
          end;
          replay.read_hit := old_cache.present[LINE_A] & !invalidate;
          if replay.read_hit then
            replay.read_data := old_cache.memory[LINE_A];
          end;
          ClearSet(replay.window);
          replay.window[view_start] := true;
          replay.phase := REPLAY_SENT;
          replay.count := 2;
        end;

      case REPLAY_SENT:
        replay.window[view_start] := true;
        if old_replay.count = 2 then
          replay.count := 1;
        else
          replay.window[View()] := true;
          hit := old_replay.read_hit | (old_replay.sb_hit & !old_replay.sb_held);
          if hit then
            if old_replay.sb_hit then
              value := old_replay.sb_value;
            else
              value := old_replay.read_data;
            end;
            -- a mismatch squashes and the load commits the replayed value
            cover "replay mismatch squashes" value != old_load.value;
            load.value    := value;
            load.value_ok := replay.window[value];
            load.phase    := LOAD_CHECKED;
            undefine load.unresolved;
            undefine load.snoop;
            undefine replay;
            replay.phase := REPLAY_IDLE;
          else
            miss := !cache.present[LINE_A]
                    & (!cache.mshr_valid | cache.mshr_line = LINE_A);
            undefine replay;
            if miss then
              if !cache.mshr_valid then
                cache.mshr_valid := true;
                cache.mshr_line  := LINE_A;
              end;
              cache.mshr_named := true;
              replay.phase := REPLAY_WAIT_FILL;
            else
              replay.phase := REPLAY_IDLE;
            end;
          end;
        end;

      case REPLAY_WAIT_FILL:
        if fill then
          replay.phase := REPLAY_IDLE;
        end;
      end;
    end;

    StoreBufferCycle(old_store, left_sq, fill);

    -- ------------------------------------------------------------------------
    -- Commit
    -- ------------------------------------------------------------------------
    if commit then
      found := STORE_COUNT;
      for k : StoreId do
        if found = STORE_COUNT & store[k].used & !store[k].committed then
          found := k;
        end;
      end;
      if found != STORE_COUNT then
        store[found].committed := true;
      else
        assert load.value_ok "load commits a stale value";
        load.phase := LOAD_DONE;
        undefine load.value_ok;
      end;
    end;
  end;
end;

rule "programs finish and restart"
  scenario = PIPE & AllDone()
==>
begin
  for k : StoreId do
    if store[k].used then
      store[k].resolved  := false;
      store[k].data      := false;
      store[k].committed := false;
      store[k].where     := IN_SQ;
      store[k].performed := false;
    end;
  end;
  undefine load;
  load.phase := LOAD_IDLE;
  undefine replay;
  replay.phase := REPLAY_IDLE;
  ResetCache();
end;

-- ============================================================================
-- LR spin on a locked line
-- ============================================================================

procedure ResetLock();
begin
  undefine lock;
  lock.phase           := LOCK_IDLE;
  lock.locked          := false;
  lock.deferred        := false;
  cache.memory[LINE_A] := 0;
  cache.remote_left    := REMOTE_WRITES;
end;

startstate "LR spin against a remote store"
  scenario := LR_SPIN;
  mode     := TSO;
  undefine replay_all;
  undefine predicted;
  undefine a_initial;
  undefine b_initial;
  for k : StoreId do
    undefine store[k];
    store[k].used := false;
  end;
  undefine load;
  load.phase := LOAD_IDLE;
  undefine replay;
  replay.phase := REPLAY_IDLE;
  undefine cache;
  undefine run;
  undefine run_load;
  undefine achk;
  undefine sq;
  undefine check_load;
  ResetLock();
end;

-- The L1D performs a deferred invalidation when the line is unlocked
procedure Unlock();
begin
  lock.locked := false;
  if lock.deferred then
    cache.memory[LINE_A] := REMOTE_VALUE;
    lock.reservation     := false;
    lock.deferred        := false;
    undefine lock.defer_age;
  end;
end;

ruleset next : HeadOp; remote : boolean do
  rule "lock cycle"
    scenario = LR_SPIN & lock.phase != LOCK_DONE
    & (remote -> cache.remote_left > 0)
    & (next != HEAD_NONE -> (lock.phase = LOCK_IDLE | lock.phase = LOCK_HELD))
    & (next = HEAD_SC -> lock.phase = LOCK_HELD)
  ==>
  var old : Lock;
  begin
    old := lock;

    -- remote store, deferred while the line is locked
    if remote then
      cache.remote_left := cache.remote_left - 1;
      if lock.locked then
        lock.deferred  := true;
        lock.defer_age := 0;
      else
        cache.memory[LINE_A] := REMOTE_VALUE;
        lock.reservation     := false;
      end;
    elsif old.deferred then
      if old.defer_age <= DEFER_LIMIT then
        lock.defer_age := old.defer_age + 1;
      end;
    end;

    switch old.phase

    case LOCK_IDLE:
      if next = HEAD_LR then
        lock.phase := LOCK_READ;
        lock.count := 2;
      end;

    case LOCK_READ:
      if old.count = 2 then
        lock.count := 1;
      else
        -- deferred invalidations are performed before a new lock is granted
        Unlock();
        lock.locked      := true;
        lock.value_seen  := cache.memory[LINE_A];
        lock.reservation := true;
        lock.timer       := LOCK_TIMEOUT;
        lock.phase       := LOCK_HELD;
        undefine lock.count;
      end;

    case LOCK_HELD:
      if old.timer = 1 | next = HEAD_LR then
        -- timeout or a new LR: unlock first, reservation cleared at the send
        lock.reservation := false;
        lock.phase       := LOCK_UNLOCK;
        lock.count       := 2;
        undefine lock.timer;
        undefine lock.value_seen;
      elsif next = HEAD_SC then
        lock.phase := LOCK_SC;
        lock.count := 2;
        undefine lock.timer;
      else
        lock.timer := old.timer - 1;
      end;

    case LOCK_UNLOCK:
      if old.count = 2 then
        lock.count := 1;
      else
        Unlock();
        lock.phase := LOCK_IDLE;
        undefine lock.count;
        undefine lock.reservation;
      end;

    case LOCK_SC:
      if old.count = 2 then
        lock.count := 1;
      else
        -- a locked line keeps write permission, so the unlocking write is done
        if old.reservation then
          assert cache.memory[LINE_A] = old.value_seen "SC loses a remote store";
          cache.memory[LINE_A] := 1;
        end;
        Unlock();
        lock.phase := LOCK_DONE;
        undefine lock.count;
        undefine lock.value_seen;
        undefine lock.reservation;
      end;

    else
    end;
  end;
end;

rule "LR spin restarts"
  scenario = LR_SPIN & lock.phase = LOCK_DONE
==>
begin
  ResetLock();
end;

-- ============================================================================
-- Pipelined replay of a run of loads
-- ============================================================================

-- Coherent value of a line for the loads, which are all younger than the store
function ViewOf(l : Line) : Value;
begin
  for k : StoreId do
    if store[k].used & store[k].line = l & !store[k].performed then
      return store[k].value;
    end;
  end;
  return cache.memory[l];
end;

function NeedOf(x : RunLoad) : boolean;
begin
  switch run.filter
  case FILTER_ALL:
    return true;
  case FILTER_NO_REORDER:
    return x.reordered | x.replayed;
  case FILTER_SNOOP:
    return (x.reordered | x.replayed) & x.snoop;
  case FILTER_MISS:
    return (x.reordered | x.replayed) & x.filled;
  end;
  return true;
end;

-- The value was current at some version since the request
function ReadOk(j : LoadId; v : Value) : boolean;
begin
  return exists t : Version do
    t >= run_load[j].since & t <= run.version
    & run.history[t][run_load[j].line] = v end;
end;

-- The committed values fit one order of the remote writes, in program order
-- and after the barrier
function OrderOk() : boolean;
var t     : Version;
    found : boolean;
begin
  t := 0;
  if run.barrier then
    t := run.store_version;
  end;
  for j : LoadId do
    found := false;
    for v : Version do
      if !found & v >= t & v <= run.version
         & run.history[v][run_load[j].line] = run_load[j].value then
        found := true;
        t     := v;
      end;
    end;
    if !found then
      return false;
    end;
  end;
  return true;
end;

procedure DropRead(j : LoadId);
begin
  alias x : run_load[j] do
    x.read := READ_NONE;
    undefine x.count;
    undefine x.hit;
    undefine x.data;
    undefine x.read_ok;
    undefine x.sb_hit;
    undefine x.sb_held;
    undefine x.sb_value;
    undefine x.since;
  end;
end;

procedure ClearLoad(j : LoadId);
var l : Line;
begin
  l := run_load[j].line;
  undefine run_load[j];
  run_load[j].line  := l;
  run_load[j].phase := RUN_WAIT;
end;

procedure CheckLoad(j : LoadId; v : Value; ok : boolean);
var l : Line;
begin
  if !ok then
    if run.variant = VARIANT_PLAN then
      error "a load passes the check with a stale value";
    end;
    run.broken := true;
  end;
  l := run_load[j].line;
  undefine run_load[j];
  run_load[j].line  := l;
  run_load[j].phase := RUN_CHECKED;
  run_load[j].value := v;
end;

procedure MarkReplayed(j : LoadId);
begin
  for k : LoadId do
    if k > j & run_load[k].phase = RUN_EXECUTED & run.filter != FILTER_ALL then
      run_load[k].replayed := true;
    end;
  end;
end;

-- Every younger load loses its read, and the pointer goes back to j
procedure Rewind(j : LoadId);
begin
  run.pointer        := j;
  run_load[j].forced := true;
  for k : LoadId do
    if k > j & run_load[k].phase = RUN_EXECUTED then
      DropRead(k);
      run_load[k].forced := false;
    end;
  end;
end;

procedure RemoveFrom(j : LoadId);
begin
  for k : LoadId do
    if k >= j then
      ClearLoad(k);
    end;
  end;
  if run.pointer > j then
    run.pointer := j;
  end;
  if run.squash_out & j = run.squashed + 1 then
    run.squash_out := false;
    undefine run.squash_sent;
    undefine run.squashed;
  end;
end;

function StoresLeftSq() : boolean;
begin
  return forall k : StoreId do !store[k].used | store[k].where != IN_SQ end;
end;

function RunDone() : boolean;
begin
  return (forall j : LoadId do run_load[j].phase = RUN_CHECKED end)
         & (forall k : StoreId do !store[k].used | store[k].where = RETIRED end)
         & (!run.barrier | run.barrier_done)
         & !run.squash_out;
end;

function CheckedOdd() : boolean;
var odd : boolean;
begin
  odd := false;
  for j : LoadId do
    if run_load[j].phase = RUN_CHECKED then
      odd := !odd;
    end;
  end;
  return odd;
end;

procedure StartRun();
begin
  for j : LoadId do
    ClearLoad(j);
  end;
  for k : StoreId do
    if store[k].used then
      store[k].resolved  := true;
      store[k].data      := true;
      store[k].committed := false;
      store[k].where     := IN_SQ;
      store[k].performed := false;
      undefine store[k].sb;
      undefine store[k].refusal;
      undefine store[k].count;
      undefine store[k].woken;
    end;
  end;
  a_initial := true;
  b_initial := true;
  ResetCache();
  cache.remote_left := 0;

  run.barrier_done := false;
  undefine run.store_version;
  run.pointer      := 0;
  run.squash_out   := false;
  undefine run.squash_sent;
  undefine run.squashed;
  run.version      := 0;
  undefine run.history;
  for l : Line do
    run.history[0][l] := ViewOf(l);
  end;
  run.writes_left  := RUN_WRITES;
  if run.flushing then
    run.flushes_left := RUN_FLUSHES;
  else
    run.flushes_left := 0;
  end;
  run.broken       := false;
end;

ruleset variant : Variant; filter : Filter; extra : Extra;
        with_store : boolean; first : Line; second : Line; third : Line do
  startstate "pipelined replay of three loads"
    scenario := RUN;
    mode     := RVWMO;
    undefine achk;
    undefine sq;
    undefine check_load;
    undefine replay_all;
    undefine predicted;
    undefine lock;
    undefine load;
    load.phase := LOAD_IDLE;
    undefine replay;
    replay.phase := REPLAY_IDLE;

    for k : StoreId do
      undefine store[k];
      store[k].used := false;
    end;
    if with_store then
      SetStore(0, LINE_A, 2, false);
    end;

    -- Combinations left out repeat another start state. The store runs under
    -- the default filter and replay-all, the barrier under the default
    -- filter, flushes under replay-all without the store, and the earlier
    -- rules only where they show their fault.
    undefine run;
    run.filter := filter;
    if with_store & (filter = FILTER_MISS | filter = FILTER_NO_REORDER) then
      run.filter := FILTER_SNOOP;
    end;
    run.barrier  := extra = EXTRA_BARRIER & with_store
                    & (run.filter = FILTER_SNOOP
                       | variant = VARIANT_PASS_BARRIER);
    run.flushing := extra = EXTRA_FLUSH & !with_store & filter = FILTER_ALL;
    run.variant  := variant;
    if !((variant = VARIANT_PASS_BARRIER & run.barrier
          & run.filter = FILTER_ALL)
         | (variant = VARIANT_NO_HOLD & extra = EXTRA_NONE & !with_store
            & filter = FILTER_ALL)) then
      run.variant := VARIANT_PLAN;
    end;

    -- without the store the two lines are interchangeable
    run_load[0].line := first;
    run_load[1].line := second;
    run_load[2].line := third;
    if !with_store & first = LINE_B then
      for j : LoadId do
        if run_load[j].line = LINE_A then
          run_load[j].line := LINE_B;
        else
          run_load[j].line := LINE_A;
        end;
      end;
    end;
    StartRun();
  end;
end;

ruleset exec : LoadChoice; remote : boolean; remote_line : Line;
        fill : boolean; commit : boolean; flush : LoadChoice;
        squash_flush : boolean do

  rule "replay run cycle"
    scenario = RUN
    & (exec != LOAD_COUNT -> run_load[exec].phase = RUN_WAIT)
    & (remote -> run.writes_left > 0)
    & (!remote -> remote_line = LINE_A)
    & (fill -> (cache.mshr_valid & cache.mshr_named))
    & (commit -> (store[0].used & store[0].resolved & !store[0].committed))
    & (flush != LOAD_COUNT -> (run.flushes_left > 0
                               & run_load[flush].phase != RUN_CHECKED))
    & (squash_flush -> (run.squash_out & run.squash_sent))
    & !RunDone()
  ==>
  var
    old_store  : StoreArray;
    old_load   : array[LoadId] of RunLoad;
    old_run    : Run;
    old_cache  : Cache;
    left_sq    : StoreChoice;
    invalidate : array[Line] of boolean;
    brought    : boolean;
    head       : LoadChoice;
    need       : boolean;
    moved      : boolean;
    value      : Value;
    miss       : boolean;
    found      : StoreChoice;
    target     : LoadChoice;
  begin
    old_store := store;
    old_load  := run_load;
    old_run   := run;
    old_cache := cache;

    left_sq := STORE_COUNT;
    if old_store[0].used & old_store[0].where = IN_SQ
       & old_store[0].committed then
      left_sq := 0;
    end;

    -- ------------------------------------------------------------------------
    -- Early execution and the events of this cycle
    -- ------------------------------------------------------------------------

    -- An early load takes its value in one step, and a line it brings in
    -- counts as a fill. The store has resolved, so it forwards.
    brought := false;
    if exec != LOAD_COUNT then
      alias x : run_load[exec] do
        x.phase    := RUN_EXECUTED;
        x.value    := ViewOf(x.line);
        x.value_ok := true;
        x.forced   := false;
        DropRead(exec);

        -- only the flags that the filter reads are kept
        if run.filter != FILTER_ALL then
          x.reordered  := (exists j : LoadId do
                             j < exec & old_load[j].phase = RUN_WAIT end)
                          | (run.barrier & !old_run.barrier_done);
          x.replayed   := false;
        end;
        if run.filter = FILTER_SNOOP then
          x.snoop := false;
        end;
        if run.filter = FILTER_MISS then
          x.filled := false;
        end;
        if !old_cache.present[x.line] then
          cache.present[x.line] := true;
          brought := true;
        end;
      end;
    end;

    -- remote write, reported as an invalidation in the cycle it takes effect
    for l : Line do
      invalidate[l] := false;
    end;
    if remote then
      run.writes_left := run.writes_left - 1;
      if cache.memory[remote_line] = 1 then
        cache.memory[remote_line] := 0;
      else
        cache.memory[remote_line] := 1;
      end;
      if cache.present[remote_line] then
        cache.present[remote_line] := false;
        invalidate[remote_line]    := true;
      end;
      run.version := run.version + 1;
      for l : Line do
        run.history[run.version][l] := ViewOf(l);
      end;
    end;

    if fill then
      cache.present[cache.mshr_line] := true;
      cache.mshr_valid := false;
      undefine cache.mshr_line;
      undefine cache.mshr_named;
    end;

    -- stamps are taken before this cycle's events, so these count
    for j : LoadId do
      if run_load[j].phase = RUN_EXECUTED then
        if run.filter = FILTER_SNOOP & invalidate[run_load[j].line] then
          run_load[j].snoop := true;
        end;
        if run.filter = FILTER_MISS & (fill | brought) then
          run_load[j].filled := true;
        end;
      end;
    end;

    -- ------------------------------------------------------------------------
    -- Replay read responses, two cycles after the request
    -- ------------------------------------------------------------------------
    for j : LoadId do
      alias x : run_load[j] do
        if old_load[j].phase = RUN_EXECUTED & old_load[j].read = READ_SENT then
          if old_load[j].count = 2 then
            x.count := 1;
          elsif old_load[j].hit
                | (old_load[j].sb_hit & !old_load[j].sb_held) then
            -- held bytes of an acknowledged entry count only with a hit
            if old_load[j].sb_hit then
              x.data := old_load[j].sb_value;
            end;
            x.read    := READ_DATA;
            x.read_ok := ReadOk(j, x.data);
            undefine x.count;
            undefine x.hit;
            undefine x.sb_hit;
            undefine x.sb_held;
            undefine x.sb_value;
            undefine x.since;
          else
            miss := !cache.present[x.line]
                    & (!cache.mshr_valid | cache.mshr_line = x.line);
            DropRead(j);
            if miss then
              if !cache.mshr_valid then
                cache.mshr_valid := true;
                cache.mshr_line  := x.line;
              end;
              cache.mshr_named := true;
              x.read := READ_MISS;
            else
              x.read  := READ_RETRY;
              x.count := RETRY_WAIT;
            end;
          end;
        elsif old_load[j].phase = RUN_EXECUTED
              & old_load[j].read = READ_RETRY & old_load[j].count > 0 then
          if fill then
            x.count := 0;
          else
            x.count := old_load[j].count - 1;
          end;
        end;
      end;
    end;

    -- ------------------------------------------------------------------------
    -- In-order check, one load per cycle
    -- ------------------------------------------------------------------------
    head := LOAD_COUNT;
    for j : LoadId do
      if head = LOAD_COUNT & old_load[j].phase != RUN_CHECKED then
        head := j;
      end;
    end;

    moved := false;
    if head != LOAD_COUNT & old_load[head].phase = RUN_EXECUTED
       & head < old_run.pointer
       & (!old_run.squash_out | old_run.variant = VARIANT_NO_HOLD) then
      alias x : run_load[head] do
        need := old_load[head].forced | NeedOf(old_load[head]);

        switch x.read
        case READ_NONE:
          if !need then
            CheckLoad(head, x.value, x.value_ok);
          else
            cover "a load found at compare to need a read is read again" true;
            Rewind(head);
            moved := true;
          end;

        case READ_SENT:
          if !need then
            CheckLoad(head, x.value, x.value_ok);
          end;

        case READ_DATA:
          if !need then
            CheckLoad(head, x.value, x.value_ok);
          else
            value := x.data;
            if value != x.value then
              if old_run.squash_out then
                if run.variant = VARIANT_PLAN then
                  error "a second squash while one is outstanding";
                end;
                run.broken := true;
              end;
              cover "a mismatch squashes with a younger load in the queue"
                head + 1 < LOAD_COUNT;
              for k : LoadId do
                if k > head & run_load[k].phase = RUN_EXECUTED then
                  DropRead(k);
                  run_load[k].forced := false;
                end;
              end;
              CheckLoad(head, value, x.read_ok);
              run.pointer := head + 1;
              moved := true;
              if head + 1 < LOAD_COUNT then
                run.squash_out  := true;
                run.squash_sent := false;
                run.squashed    := head;
              end;
            else
              CheckLoad(head, value, x.read_ok);
            end;
          end;

        case READ_MISS, READ_RETRY:
          if !need then
            DropRead(head);
            CheckLoad(head, x.value, x.value_ok);
          else
            cover "a miss in a run sends younger reads again"
              exists k : LoadId do k > head & old_load[k].phase = RUN_EXECUTED
                & old_load[k].read != READ_NONE end;
            Rewind(head);
            moved := true;
          end;
        end;
      end;
    end;

    -- ------------------------------------------------------------------------
    -- Replay pointer, one load and one read per cycle
    -- ------------------------------------------------------------------------
    target := LOAD_COUNT;
    if !moved & old_run.pointer != LOAD_COUNT
          & (!old_run.squash_out | old_run.variant = VARIANT_NO_HOLD) then
      alias x : old_load[old_run.pointer] do
        if x.phase = RUN_EXECUTED
           & (forall j : LoadId do
                j >= old_run.pointer | old_load[j].phase != RUN_WAIT end)
           & (!run.barrier | old_run.barrier_done
              | run.variant = VARIANT_PASS_BARRIER)
           & StoresLeftSq()
           & (x.read = READ_MISS ->
                !(old_cache.mshr_valid & old_cache.mshr_line = x.line))
           & (x.read = READ_RETRY -> x.count = 0) then
          target := old_run.pointer;
          run.pointer := old_run.pointer + 1;
        end;
      end;
    end;

    if target != LOAD_COUNT then
      alias x : run_load[target] do
        if old_load[target].forced | NeedOf(old_load[target]) then
          -- store buffer bytes are sampled in the request cycle, and a read
          -- requested in an invalidation cycle misses
          DropRead(target);
          found := STORE_COUNT;
          for k : StoreId do
            if old_store[k].used & old_store[k].where = IN_SB
               & old_store[k].line = x.line then
              found := k;
            end;
          end;
          x.sb_hit := found != STORE_COUNT;
          if x.sb_hit then
            x.sb_value := old_store[found].value;
            x.sb_held  := old_store[found].sb = SB_HOLD;
          end;
          x.hit := old_cache.present[x.line] & !invalidate[x.line];
          if x.hit then
            x.data := old_cache.memory[x.line];
          end;
          x.read  := READ_SENT;
          x.count := 2;
          x.since := old_run.version;
          cover "replay reads of two loads in flight"
            exists k : LoadId do k != target & old_load[k].phase = RUN_EXECUTED
              & old_load[k].read = READ_SENT end;

          -- the replay epoch counts the request for every younger executed load
          MarkReplayed(target);
        end;
      end;
    end;

    -- ------------------------------------------------------------------------
    -- Store buffer and barrier
    -- ------------------------------------------------------------------------
    StoreBufferCycle(old_store, left_sq, fill);
    if commit then
      store[0].committed := true;
    end;

    -- the barrier orders the loads after the store performs
    if run.barrier & store[0].performed & !old_store[0].performed then
      run.store_version := run.version;
    end;
    if run.barrier & !old_run.barrier_done
       & store[0].where = RETIRED & old_store[0].where = RETIRED then
      run.barrier_done := true;
    end;

    -- ------------------------------------------------------------------------
    -- Squash and flush
    -- ------------------------------------------------------------------------
    if old_run.squash_out & !old_run.squash_sent then
      run.squash_sent := true;
    end;
    if squash_flush then
      cover "the squash flush arrives" true;
      RemoveFrom(old_run.squashed + 1);
    end;
    if flush != LOAD_COUNT then
      cover "a flush drops a read in flight"
        exists k : LoadId do k >= flush & old_load[k].phase = RUN_EXECUTED
          & old_load[k].read = READ_SENT end;
      run.flushes_left := run.flushes_left - 1;
      RemoveFrom(flush);
    end;
  end;
end;

-- An earlier rule that breaks shows one state with the broken flag set
-- before the restart.
rule "replay run finishes and restarts"
  scenario = RUN & RunDone()
==>
begin
  if !run.broken & !OrderOk() then
    if run.variant = VARIANT_PLAN then
      error "committed loads break load order";
    end;
    run.broken := true;
  else
    StartRun();
  end;
end;

-- ============================================================================
-- Address check of the unresolved flag
-- ============================================================================

-- Chunks are four bytes, granules two chunks and lines four chunks, over
-- three lines. Store k writes the value k+1, and memory starts at zero.

function LineEnd(c : Chunk) : Chunk;
begin
  return (c / LINE_CHUNKS) * LINE_CHUNKS + LINE_CHUNKS - 1;
end;

function Crosses(first : Chunk; last : Chunk) : boolean;
begin
  return first / LINE_CHUNKS != last / LINE_CHUNKS;
end;

function GranuleOf(c : Chunk) : GranuleId;
begin
  return c / 2;
end;

-- The set index is one bit (GRAN_SET_W = 1), so the XOR fold is the parity
-- of the granule number. Sets 0 and 1 hold granules 0, 3, 5 and 1, 2, 4,
-- and the two granules of a line fall in different sets.
function SetOf(g : GranuleId) : SetId;
begin
  return (g + g / 2 + g / 4) % 2;
end;

function TagOf(g : GranuleId) : Tag;
begin
  return g / 2;
end;

function InBound(seq : SeqNumber; number : SeqNumber;
                 distance : Distance) : boolean;
var gap : 0..SEQ_COUNT-1;
begin
  gap := (seq + SEQ_COUNT - number) % SEQ_COUNT;
  return gap >= 1 & gap <= distance;
end;

function LoadFirst() : Chunk;
begin
  switch achk.shape
  case SHAPE_CROSS: return 1;
  case SHAPE_SPLIT: return 3;
  case SHAPE_NEXT:  return 4;
  case SHAPE_FAR:   return 7;
  end;
  return 0;
end;

function LoadLast() : Chunk;
begin
  switch achk.shape
  case SHAPE_CROSS: return 2;
  case SHAPE_SPLIT: return 4;
  case SHAPE_NEXT:  return 4;
  case SHAPE_FAR:   return 7;
  end;
  return 0;
end;

-- Option 0 is a FENCE.TSO. The others place a store against the load.
-- Granules 1, 2 and 4 (chunks 2 to 5, 8 and 9) share a set, so three
-- granules can meet in it. The far load serves one earlier rule only.
procedure SetEntry(k : EntryId; option : Option);
var first : Chunk;
    last  : Chunk;
begin
  first := 0;
  last  := 0;
  switch achk.shape
  case SHAPE_CROSS:
    switch option
    case 1: first := 1; last := 2;
    case 2: first := 2; last := 2;
    case 3: first := 8; last := 8;
    case 4: first := 4; last := 4;
    else
    end;
  case SHAPE_SPLIT:
    switch option
    case 1: first := 3; last := 3;
    case 2: first := 4; last := 4;
    case 3: first := 3; last := 4;
    case 4: first := 8; last := 8;
    else
    end;
  case SHAPE_NEXT:
    switch option
    case 1: first := 4; last := 4;
    case 2: first := 3; last := 4;
    case 3: first := 5; last := 5;
    case 4: first := 1; last := 2;
    else
    end;
  case SHAPE_FAR:
    switch option
    case 1: first := 7; last := 7;
    case 2: first := 3; last := 4;
    else
    end;
  end;

  undefine sq[k];
  sq[k].fence := option = 0;
  if option != 0 then
    sq[k].first := first;
    sq[k].last  := last;
  end;
end;

function ExpectedChunk(c : Chunk) : Value;
var v : Value;
begin
  v := 0;
  for k : EntryId do
    if !sq[k].fence & sq[k].first <= c & sq[k].last >= c then
      v := k + 1;
    end;
  end;
  return v;
end;

function AllLeft(s : SqArray) : boolean;
begin
  return forall k : EntryId do s[k].drain = DRAIN_LEFT end;
end;

function FencesDone(s : SqArray) : boolean;
begin
  return forall k : EntryId do !s[k].fence | s[k].committed end;
end;

-- The ROB may hold back the commit of an SQ entry. A checked load commits
-- at once, because its timing changes nothing else.
function CommitReady() : boolean;
begin
  for k : EntryId do
    if !sq[k].committed then
      return sq[k].fence | sq[k].addr = ADDR_DONE;
    end;
  end;
  return false;
end;

function CheckRunDone() : boolean;
begin
  return check_load.phase = CL_COMMITTED & AllLeft(sq);
end;

-- A way holds the tag of a load granule, a number from the bound up to the
-- load and a chunk of the load
function WayHit(seq : SeqNumber; table : GranuleTable;
                distance : Distance) : boolean;
var g : GranuleId;
begin
  for c : Chunk do
    if c >= LoadFirst() & c <= LoadLast() then
      g := GranuleOf(c);
      for w : WayId do
        alias way : table[SetOf(g)].way[w] do
          if way.valid & way.tag = TagOf(g) & way.mask[c % 2]
             & InBound(seq, way.number, distance) then
            return true;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

-- The set of a load granule evicted a way written inside the bound
function EvictedHit(seq : SeqNumber; table : GranuleTable;
                    distance : Distance) : boolean;
begin
  for c : Chunk do
    if c >= LoadFirst() & c <= LoadLast() then
      alias set : table[SetOf(GranuleOf(c))] do
        if set.evicted_valid & InBound(seq, set.evicted, distance) then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function Writes(k : EntryId; low : Chunk; high : Chunk) : boolean;
begin
  return !sq[k].fence & sq[k].first <= high & sq[k].last >= low;
end;

-- Replays that the table can raise for a load not marked wrapped: a store
-- inside the bound wrote a granule of the load in which some store wrote a
-- chunk of the load, or three granules of one set of the load were written
-- inside the bound
function ReplayAllowed(distance : Distance) : boolean;
var written : 0..GRANULE_MAX+1;
begin
  for c : Chunk do
    if c >= LoadFirst() & c <= LoadLast() then
      if (exists k : EntryId do k + distance >= SQ_ENTRIES
            & Writes(k, GranuleOf(c) * 2, GranuleOf(c) * 2 + 1) end)
         & (exists k : EntryId do Writes(k, c, c) end) then
        return true;
      end;
      written := 0;
      for g : GranuleId do
        if SetOf(g) = SetOf(GranuleOf(c))
           & exists k : EntryId do k + distance >= SQ_ENTRIES
               & Writes(k, g * 2, g * 2 + 1) end then
          written := written + 1;
        end;
      end;
      if written >= 3 then
        return true;
      end;
    end;
  end;
  return false;
end;

-- A write goes to the way holding its tag, else to an invalid way, way 0
-- first, else to the way not written last, whose number is then evicted.
-- With three counter bits and blocks of four numbers the block test has a
-- single bit, so a tag hit always merges the mask.
procedure WriteGranule(g : GranuleId; low : Chunk; high : Chunk;
                       number : SeqNumber);
var found : WayChoice;
    hit   : boolean;
begin
  alias set : achk.table[SetOf(g)] do
    found := WAY_COUNT;
    for w : WayId do
      if found = WAY_COUNT & set.way[w].valid & set.way[w].tag = TagOf(g) then
        found := w;
      end;
    end;
    hit := found != WAY_COUNT;
    for w : WayId do
      if found = WAY_COUNT & !set.way[w].valid then
        found := w;
      end;
    end;
    if found = WAY_COUNT then
      found := WAY_COUNT - 1 - set.last;
      set.evicted_valid := true;
      set.evicted       := set.way[found].number;
      cover "a granule write evicts a valid way" true;
    end;

    if !hit then
      set.way[found].valid := true;
      set.way[found].tag   := TagOf(g);
      for h : GranuleHalf do
        set.way[found].mask[h] := false;
      end;
    end;
    set.way[found].number := number;
    for h : GranuleHalf do
      if g * 2 + h >= low & g * 2 + h <= high then
        set.way[found].mask[h] := true;
      end;
    end;
    set.last := found;
  end;
end;

-- The way written last counts only while both ways are valid, so it is left
-- undefined until the next write.
procedure ClearTable();
begin
  undefine achk.table;
  for s : SetId do
    for w : WayId do
      achk.table[s].way[w].valid := false;
    end;
    achk.table[s].evicted_valid := false;
  end;
end;

-- Store queue search of one line of the load, in L2
procedure SearchHalf(h : Half; low : Chunk; high : Chunk; old : SqArray;
                     old_memory : array[Chunk] of Value; old_seq : SeqNumber;
                     resolve : EntryChoice);
var found    : EntryChoice;
    oldest   : EntryChoice;
    head     : EntryChoice;
    resolved : boolean;
    seen     : Chunk;
    covers   : boolean;
    distance : Distance;
    bound    : EntryId;
begin
  found  := SQ_ENTRIES;
  oldest := SQ_ENTRIES;
  head   := SQ_ENTRIES;
  for k : EntryId do
    if old[k].drain != DRAIN_LEFT then
      if head = SQ_ENTRIES then
        head := k;
      end;
      if !old[k].fence then
        -- the same-cycle S2 compare counts a store only on its last pass
        seen     := old[k].last;
        resolved := old[k].addr != ADDR_NONE
                    | (resolve = k & !Crosses(old[k].first, old[k].last));
        if achk.form = CHECK_FIRST_PASS & resolve = k
           & Crosses(old[k].first, old[k].last) then
          resolved := true;
          seen     := LineEnd(old[k].first);
        end;
        if !resolved then
          if oldest = SQ_ENTRIES then
            oldest := k;
          end;
        elsif old[k].first <= high & seen >= low then
          found := k;
        end;
      end;
    end;
  end;
  if resolve != SQ_ENTRIES & Crosses(old[resolve].first, old[resolve].last) then
    cover "a load searches while a split store is in S2" true;
  end;

  covers := false;
  if found != SQ_ENTRIES then
    covers := old[found].first <= low & old[found].last >= high
              & !Crosses(old[found].first, old[found].last);
    if !covers then
      check_load.wait_entry := found;
    end;
  end;
  for c : Chunk do
    if c >= low & c <= high then
      if covers then
        check_load.value[c - LoadFirst()] := found + 1;
      else
        check_load.value[c - LoadFirst()] := old_memory[c];
      end;
    end;
  end;

  -- bound: the later of the store after the forwarding store and the
  -- oldest older unresolved store
  check_load.half_unresolved[h] := oldest != SQ_ENTRIES;
  distance := 0;
  if oldest != SQ_ENTRIES then
    distance := SQ_ENTRIES - oldest;
    if covers & SQ_ENTRIES - found - 1 < distance then
      distance := SQ_ENTRIES - found - 1;
    end;
  end;
  check_load.half_distance[h] := distance;

  if achk.enabled & distance > 0 then
    bound := SQ_ENTRIES - distance;
    achk.expect[bound] := (old_seq + bound - head) % SEQ_COUNT;
  end;
end;

procedure Stale();
begin
  if achk.form = CHECK_PLAN | achk.form = CHECK_FENCE_UNNUMBERED then
    error "a load commits a stale value";
  end;
  achk.broken := true;
end;

procedure Misnumbered();
begin
  if achk.form != CHECK_FENCE_UNNUMBERED & achk.form != CHECK_COUNT_PASSES then
    error "an SQ entry leaves with another number than its load computed";
  end;
  achk.broken := true;
end;

procedure StartCheckRun();
begin
  for k : EntryId do
    sq[k].addr      := ADDR_NONE;
    sq[k].committed := false;
    sq[k].drain     := DRAIN_NONE;
  end;
  undefine check_load;
  check_load.phase := CL_IDLE;
  for c : Chunk do
    achk.memory[c] := 0;
  end;
  undefine achk.expect;
  undefine achk.table;
  undefine achk.seq;
  if achk.enabled then
    achk.seq := achk.seq_start;
    ClearTable();
  end;
  achk.broken := false;
end;

-- Counter starts that put the wrap on no entry, or on the last, the middle or
-- the first of the three
function StartValue(start : SeqStart) : SeqNumber;
begin
  if start = 0 then
    return 0;
  end;
  return SEQ_COUNT - 4 + start;
end;

procedure StartCheckScenario(form : CheckRule);
begin
  scenario := ACHK;
  undefine mode;
  undefine replay_all;
  undefine predicted;
  undefine a_initial;
  undefine b_initial;
  undefine lock;
  for k : StoreId do
    undefine store[k];
    store[k].used := false;
  end;
  undefine load;
  load.phase := LOAD_IDLE;
  undefine replay;
  replay.phase := REPLAY_IDLE;
  undefine cache;
  undefine run;
  undefine run_load;
  undefine achk;
  achk.form := form;
end;

-- The plan runs every program of three SQ entries with at most one
-- FENCE.TSO, with the check off and with the check on from each counter
-- start. Programs with a second FENCE.TSO repeat another start state.
ruleset shape : Shape; op0 : Option; op1 : Option; op2 : Option;
        enabled : boolean; start : SeqStart do
  startstate "address check of the unresolved flag"
    StartCheckScenario(CHECK_PLAN);
    achk.shape := shape;
    if shape = SHAPE_FAR then
      achk.shape := SHAPE_CROSS;
    end;
    achk.enabled := enabled;
    if enabled then
      achk.seq_start := StartValue(start);
    end;
    SetEntry(0, op0);
    if op0 = 0 & op1 = 0 then
      SetEntry(1, 1);
    else
      SetEntry(1, op1);
    end;
    if (op0 = 0 | op1 = 0) & op2 = 0 then
      SetEntry(2, 1);
    else
      SetEntry(2, op2);
    end;
    StartCheckRun();
  end;
end;

-- Each earlier rule runs on the program that shows its fault
ruleset form : CheckRule; enabled : boolean; start : SeqStart do
  startstate "address check under an earlier rule"
    StartCheckScenario(form);
    achk.enabled := true;
    achk.seq_start := 0;
    switch form
    case CHECK_PLAN:
      achk.form  := CHECK_FENCE_UNNUMBERED;
      achk.shape := SHAPE_CROSS;
      SetEntry(0, 0);
      SetEntry(1, 1);
      SetEntry(2, 1);
    case CHECK_FENCE_UNNUMBERED:
      achk.shape := SHAPE_CROSS;
      achk.seq_start := StartValue(start);
      SetEntry(0, 0);
      SetEntry(1, 1);
      SetEntry(2, 1);
    case CHECK_YOUNGER_HALF:
      achk.shape := SHAPE_SPLIT;
      SetEntry(0, 1);
      SetEntry(1, 2);
      SetEntry(2, 0);
    case CHECK_FIRST_PASS:
      achk.shape := SHAPE_NEXT;
      achk.enabled := enabled;
      SetEntry(0, 4);
      SetEntry(1, 0);
      SetEntry(2, 2);
    case CHECK_NO_WRAP_MARK:
      achk.shape := SHAPE_NEXT;
      achk.seq_start := StartValue(start);
      SetEntry(0, 1);
      SetEntry(1, 0);
      SetEntry(2, 3);
    case CHECK_COUNT_PASSES:
      achk.shape := SHAPE_FAR;
      achk.seq_start := StartValue(start);
      SetEntry(0, 1);
      SetEntry(1, 2);
      SetEntry(2, 0);
    case CHECK_EARLY:
      achk.shape := SHAPE_CROSS;
      SetEntry(0, 4);
      SetEntry(1, 4);
      SetEntry(2, 1);
    end;
    if !achk.enabled then
      undefine achk.seq_start;
    end;
    StartCheckRun();
  end;
end;

ruleset issue : boolean; resolve : EntryChoice; commit : boolean do
  rule "address check cycle"
    scenario = ACHK
    & (issue -> check_load.phase = CL_IDLE)
    & (resolve != SQ_ENTRIES -> (!sq[resolve].fence & sq[resolve].addr = ADDR_NONE))
    & (commit -> CommitReady())
    & !CheckRunDone()
  ==>
  var
    old_sq     : SqArray;
    old_load   : CheckedLoad;
    old_memory : array[Chunk] of Value;
    old_seq    : SeqNumber;
    old_table  : GranuleTable;
    head       : EntryChoice;
    number     : SeqNumber;
    low        : Chunk;
    high       : Chunk;
    leaves     : boolean;
    advance    : boolean;
    wrap       : boolean;
    mark       : boolean;
    hit        : boolean;
    evicted    : boolean;
  begin
    old_sq     := sq;
    old_load   := check_load;
    old_memory := achk.memory;
    if achk.enabled then
      old_seq   := achk.seq;
      old_table := achk.table;
    end;
    wrap := false;

    -- ------------------------------------------------------------------------
    -- Store address pipe, a split store passing S2 in two cycles
    -- ------------------------------------------------------------------------
    for k : EntryId do
      if old_sq[k].addr = ADDR_HALF then
        sq[k].addr := ADDR_DONE;
      end;
    end;
    if resolve != SQ_ENTRIES then
      if Crosses(sq[resolve].first, sq[resolve].last) then
        sq[resolve].addr := ADDR_HALF;
      else
        sq[resolve].addr := ADDR_DONE;
      end;
    end;

    -- ------------------------------------------------------------------------
    -- Drain of the SQ head, one pass per cycle
    -- ------------------------------------------------------------------------
    head := SQ_ENTRIES;
    for k : EntryId do
      if head = SQ_ENTRIES & old_sq[k].drain != DRAIN_LEFT then
        head := k;
      end;
    end;
    if head != SQ_ENTRIES then
      if old_sq[head].committed then
        if achk.enabled then
          number := old_seq;
        end;
        leaves  := true;
        advance := achk.form != CHECK_FENCE_UNNUMBERED | !old_sq[head].fence;
        if !old_sq[head].fence then
          low  := old_sq[head].first;
          high := old_sq[head].last;
          if Crosses(low, high) then
            if old_sq[head].drain = DRAIN_NONE then
              high    := LineEnd(low);
              leaves  := false;
              advance := achk.form = CHECK_COUNT_PASSES;
              sq[head].drain := DRAIN_HALF;
            else
              low := LineEnd(low) + 1;
            end;
          end;
          for c : Chunk do
            if c >= low & c <= high then
              achk.memory[c] := head + 1;
            end;
          end;
          if achk.enabled then
            for g : GranuleId do
              if g * 2 <= high & g * 2 + 1 >= low then
                WriteGranule(g, low, high, number);
              end;
            end;
          end;
        end;
        if leaves then
          sq[head].drain := DRAIN_LEFT;
          if achk.enabled & !isundefined(achk.expect[head]) then
            if achk.expect[head] != number then
              Misnumbered();
            end;
            undefine achk.expect[head];
          end;
        end;
        if achk.enabled & advance then
          achk.seq := (old_seq + 1) % SEQ_COUNT;
          wrap     := achk.seq = 0;
        end;
      end;
    end;

    -- a wrap clears the table, and the clear wins over this cycle's writes
    if wrap then
      cover "a counter wrap clears a written table"
        exists s : SetId do achk.table[s].evicted_valid
          | exists w : WayId do achk.table[s].way[w].valid end end;
      ClearTable();
    end;
    mark := wrap & achk.form != CHECK_NO_WRAP_MARK;

    -- ------------------------------------------------------------------------
    -- Load pipe, one pass per line in consecutive cycles
    -- ------------------------------------------------------------------------
    switch old_load.phase

    case CL_IDLE:
      if issue then
        check_load.phase     := CL_L1;
        check_load.wrap_seen := false;
      end;

    case CL_L1:
      check_load.phase := CL_L2;
      check_load.wrap_seen := old_load.wrap_seen | mark;

    case CL_L2:
      high := LoadLast();
      if Crosses(LoadFirst(), LoadLast()) then
        high := LineEnd(LoadFirst());
        check_load.phase := CL_L2_HIGH;
      else
        check_load.phase := CL_L3;
      end;
      SearchHalf(0, LoadFirst(), high, old_sq, old_memory, old_seq, resolve);
      check_load.wrap_seen := old_load.wrap_seen | mark;

    case CL_L2_HIGH:
      SearchHalf(1, LineEnd(LoadFirst()) + 1, LoadLast(), old_sq, old_memory,
                 old_seq, resolve);
      check_load.phase := CL_L3;
      check_load.wrap_seen := old_load.wrap_seen | mark;

    case CL_L3:
      if !isundefined(old_load.wait_entry) then
        check_load.phase := CL_PARKED;
        undefine check_load.value;
      else
        check_load.phase := CL_EXECUTED;
        if Crosses(LoadFirst(), LoadLast()) then
          if achk.form = CHECK_YOUNGER_HALF then
            check_load.unresolved := old_load.half_unresolved[1];
            check_load.distance   := old_load.half_distance[1];
          else
            -- the older bound and the OR of the flags
            check_load.unresolved := old_load.half_unresolved[0] | old_load.half_unresolved[1];
            check_load.distance   := old_load.half_distance[0];
            if old_load.half_distance[1] > old_load.half_distance[0] then
              check_load.distance := old_load.half_distance[1];
            end;
            cover "a split load keeps the bound of its first half"
              old_load.half_distance[0] > old_load.half_distance[1];
          end;
        else
          check_load.unresolved := old_load.half_unresolved[0];
          check_load.distance   := old_load.half_distance[0];
        end;
        check_load.wrapped := old_load.wrap_seen | mark;
        cover "a counter wrap marks a load in the pipe" mark;
        if !check_load.unresolved then
          undefine check_load.distance;
          undefine check_load.wrapped;
        end;
      end;
      undefine check_load.half_unresolved;
      undefine check_load.half_distance;
      undefine check_load.wrap_seen;

    case CL_PARKED:
      if old_sq[old_load.wait_entry].drain = DRAIN_LEFT then
        check_load.phase := CL_L1;
        check_load.wrap_seen := false;
        undefine check_load.wait_entry;
      end;

    case CL_EXECUTED:
      -- in-order check, once every older FENCE.TSO has completed
      if mark & old_load.unresolved then
        check_load.wrapped := true;
      end;
      if FencesDone(old_sq) then
        if !old_load.unresolved then
          check_load.phase := CL_PASSED;
        elsif AllLeft(old_sq) | achk.form = CHECK_EARLY then
          evicted := false;
          if achk.enabled then
            hit     := WayHit(old_seq, old_table, old_load.distance);
            evicted := !hit & EvictedHit(old_seq, old_table, old_load.distance);
            hit     := old_load.wrapped | hit | evicted;
            if achk.form = CHECK_PLAN & hit & !old_load.wrapped
               & !ReplayAllowed(old_load.distance) then
              error "a load is replayed with no conflicting write inside its bound";
            end;
          else
            hit := true;
          end;
          if !hit then
            cover "a flagged load passes the check without a replay" true;
            cover "a flagged load passes after a write to another granule of its set"
              exists c : Chunk do c >= LoadFirst() & c <= LoadLast()
                & exists k : EntryId do k + old_load.distance >= SQ_ENTRIES
                  & !sq[k].fence & (sq[k].last < LoadFirst() | sq[k].first > LoadLast())
                  & exists g : GranuleId do SetOf(g) = SetOf(GranuleOf(c))
                    & (g * 2 + 1 < LoadFirst() | g * 2 > LoadLast())
                    & Writes(k, g * 2, g * 2 + 1) end end end;
            check_load.phase := CL_PASSED;
          elsif AllLeft(old_sq) then
            for c : Chunk do
              if c >= LoadFirst() & c <= LoadLast() then
                check_load.value[c - LoadFirst()] := old_memory[c];
              end;
            end;
            cover "a replay corrects a stale value"
              exists c : Chunk do c >= LoadFirst() & c <= LoadLast()
                & old_load.value[c - LoadFirst()] != old_memory[c] end;
            cover "a replay by the evicted number alone corrects a stale value"
              evicted & !old_load.wrapped
              & exists c : Chunk do c >= LoadFirst() & c <= LoadLast()
                & old_load.value[c - LoadFirst()] != old_memory[c] end;
            check_load.phase := CL_PASSED;
          end;
        end;
        if check_load.phase = CL_PASSED then
          undefine check_load.unresolved;
          undefine check_load.distance;
          undefine check_load.wrapped;
        end;
      end;

    else
    end;

    -- ------------------------------------------------------------------------
    -- Commit in program order
    -- ------------------------------------------------------------------------
    head := SQ_ENTRIES;
    for k : EntryId do
      if head = SQ_ENTRIES & !old_sq[k].committed then
        head := k;
      end;
    end;
    if head != SQ_ENTRIES then
      if commit then
        sq[head].committed := true;
      end;
    elsif old_load.phase = CL_PASSED then
      for c : Chunk do
        if c >= LoadFirst() & c <= LoadLast() then
          if check_load.value[c - LoadFirst()] != ExpectedChunk(c) then
            Stale();
          end;
        end;
      end;
      check_load.phase := CL_COMMITTED;
      undefine check_load.value;
    end;
  end;
end;

-- Every phase of a run only advances, so the restart closes the only cycle
-- and deadlock detection alone shows that each run can finish.
rule "address check run restarts"
  scenario = ACHK & CheckRunDone()
==>
begin
  StartCheckRun();
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "a current stamp means a current value"
  (load.phase = LOAD_EXECUTED & !load.snoop & !load.unresolved) -> load.value = View();

invariant "no parked load misses its wake event"
  load.phase = LOAD_PARKED & !load.woken ->
    (load.cause = PARK_TLB   -> !cache.tlb_valid)
    & (load.cause = PARK_MISS -> (cache.mshr_valid & cache.mshr_line = LINE_A))
    & (load.cause = PARK_PRED -> (store[0].where = IN_SQ & !store[0].resolved))
    & (load.cause = PARK_STORE ->
         (load.wait_data -> !store[load.wait_store].data)
         & (!load.wait_data -> store[load.wait_store].where = IN_SQ));

invariant "a deferred invalidation waits a bounded time"
  scenario = LR_SPIN & lock.deferred -> lock.defer_age <= DEFER_LIMIT;

liveness "a parked load issues again"
  load.phase != LOAD_PARKED;

liveness "the store buffer drains"
  scenario != RUN
  -> forall k : StoreId do !store[k].used | store[k].where != IN_SB end;

cover "store refused for order"
  exists k : StoreId do store[k].used & store[k].where = IN_SB
    & store[k].sb = SB_REFUSED & store[k].refusal = REFUSE_ORDER end;

cover "store refused busy"
  exists k : StoreId do store[k].used & store[k].where = IN_SB
    & store[k].sb = SB_REFUSED & store[k].refusal = REFUSE_BUSY end;

cover "load parked on walk-done"
  load.phase = LOAD_PARKED & load.cause = PARK_TLB;

cover "load parked on a store"
  load.phase = LOAD_PARKED & load.cause = PARK_STORE;

cover "load parked on a predicted store"
  load.phase = LOAD_PARKED & load.cause = PARK_PRED;

cover "load parked on retry"
  load.phase = LOAD_PARKED & load.cause = PARK_RETRY;

cover "remote store deferred by a lock"
  scenario = LR_SPIN & lock.deferred;

-- The run finishes when the in-order check keeps passing loads. Checking
-- the parity of the count in two halves keeps every path short.
liveness "the in-order check reaches an odd count"
  scenario = RUN -> CheckedOdd();

liveness "the in-order check reaches an even count"
  scenario = RUN -> !CheckedOdd();

cover "passing an unfinished barrier breaks load order"
  scenario = RUN & run.variant = VARIANT_PASS_BARRIER & run.broken;

cover "a mismatch without the hold squashes twice"
  scenario = RUN & run.variant = VARIANT_NO_HOLD & run.broken;

cover "a counter that skips FENCE.TSO misnumbers an entry"
  scenario = ACHK & achk.form = CHECK_FENCE_UNNUMBERED & achk.broken;

cover "the younger half's bound lets a stale value commit"
  scenario = ACHK & achk.form = CHECK_YOUNGER_HALF & achk.broken;

cover "a first pass counted resolved lets a stale value commit"
  scenario = ACHK & achk.form = CHECK_FIRST_PASS & achk.broken;

cover "a wrap that marks no load lets a stale value commit"
  scenario = ACHK & achk.form = CHECK_NO_WRAP_MARK & achk.broken;

cover "a counter that counts drain passes lets a stale value commit"
  scenario = ACHK & achk.form = CHECK_COUNT_PASSES & achk.broken;

cover "a check before the stores leave lets a stale value commit"
  scenario = ACHK & achk.form = CHECK_EARLY & achk.broken;
