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
  Scenario    : enum { PIPE, LR_SPIN };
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
  store      : array[StoreId] of Store;
  load       : Load;
  replay     : Replay;
  cache      : Cache;
  lock       : Lock;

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
    old_store  : array[StoreId] of Store;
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
    oldest     : StoreChoice;
    eligible   : boolean;
    sent       : boolean;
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

    -- ------------------------------------------------------------------------
    -- Store buffer: wake refused entries, release held ones
    -- ------------------------------------------------------------------------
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

    -- ------------------------------------------------------------------------
    -- Line write responses, in request order
    -- ------------------------------------------------------------------------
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

    -- ------------------------------------------------------------------------
    -- Insert into the store buffer, then pick one line write
    -- ------------------------------------------------------------------------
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
  forall k : StoreId do !store[k].used | store[k].where != IN_SB end;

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
