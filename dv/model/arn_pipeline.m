-- Request tracker and response merger, cycle by cycle

const
  SOURCE_COUNT: 2;
  WAY_COUNT: 1;
  TAG_COUNT: 2;
  FAULT_SLOT_COUNT: 1;
  LINE_COUNT: 2;
  QUEUE_DEPTH: 2;
  LANE_COUNT: 2;
  OUTPUT_DEPTH: 1;
  TAG_HEAD_COUNT: 2;
  LINE_HEAD_COUNT: 2;
  FAULT_HEAD_COUNT: 1;
  EPOCH_COUNT: 4;
  SLOT_COUNT: TAG_COUNT + FAULT_SLOT_COUNT;

  -- Cut the headers in flight from translation to emission to three, which
  -- keeps the run within minutes
  CREDIT_COUNT: 3;

type
  -- Every source uses stream 0, and every key folds into the one set
  Source: scalarset(SOURCE_COUNT);
  Way: 0..WAY_COUNT-1;
  Tag: 0..TAG_COUNT-1;
  Slot: 0..SLOT_COUNT-1;
  SlotOrNone: 0..SLOT_COUNT;
  TagOrNone: 0..TAG_COUNT;
  Line: 0..LINE_COUNT-1;
  Lane: 0..LANE_COUNT-1;
  Epoch: 0..EPOCH_COUNT-1;
  Part: 0..1;
  PartCount: 0..2;
  Count: 0..CREDIT_COUNT;
  QueueCount: 0..QUEUE_DEPTH;
  OutputCount: 0..OUTPUT_DEPTH;

  -- READ_SPLIT: two lines, two R bursts. ATOMIC: one line, R and B.
  -- FAULT: denied, malformed or refused, answered from a fault slot.
  Kind: enum {READ_SPLIT, ATOMIC, FAULT};
  Link: enum {LINK_LIST, LINK_BYPASS};
  Place: enum {IN_POOL, IN_HEAD, IN_USE};
  LinePlace: enum {LINE_POOL, LINE_HEAD, LINE_TAG, LINE_OUTPUT};

  -- One header from its translation stage on, with the checker's bookkeeping
  Request: record
    source: Source;
    kind: Kind;
    epoch: Epoch;
    old: boolean;
    ahead: Count;
  end;

  LaneEntry: record
    valid: boolean;
    request: Request;
    slot: Slot;
    line_index: array [Part] of Line;
  end;

  -- The tracker fills the first fields when it hands the slot over, and the
  -- merger the rest when the lookup takes it
  SlotEntry: record
    busy: boolean;
    request: Request;
    done: boolean;
    line_index: array [Part] of Line;
    r_received: PartCount;
    b_received: PartCount;
    listed: boolean;
    link: Link;
    way: Way;
    head: boolean;
    linked: boolean;
    next: Slot;
    fresh: boolean;
    queued: boolean;
  end;

  -- Key and tail of a way, kept in the register files
  WayWord: record
    key: Source;
    tail: Slot;
  end;

  WayWrite: record
    valid: boolean;
    word: WayWord;
  end;

  WayWrites: array [Way] of WayWrite;

  LineEntry: record
    place: LinePlace;
    written: boolean;
    tag: Tag;
    part: Part;
  end;

  FabricEntry: record
    r_pending: PartCount;
    b_pending: PartCount;
  end;

  OutputEntry: record
    tag: Tag;
    line_count: PartCount;
    line_index: array [Part] of Line;
    sent: PartCount;
  end;

var
  -- Decision queue and the tracker output register
  queue: array [0..QUEUE_DEPTH-1] of Request;
  queue_count: QueueCount;
  lanes: array [Lane] of LaneEntry;

  -- Merger held pair, lookup stage and emission stage, by slot
  held: array [Lane] of SlotOrNone;
  lookup: array [Lane] of SlotOrNone;
  lookup_stale: boolean;
  emitting: array [Lane] of SlotOrNone;

  -- Tag and fault slot state, order lists
  slots: array [Slot] of SlotEntry;

  -- Order-list table: valid bits and the bypass mark in flops, key and tail
  -- in register files, and the writes of the last two cycles. The row owner
  -- is the lane 0 slot of the pair whose set was read in the last cycle,
  -- which stands in for the set address of the read register.
  way_valid: array [Way] of boolean;
  bypass_pending: boolean;
  ram: array [Way] of WayWord;
  row_owner: SlotOrNone;
  landing: WayWrites;
  landed: WayWrites;

  -- Free lists with pre-fetched heads
  tag_place: array [Tag] of Place;
  tag_heads: array [0..TAG_HEAD_COUNT-1] of Tag;
  tag_head_count: 0..TAG_HEAD_COUNT;
  fault_place: array [Slot] of Place;
  fault_heads: array [0..FAULT_HEAD_COUNT-1] of Slot;
  fault_head_count: 0..FAULT_HEAD_COUNT;
  lines: array [Line] of LineEntry;
  line_heads: array [0..LINE_HEAD_COUNT-1] of Line;
  line_head_count: 0..LINE_HEAD_COUNT;

  -- Fabric, response flit packer, epochs
  fabric: array [Tag] of FabricEntry;
  output: array [0..OUTPUT_DEPTH-1] of OutputEntry;
  output_count: OutputCount;
  pick_room: OutputCount;
  epoch_counters: array [Epoch] of Count;
  commit_done: boolean;

  -- Set in the cycle after an accepted COMMIT, while identities and regions
  -- still hold the table before it
  regions_behind: boolean;

  -- Headers translated in the current cycle, and the pair translated in the
  -- last cycle, which reads identities and regions in this one
  arrivals: array [Lane] of Request;
  arrival_count: 0..LANE_COUNT;
  checking: array [Lane] of Request;
  checking_count: 0..LANE_COUNT;

-- Kind properties

function LinesOf(kind: Kind): PartCount;
begin
  switch kind
    case READ_SPLIT: return 2;
    case ATOMIC: return 1;
  else
    return 0;
  endswitch;
end;

function ReadsOf(kind: Kind): PartCount;
begin
  switch kind
    case READ_SPLIT: return 2;
    case ATOMIC: return 1;
  else
    return 0;
  endswitch;
end;

function WritesOf(kind: Kind): PartCount;
begin
  if kind = ATOMIC then return 1; endif;
  return 0;
end;

function IsTag(s: Slot): boolean;
begin
  return s < TAG_COUNT;
end;

-- Only a successor can reach the emission stage before its done, and it is
-- dropped there
function Leaves(a: Lane): boolean;
begin
  return emitting[a] != SLOT_COUNT & slots[emitting[a]].done;
end;

-- Pick from the event queues, the registered allocation events and the
-- successors of the slots leaving the emission stage. A successor competes
-- in the same cycle whether or not it is done.
function Eligible(s: Slot): boolean;
begin
  return slots[s].busy & slots[s].listed
    & !(exists a: Lane do emitting[a] = s end)
    & (slots[s].queued | slots[s].fresh
       | exists a: Lane do Leaves(a)
           & slots[emitting[a]].link = LINK_LIST
           & slots[emitting[a]].linked & slots[emitting[a]].next = s end);
end;

function OutputNeeded(s: SlotOrNone): 0..1;
begin
  if s = SLOT_COUNT then return 0; endif;
  if IsTag(s) & LinesOf(slots[s].request.kind) > 0 then return 1; endif;
  return 0;
end;

-- Count requests of one source that are in flight
function PendingFrom(source: Source): Count;
var count: Count;
begin
  count := 0;
  for i: 0..QUEUE_DEPTH-1 do
    if i < queue_count & queue[i].source = source then
      count := count + 1;
    endif;
  endfor;
  for a: Lane do
    if a < checking_count & checking[a].source = source then
      count := count + 1;
    endif;
  endfor;
  for l: Lane do
    if lanes[l].valid & lanes[l].request.source = source then
      count := count + 1;
    endif;
  endfor;
  for s: Slot do
    if slots[s].busy & slots[s].request.source = source then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function InFlight(): Count;
var count: Count;
begin
  count := queue_count + checking_count;
  for l: Lane do
    if lanes[l].valid then count := count + 1; endif;
  endfor;
  for s: Slot do
    if slots[s].busy then count := count + 1; endif;
  endfor;
  return count;
end;

function CountedIn(e: Epoch): Count;
var count: Count;
begin
  count := 0;
  for i: 0..QUEUE_DEPTH-1 do
    if i < queue_count & queue[i].epoch = e then count := count + 1; endif;
  endfor;
  for a: Lane do
    if a < checking_count & checking[a].epoch = e then count := count + 1; endif;
  endfor;
  for l: Lane do
    if lanes[l].valid & lanes[l].request.epoch = e then count := count + 1; endif;
  endfor;
  for s: Slot do
    if slots[s].busy & slots[s].request.epoch = e then count := count + 1; endif;
  endfor;
  return count;
end;

function AnyOld(): boolean;
begin
  return (exists i: 0..QUEUE_DEPTH-1 do i < queue_count & queue[i].old end)
    | (exists a: Lane do a < checking_count & checking[a].old end)
    | (exists l: Lane do lanes[l].valid & lanes[l].request.old end)
    | (exists s: Slot do slots[s].busy & slots[s].request.old end);
end;

-- Write COMMIT only with exactly one header in flight, counting one
-- translated in the same cycle. This keeps at most one request in an older
-- epoch, which can still be held through three COMMITs so that the fourth is
-- refused. APB leaves at least one cycle between two accesses, so no COMMIT
-- follows an accepted one while its regions are loading.
function CommitOffered(): boolean;
begin
  return InFlight() + arrival_count = 1 & !regions_behind;
end;

function LineReferences(l: Line): Count;
var count: Count;
begin
  count := 0;
  for a: Lane do
    for p: Part do
      if lanes[a].valid & p < LinesOf(lanes[a].request.kind)
         & lanes[a].line_index[p] = l then
        count := count + 1;
      endif;
    endfor;
  endfor;
  for s: Slot do
    for p: Part do
      if IsTag(s) & slots[s].busy & p < LinesOf(slots[s].request.kind)
         & slots[s].line_index[p] = l then
        count := count + 1;
      endif;
    endfor;
  endfor;
  for i: 0..OUTPUT_DEPTH-1 do
    for p: Part do
      if i < output_count & p >= output[i].sent & p < output[i].line_count
         & output[i].line_index[p] = l then
        count := count + 1;
      endif;
    endfor;
  endfor;
  return count;
end;

function Idle(): boolean;
begin
  return queue_count = 0
    & checking_count = 0
    & (forall l: Lane do !lanes[l].valid end)
    & (forall s: Slot do !slots[s].busy end)
    & output_count = 0;
end;

-- Ghost bookkeeping on every request in flight

procedure RetireAhead(source: Source; leaving: Slot);
begin
  for i: 0..QUEUE_DEPTH-1 do
    if i < queue_count & queue[i].source = source then
      queue[i].ahead := queue[i].ahead - 1;
    endif;
  endfor;
  for a: Lane do
    if a < checking_count & checking[a].source = source then
      checking[a].ahead := checking[a].ahead - 1;
    endif;
  endfor;
  for l: Lane do
    if lanes[l].valid & lanes[l].request.source = source then
      lanes[l].request.ahead := lanes[l].request.ahead - 1;
    endif;
  endfor;
  for s: Slot do
    if s != leaving & slots[s].busy & slots[s].request.source = source then
      slots[s].request.ahead := slots[s].request.ahead - 1;
    endif;
  endfor;
  for a: Lane do
    if a < arrival_count & arrivals[a].source = source then
      arrivals[a].ahead := arrivals[a].ahead - 1;
    endif;
  endfor;
end;

procedure AgeRequest(var request: Request);
begin
  request.epoch := (request.epoch + 1) % EPOCH_COUNT;
  request.old := true;
end;

procedure ClearSlot(s: Slot);
begin
  undefine slots[s];
  slots[s].busy := false;
end;

procedure ClearLane(l: Lane);
begin
  undefine lanes[l];
  lanes[l].valid := false;
end;

-- Key and tail of a way with the write that lands in this cycle
function StoredKey(w: Way): Source;
begin
  if landing[w].valid then return landing[w].word.key; endif;
  return ram[w].key;
end;

function StoredTail(w: Way): Slot;
begin
  if landing[w].valid then return landing[w].word.tail; endif;
  return ram[w].tail;
end;

procedure ClearWrites(var writes: WayWrites);
begin
  undefine writes;
  for w: Way do writes[w].valid := false; endfor;
end;

procedure ClearLine(l: Line);
begin
  undefine lines[l];
  lines[l].place := LINE_POOL;
end;

procedure ClearArrivals();
begin
  undefine arrivals;
  arrival_count := 0;
end;

procedure ClearChecking();
begin
  undefine checking;
  checking_count := 0;
end;

startstate
begin
  undefine queue;
  queue_count := 0;
  for l: Lane do ClearLane(l); endfor;
  for l: Lane do
    held[l] := SLOT_COUNT;
    lookup[l] := SLOT_COUNT;
    emitting[l] := SLOT_COUNT;
  endfor;
  lookup_stale := false;
  for s: Slot do ClearSlot(s); endfor;

  -- Register file words start unknown
  for w: Way do way_valid[w] := false; endfor;
  bypass_pending := false;
  undefine ram;
  row_owner := SLOT_COUNT;
  ClearWrites(landing);
  ClearWrites(landed);

  -- Start with every head pre-fetched
  undefine tag_heads;
  tag_head_count := 0;
  for t: Tag do
    if tag_head_count < TAG_HEAD_COUNT then
      tag_place[t] := IN_HEAD;
      tag_heads[tag_head_count] := t;
      tag_head_count := tag_head_count + 1;
    else
      tag_place[t] := IN_POOL;
    endif;
  endfor;
  undefine fault_place;
  undefine fault_heads;
  fault_head_count := 0;
  for s: Slot do
    if !IsTag(s) then
      if fault_head_count < FAULT_HEAD_COUNT then
        fault_place[s] := IN_HEAD;
        fault_heads[fault_head_count] := s;
        fault_head_count := fault_head_count + 1;
      else
        fault_place[s] := IN_POOL;
      endif;
    endif;
  endfor;
  undefine line_heads;
  line_head_count := 0;
  for l: Line do
    ClearLine(l);
    if line_head_count < LINE_HEAD_COUNT then
      lines[l].place := LINE_HEAD;
      line_heads[line_head_count] := l;
      line_head_count := line_head_count + 1;
    endif;
  endfor;

  for t: Tag do
    fabric[t].r_pending := 0;
    fabric[t].b_pending := 0;
  endfor;
  undefine output;
  output_count := 0;
  pick_room := OUTPUT_DEPTH;
  for e: Epoch do epoch_counters[e] := 0; endfor;
  commit_done := true;
  regions_behind := false;
  ClearArrivals();
  ClearChecking();
end;

-- Headers translated in this cycle, up to two. A queue credit covers a
-- header from translation until it leaves the queue, and headers wait for
-- credits only before translation.

ruleset source: Source; kind: Kind do
  rule "header translated"
    arrival_count < LANE_COUNT
    & queue_count + checking_count + arrival_count < QUEUE_DEPTH
    & InFlight() + arrival_count < CREDIT_COUNT
  ==>
  var ahead: Count;
  begin
    ahead := PendingFrom(source);
    for a: Lane do
      if a < arrival_count & arrivals[a].source = source then
        ahead := ahead + 1;
      endif;
    endfor;
    arrivals[arrival_count].source := source;
    arrivals[arrival_count].kind := kind;
    arrivals[arrival_count].epoch := 0;
    arrivals[arrival_count].old := false;
    arrivals[arrival_count].ahead := ahead;
    arrival_count := arrival_count + 1;
  end;
end;

-- One clock edge, with the picks, fabric responses and APB COMMIT write of
-- the cycle as inputs

ruleset first: SlotOrNone; second: SlotOrNone;
        r_input: TagOrNone; b_input: TagOrNone; commit_input: boolean do
  rule "clock"
    (r_input = TAG_COUNT | fabric[r_input].r_pending > 0)
    & (b_input = TAG_COUNT | fabric[b_input].b_pending > 0)
    & (first = SLOT_COUNT | Eligible(first))
    & (second = SLOT_COUNT | (first != SLOT_COUNT & first < second & Eligible(second)))
    & OutputNeeded(first) + OutputNeeded(second)
      + OutputNeeded(emitting[0]) + OutputNeeded(emitting[1]) <= pick_room
    & (!commit_input | CommitOffered())
  ==>
  var
    emit: array [Slot] of boolean;
    picked: array [Slot] of boolean;
    finishing: array [Slot] of boolean;
    listed_head: array [Slot] of boolean;
    tail_emitted: array [Way] of boolean;
    keep_list: array [Way] of boolean;
    successor: array [Slot] of SlotOrNone;

    accept: boolean;
    read_owner: SlotOrNone;
    deciding: boolean;
    drained: boolean;
    view: array [Way] of WayWord;
    writes: WayWrites;
    opened: array [Way] of boolean;
    take: array [Lane] of boolean;
    take_link: array [Lane] of Link;
    take_way: array [Lane] of Way;
    take_new_way: array [Lane] of boolean;
    found: boolean;
    chained: boolean;
    predecessor: SlotOrNone;
    head: boolean;
    w: Way;
    bypass_now: boolean;

    lane_free: boolean;
    stalled: boolean;
    stage_take: array [Lane] of boolean;
    stage_slot: array [Lane] of Slot;
    stage_lines: array [Lane] of array [Part] of Line;
    tag_used: 0..TAG_HEAD_COUNT;
    line_used: 0..LINE_HEAD_COUNT;
    fault_used: 0..FAULT_HEAD_COUNT;
    need_lines: PartCount;

    s: Slot;
    t: Tag;
    l: Line;
    part: Part;
    freed_tag: array [Tag] of boolean;
    freed_fault: array [Slot] of boolean;
    freed_line: array [Line] of boolean;
    new_count: QueueCount;
    accepted: boolean;
    done_ready: boolean;
    carried: Count;
  begin
    -- Check that the region compare reads the table of its translation
    for a: Lane do
      if a < checking_count then
        assert checking[a].epoch = (regions_behind ? 1 : 0)
          "request read windows and regions of two tables";
      endif;
    endfor;

    -- Sample the registered counters for COMMIT and commit-done
    accepted := commit_input & epoch_counters[EPOCH_COUNT-1] = 0;
    done_ready := forall e: Epoch do e = 0 | epoch_counters[e] = 0 end;

    -- Register the room left beside the emissions in flight as the next
    -- budget. This cycle's pushes and pops are left out, and a pick that is
    -- dropped in its emission stage holds its room there.
    pick_room := OUTPUT_DEPTH - output_count
                 - OutputNeeded(emitting[0]) - OutputNeeded(emitting[1]);

    -- Drop a slot in the emission stage that is not done. It can only be a
    -- successor, and its head bit, set at the hand-off, lets its done queue
    -- it later.
    for x: Slot do
      emit[x] := (x = emitting[0] | x = emitting[1]) & slots[x].done;
      picked[x] := x = first | x = second;
      successor[x] := SLOT_COUNT;
    endfor;

    -- Note the tags that finish in this cycle and the registered head bits
    for x: Slot do
      finishing[x] := IsTag(x) & slots[x].busy & !slots[x].done
        & (r_input = x | b_input = x)
        & slots[x].r_received + (r_input = x ? 1 : 0) = ReadsOf(slots[x].request.kind)
        & slots[x].b_received + (b_input = x ? 1 : 0) = WritesOf(slots[x].request.kind);
      listed_head[x] := slots[x].busy & slots[x].listed & slots[x].head;
    endfor;

    -- Take the picks off their queues, and queue the allocation events of
    -- the last cycle that were not picked
    for x: Slot do
      if picked[x] then
        slots[x].queued := false;
        slots[x].fresh := false;
      elsif slots[x].busy & slots[x].fresh then
        assert !slots[x].queued "slot queued twice";
        slots[x].fresh := false;
        slots[x].queued := true;
      endif;
    endfor;

    for x: Way do
      tail_emitted[x] := false;
      keep_list[x] := false;
      opened[x] := false;
    endfor;
    ClearWrites(writes);
    for x: Tag do freed_tag[x] := false; endfor;
    for x: Slot do freed_fault[x] := false; endfor;
    for x: Line do freed_line[x] := false; endfor;

    -- Check order on the emitted responses
    for x: Slot do
      if emit[x] then
        assert slots[x].request.ahead = 0 "ordered response overtook an older one";
        RetireAhead(slots[x].request.source, x);
      endif;
    endfor;

    -- Find list successors of the emitted slots
    for x: Slot do
      if emit[x] & slots[x].link = LINK_LIST then
        w := slots[x].way;
        assert way_valid[w] & StoredKey(w) = slots[x].request.source
          "emitted slot is not on its list";
        if slots[x].linked then
          successor[x] := slots[x].next;
        else
          tail_emitted[w] := true;
        endif;
      endif;
    endfor;

    -- Queue a successor that was not picked if it is done or finishing
    for x: Slot do
      if emit[x] & successor[x] != SLOT_COUNT then
        s := successor[x];
        if !picked[s] & (slots[s].done | finishing[s]) then
          assert !slots[s].queued & !slots[s].fresh "slot queued twice";
          slots[s].queued := true;
        endif;
      endif;
    endfor;

    -- Choose the read address from flops: the stale lookup stage, then the
    -- held pair, then the incoming pair. Ready is nothing held.
    accept := held[0] = SLOT_COUNT & lanes[0].valid;
    if lookup_stale then
      read_owner := lookup[0];
    elsif held[0] != SLOT_COUNT then
      read_owner := held[0];
    elsif accept then
      read_owner := lanes[0].slot;
    else
      read_owner := SLOT_COUNT;
    endif;

    -- Lookup stage: lay the writes that landed in the last cycle and then
    -- the writes landing now over the row read in the last cycle. That row
    -- is the register file as it is now, except for the words that landed
    -- since, which the read returned old and which are left unknown here.
    deciding := lookup[0] != SLOT_COUNT & !lookup_stale;
    drained := true;
    bypass_now := bypass_pending;
    for a: Lane do take[a] := false; endfor;
    if deciding then
      assert row_owner = lookup[0] "lookup used a row read for another allocation";
      undefine view;
      for x: Way do
        if !landed[x].valid then view[x] := ram[x]; endif;
        if landed[x].valid then view[x] := landed[x].word; endif;
        if landing[x].valid then view[x] := landing[x].word; endif;
        if way_valid[x] then
          assert !isundefined(view[x].key) & !isundefined(view[x].tail)
            "lookup used a word that its read missed";
        endif;
      endfor;
    endif;

    for a: Lane do
      if deciding & drained & lookup[a] != SLOT_COUNT then
        s := lookup[a];
        take_new_way[a] := false;
        found := false;
        chained := false;
        predecessor := SLOT_COUNT;

        -- Chain lane 1 behind lane 0 on an equal key, else match the key,
        -- then take a free way that lane 0 does not open
        if a = 1 & take[0] & take_link[0] = LINK_LIST
           & slots[lookup[0]].request.source = slots[s].request.source then
          found := true;
          chained := true;
          w := take_way[0];
          predecessor := lookup[0];
        endif;
        for x: Way do
          if !found & way_valid[x] & view[x].key = slots[s].request.source then
            found := true;
            w := x;
            if emit[view[x].tail] then
              keep_list[x] := true;
            else
              predecessor := view[x].tail;
            endif;
          endif;
        endfor;
        if found then
          take_link[a] := LINK_LIST;
          take_way[a] := w;
        elsif bypass_now then
          drained := false;
        else
          for x: Way do
            if !found & !way_valid[x] & !(a = 1 & take[0] & take_new_way[0] & take_way[0] = x) then
              found := true;
              w := x;
            endif;
          endfor;
          if found then
            take_link[a] := LINK_LIST;
            take_way[a] := w;
            take_new_way[a] := true;
          elsif slots[s].request.kind = FAULT then
            assert slots[s].request.ahead = 0 "unlinked fault behind pending requests";
            take_link[a] := LINK_BYPASS;
            bypass_now := true;
          else
            drained := false;
          endif;
        endif;

        -- Append and write the context in the lookup cycle
        if drained then
          take[a] := true;
          head := predecessor = SLOT_COUNT;
          if take_link[a] = LINK_LIST then
            assert head = (slots[s].request.ahead = 0)
              "append position disagrees with request order";
            if predecessor != SLOT_COUNT then
              assert slots[predecessor].busy & slots[predecessor].listed
                     & slots[predecessor].link = LINK_LIST
                     & slots[predecessor].way = w & !slots[predecessor].linked
                "request linked behind a slot that is not its list's tail";
              assert slots[predecessor].request.source = slots[s].request.source
                "request linked behind another key";
              slots[predecessor].linked := true;
              slots[predecessor].next := s;
            endif;
            writes[w].valid := true;
            writes[w].word.key := slots[s].request.source;
            writes[w].word.tail := s;
            if take_new_way[a] then opened[w] := true; endif;
          endif;
          slots[s].listed := true;
          slots[s].link := take_link[a];
          slots[s].head := head;
          slots[s].fresh := head & (slots[s].done | finishing[s]);
          slots[s].linked := false;
          if take_link[a] = LINK_LIST then slots[s].way := w; endif;
        endif;
      endif;
    endfor;

    -- Hand the tracker output register over and issue to the fabric
    for a: Lane do
      if accept & lanes[a].valid then
        s := lanes[a].slot;
        slots[s].busy := true;
        slots[s].request := lanes[a].request;
        slots[s].done := lanes[a].request.kind = FAULT;
        slots[s].listed := false;
        slots[s].fresh := false;
        slots[s].queued := false;
        if IsTag(s) then
          t := s;
          for p: Part do
            if p < LinesOf(lanes[a].request.kind) then
              slots[s].line_index[p] := lanes[a].line_index[p];
            endif;
          endfor;
          slots[s].r_received := 0;
          slots[s].b_received := 0;
          assert fabric[t].r_pending = 0 & fabric[t].b_pending = 0 "AXI ID still in use at the fabric";
          assert lanes[a].request.kind != FAULT "denied request issued to AXI";
          fabric[t].r_pending := ReadsOf(lanes[a].request.kind);
          fabric[t].b_pending := WritesOf(lanes[a].request.kind);
        endif;
      endif;
    endfor;

    -- Load the lookup stage from the pair read in this cycle when it
    -- drains, else keep what is left as stale and hold an accepted pair
    if deciding & drained | lookup[0] = SLOT_COUNT then
      if held[0] != SLOT_COUNT then
        lookup := held;
        for a: Lane do held[a] := SLOT_COUNT; endfor;
      else
        for a: Lane do
          lookup[a] := SLOT_COUNT;
          if accept & lanes[a].valid then lookup[a] := lanes[a].slot; endif;
        endfor;
      endif;
      lookup_stale := false;
    else
      if deciding then
        if take[0] then
          lookup[0] := lookup[1];
          lookup[1] := SLOT_COUNT;
        endif;
        lookup_stale := true;
      else
        lookup_stale := false;
      endif;
      if accept then
        for a: Lane do
          held[a] := SLOT_COUNT;
          if lanes[a].valid then held[a] := lanes[a].slot; endif;
        endfor;
      endif;
    endif;
    row_owner := read_owner;

    -- Take R and B into the per-tag state
    if r_input != TAG_COUNT then
      t := r_input;
      if !slots[t].busy | slots[t].done | slots[t].r_received >= ReadsOf(slots[t].request.kind) then
        error "unexpected R";
      endif;
      part := slots[t].r_received;
      l := slots[t].line_index[part];
      assert lines[l].place = LINE_TAG & lines[l].tag = t "R into a line the tag does not own";
      lines[l].written := true;
      lines[l].part := part;
      slots[t].r_received := slots[t].r_received + 1;
      fabric[t].r_pending := fabric[t].r_pending - 1;
    endif;
    if b_input != TAG_COUNT then
      t := b_input;
      if !slots[t].busy | slots[t].done | slots[t].b_received >= WritesOf(slots[t].request.kind) then
        error "unexpected B";
      endif;
      slots[t].b_received := slots[t].b_received + 1;
      fabric[t].b_pending := fabric[t].b_pending - 1;
    endif;
    for x: Tag do
      if (r_input = x | b_input = x)
         & slots[x].r_received = ReadsOf(slots[x].request.kind)
         & slots[x].b_received = WritesOf(slots[x].request.kind) then
        assert finishing[x] "tag finished unnoticed";
        slots[x].done := true;
      endif;
    endfor;

    -- Queue a tag that finishes at the head of its list, which includes a
    -- successor dropped in this cycle
    for x: Slot do
      if finishing[x] & listed_head[x] then
        assert !slots[x].queued & !slots[x].fresh "slot queued twice";
        slots[x].queued := true;
      endif;
    endfor;

    -- Send one data flit, returning its line. The link takes a data flit in
    -- every cycle that has one, and backpressure is applied to headers only.
    if output_count > 0 then
      part := output[0].sent;
      l := output[0].line_index[part];
      assert lines[l].place = LINE_OUTPUT & lines[l].written
             & lines[l].tag = output[0].tag & lines[l].part = part
        "response carries another request's data";
      freed_line[l] := true;
      output[0].sent := output[0].sent + 1;
      if output[0].sent = output[0].line_count then
        for i: 0..OUTPUT_DEPTH-1 do
          if i + 1 < output_count then
            output[i] := output[i+1];
          else
            undefine output[i];
          endif;
        endfor;
        output_count := output_count - 1;
      endif;
    endif;

    -- Emit: copy the line indices into the packer and free the slot
    for x: Slot do
      if emit[x] then
        if IsTag(x) then
          t := x;
          if LinesOf(slots[x].request.kind) > 0 then
            output[output_count].tag := t;
            output[output_count].line_count := LinesOf(slots[x].request.kind);
            output[output_count].sent := 0;
            for p: Part do
              if p < LinesOf(slots[x].request.kind) then
                output[output_count].line_index[p] := slots[x].line_index[p];
                lines[slots[x].line_index[p]].place := LINE_OUTPUT;
              endif;
            endfor;
            output_count := output_count + 1;
          endif;
          freed_tag[t] := true;
        else
          freed_fault[x] := true;
        endif;
        if slots[x].link = LINK_BYPASS then
          bypass_pending := false;
        endif;
        epoch_counters[slots[x].request.epoch] := epoch_counters[slots[x].request.epoch] - 1;
        ClearSlot(x);
      endif;
    endfor;

    -- Move the picks into the emission stage
    emitting[0] := first;
    emitting[1] := second;

    -- Mark the successors of emitted slots as heads
    for x: Slot do
      if emit[x] & successor[x] != SLOT_COUNT then
        slots[successor[x]].head := true;
      endif;
    endfor;

    -- Update the table: land the registered writes, register this cycle's,
    -- free the lists whose tail left unless a lookup appended to them
    for x: Way do
      if landing[x].valid then ram[x] := landing[x].word; endif;
      if tail_emitted[x] & !keep_list[x] then way_valid[x] := false; endif;
      if opened[x] then way_valid[x] := true; endif;
    endfor;
    landed := landing;
    landing := writes;

    -- Forget the word of a free way that no write is landing on, so that
    -- any lookup that compares it reads an undefined value
    for x: Way do
      if !way_valid[x] & !landing[x].valid then undefine ram[x]; endif;
    endfor;

    -- Drop the read owner and the landed writes when the lookup stage
    -- takes no decision in the next cycle, because nothing reads them
    if lookup[0] = SLOT_COUNT | lookup_stale then
      row_owner := SLOT_COUNT;
      ClearWrites(landed);
    endif;

    -- Mark the set of an unlisted fault, over a release in this cycle
    for a: Lane do
      if take[a] & take_link[a] = LINK_BYPASS then
        bypass_pending := true;
      endif;
    endfor;

    -- Tracker intake: take tags, lines and fault slots for up to two lanes
    -- while the output register is free or handed over in this cycle
    lane_free := !lanes[0].valid | accept;
    stalled := !lane_free;
    tag_used := 0;
    line_used := 0;
    fault_used := 0;
    for a: Lane do
      stage_take[a] := false;
      if !stalled & a < queue_count then
        if queue[a].kind = FAULT then
          if fault_used < fault_head_count then
            stage_slot[a] := fault_heads[fault_used];
            fault_used := fault_used + 1;
            stage_take[a] := true;
          else
            stalled := true;
          endif;
        else
          need_lines := LinesOf(queue[a].kind);
          if tag_used < tag_head_count & line_used + need_lines <= line_head_count then
            stage_slot[a] := tag_heads[tag_used];
            for p: Part do
              if p < need_lines then stage_lines[a][p] := line_heads[line_used + p]; endif;
            endfor;
            tag_used := tag_used + 1;
            line_used := line_used + need_lines;
            stage_take[a] := true;
          else
            stalled := true;
          endif;
        endif;
      endif;
    endfor;

    -- Load the output register from the intake and pop the decision queue
    if lane_free then
      new_count := 0;
      for a: Lane do
        ClearLane(a);
        if stage_take[a] then
          new_count := new_count + 1;
          lanes[a].valid := true;
          lanes[a].request := queue[a];
          lanes[a].slot := stage_slot[a];
          if queue[a].kind != FAULT then
            for p: Part do
              if p < LinesOf(queue[a].kind) then
                lanes[a].line_index[p] := stage_lines[a][p];
                lines[stage_lines[a][p]].place := LINE_TAG;
                lines[stage_lines[a][p]].tag := stage_slot[a];
                lines[stage_lines[a][p]].written := false;
              endif;
            endfor;
            tag_place[stage_slot[a]] := IN_USE;
          else
            fault_place[stage_slot[a]] := IN_USE;
          endif;
        endif;
      endfor;
      for i: 0..QUEUE_DEPTH-1 do
        if i + new_count < queue_count then
          queue[i] := queue[i + new_count];
        else
          undefine queue[i];
        endif;
      endfor;
      queue_count := queue_count - new_count;
    endif;

    -- Refill the pre-fetched heads from the free lists as they were
    for i: 0..TAG_HEAD_COUNT-1 do
      if i + tag_used < tag_head_count then
        tag_heads[i] := tag_heads[i + tag_used];
      else
        undefine tag_heads[i];
      endif;
    endfor;
    tag_head_count := tag_head_count - tag_used;
    for x: Tag do
      if tag_place[x] = IN_POOL & tag_head_count < TAG_HEAD_COUNT then
        tag_place[x] := IN_HEAD;
        tag_heads[tag_head_count] := x;
        tag_head_count := tag_head_count + 1;
      endif;
    endfor;
    for i: 0..LINE_HEAD_COUNT-1 do
      if i + line_used < line_head_count then
        line_heads[i] := line_heads[i + line_used];
      else
        undefine line_heads[i];
      endif;
    endfor;
    line_head_count := line_head_count - line_used;
    for x: Line do
      if lines[x].place = LINE_POOL & line_head_count < LINE_HEAD_COUNT then
        lines[x].place := LINE_HEAD;
        line_heads[line_head_count] := x;
        line_head_count := line_head_count + 1;
      endif;
    endfor;
    for i: 0..FAULT_HEAD_COUNT-1 do
      if i + fault_used < fault_head_count then
        fault_heads[i] := fault_heads[i + fault_used];
      else
        undefine fault_heads[i];
      endif;
    endfor;
    fault_head_count := fault_head_count - fault_used;
    for x: Slot do
      if !IsTag(x) then
        if fault_place[x] = IN_POOL & fault_head_count < FAULT_HEAD_COUNT then
          fault_place[x] := IN_HEAD;
          fault_heads[fault_head_count] := x;
          fault_head_count := fault_head_count + 1;
        endif;
      endif;
    endfor;

    -- Return what left in this cycle to the free lists
    for x: Tag do
      if freed_tag[x] then tag_place[x] := IN_POOL; endif;
    endfor;
    for x: Slot do
      if freed_fault[x] then fault_place[x] := IN_POOL; endif;
    endfor;
    for x: Line do
      if freed_line[x] then ClearLine(x); endif;
    endfor;

    -- Push the checked pair into the decision queue
    for a: Lane do
      if a < checking_count then
        queue[queue_count] := checking[a];
        queue_count := queue_count + 1;
      endif;
    endfor;

    -- Count the headers translated in this cycle and pass them on
    ClearChecking();
    for a: Lane do
      if a < arrival_count then
        checking[a] := arrivals[a];
        epoch_counters[0] := epoch_counters[0] + 1;
      endif;
    endfor;
    checking_count := arrival_count;

    -- Commit, with its clear taking priority over the done set. A header
    -- translated in the access cycle belongs to the epoch that is closed.
    -- Windows and the epoch change at this edge, identities and regions at
    -- the next.
    if accepted then
      for i: 0..QUEUE_DEPTH-1 do
        if i < queue_count then AgeRequest(queue[i]); endif;
      endfor;
      for a: Lane do
        if a < checking_count then AgeRequest(checking[a]); endif;
      endfor;
      for a: Lane do
        if lanes[a].valid then AgeRequest(lanes[a].request); endif;
      endfor;
      for x: Slot do
        if slots[x].busy then AgeRequest(slots[x].request); endif;
      endfor;
      carried := epoch_counters[EPOCH_COUNT-1];
      for e: Epoch do
        if e > 0 then
          epoch_counters[EPOCH_COUNT-e] := epoch_counters[EPOCH_COUNT-1-e];
        endif;
      endfor;
      epoch_counters[0] := carried;
      commit_done := false;
    elsif done_ready then
      commit_done := true;
    endif;
    regions_behind := accepted;

    ClearArrivals();
  end;
end;

-- Properties

invariant "commit done only after older epochs retire"
  commit_done -> !AnyOld();

invariant "epoch counters match requests in flight"
  forall e: Epoch do epoch_counters[e] = CountedIn(e) end;

invariant "one owner per tag"
  forall t: Tag do
    (tag_place[t] = IN_HEAD) =
      (exists i: 0..TAG_HEAD_COUNT-1 do i < tag_head_count & tag_heads[i] = t end)
    & (tag_place[t] = IN_USE) =
      ((slots[t].busy ? 1 : 0)
       + (lanes[0].valid & lanes[0].slot = t ? 1 : 0)
       + (lanes[1].valid & lanes[1].slot = t ? 1 : 0) = 1)
    & (tag_place[t] != IN_USE ->
       (!slots[t].busy & forall a: Lane do !(lanes[a].valid & lanes[a].slot = t) end))
  end;

invariant "one owner per fault slot"
  forall s: Slot do
    !IsTag(s) ->
      ((fault_place[s] = IN_HEAD) =
         (exists i: 0..FAULT_HEAD_COUNT-1 do i < fault_head_count & fault_heads[i] = s end)
       & (fault_place[s] = IN_USE) =
         ((slots[s].busy ? 1 : 0)
          + (lanes[0].valid & lanes[0].slot = s ? 1 : 0)
          + (lanes[1].valid & lanes[1].slot = s ? 1 : 0) = 1)
       & (fault_place[s] != IN_USE ->
          (!slots[s].busy & forall a: Lane do !(lanes[a].valid & lanes[a].slot = s) end)))
  end;

invariant "one owner per line"
  forall l: Line do
    (lines[l].place = LINE_HEAD) =
      (exists i: 0..LINE_HEAD_COUNT-1 do i < line_head_count & line_heads[i] = l end)
    & (lines[l].place = LINE_TAG ->
        ((exists a: Lane do lanes[a].valid & lanes[a].slot = lines[l].tag
            & exists p: Part do p < LinesOf(lanes[a].request.kind)
                & lanes[a].line_index[p] = l end end)
         | (slots[lines[l].tag].busy
            & exists p: Part do p < LinesOf(slots[lines[l].tag].request.kind)
                & slots[lines[l].tag].line_index[p] = l end)))
    & (lines[l].place = LINE_OUTPUT ->
        exists i: 0..OUTPUT_DEPTH-1 do i < output_count
          & exists p: Part do p >= output[i].sent & p < output[i].line_count
              & output[i].line_index[p] = l end end)
  end;

invariant "no line is held twice"
  forall l: Line do
    LineReferences(l) =
      ((lines[l].place = LINE_TAG | lines[l].place = LINE_OUTPUT) ? 1 : 0)
  end;

invariant "list tails belong to their list"
  forall w: Way do
    way_valid[w] ->
      (slots[StoredTail(w)].busy
       & slots[StoredTail(w)].listed
       & slots[StoredTail(w)].link = LINK_LIST
       & slots[StoredTail(w)].way = w
       & !slots[StoredTail(w)].linked
       & slots[StoredTail(w)].request.source = StoredKey(w))
  end;

invariant "held and looked-up slots are handed over and not yet listed"
  forall a: Lane do
    (lookup[a] != SLOT_COUNT -> (slots[lookup[a]].busy & !slots[lookup[a]].listed))
    & (held[a] != SLOT_COUNT -> (slots[held[a]].busy & !slots[held[a]].listed))
  end
  & (lookup[1] != SLOT_COUNT -> lookup[0] != SLOT_COUNT)
  & (held[1] != SLOT_COUNT -> held[0] != SLOT_COUNT)
  & (held[0] != SLOT_COUNT -> lookup[0] != SLOT_COUNT);

invariant "every handed-over slot is held, looked up or listed"
  forall s: Slot do
    (slots[s].busy & !slots[s].listed) ->
      exists a: Lane do lookup[a] = s | held[a] = s end
  end;

invariant "slots in the emission stage are listed and on no queue"
  forall a: Lane do
    emitting[a] != SLOT_COUNT ->
      (slots[emitting[a]].busy & slots[emitting[a]].listed
       & !slots[emitting[a]].queued & !slots[emitting[a]].fresh)
  end
  & (emitting[1] != SLOT_COUNT -> emitting[0] < emitting[1]);

invariant "every done head is queued once or in the emission stage"
  forall s: Slot do
    (slots[s].busy & slots[s].listed) ->
      ((slots[s].queued | slots[s].fresh) -> (slots[s].done & slots[s].head))
      & !(slots[s].queued & slots[s].fresh)
      & ((slots[s].done & slots[s].head) ->
          (slots[s].queued | slots[s].fresh
           | exists a: Lane do emitting[a] = s end))
  end;

liveness "every request is answered"
  Idle();
