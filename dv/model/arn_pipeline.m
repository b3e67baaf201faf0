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
  EPOCH_COUNT: 4;
  TAG_HEAD_COUNT: 2;
  LINE_HEAD_COUNT: 2;
  FAULT_HEAD_COUNT: 1;
  SLOT_COUNT: TAG_COUNT + FAULT_SLOT_COUNT;

  -- Cut the headers in flight from compare to emission to three, which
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
  -- FAULT: denied or malformed, answered from a fault slot.
  Kind: enum {READ_SPLIT, ATOMIC, FAULT};
  Link: enum {LINK_LIST, LINK_BYPASS};
  Place: enum {IN_POOL, IN_HEAD, IN_USE};
  LinePlace: enum {LINE_POOL, LINE_HEAD, LINE_TAG, LINE_OUTPUT};

  -- One header from its compare stage on, with the checker's bookkeeping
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
    link: Link;
    way: Way;
  end;

  SlotEntry: record
    busy: boolean;
    request: Request;
    link: Link;
    way: Way;
    next: Slot;
    head: boolean;
    done: boolean;
    line_index: array [Part] of Line;
    r_received: PartCount;
    b_received: PartCount;
  end;

  WayEntry: record
    valid: boolean;
    source: Source;
    tail: Slot;
    empty: boolean;
  end;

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
  -- Decision queue and the stage 6 register
  queue: array [0..QUEUE_DEPTH-1] of Request;
  queue_count: QueueCount;
  lanes: array [Lane] of LaneEntry;

  -- Tag and fault slot state, order lists
  slots: array [Slot] of SlotEntry;
  ways: array [Way] of WayEntry;
  bypass_pending: boolean;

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
  epoch_counters: array [Epoch] of Count;
  commit_done: boolean;

  -- Headers compared in the current cycle
  arrivals: array [Lane] of Request;
  arrival_count: 0..LANE_COUNT;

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

function Eligible(s: Slot): boolean;
begin
  return slots[s].busy & slots[s].done
    & (slots[s].link = LINK_BYPASS | slots[s].head);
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
  count := queue_count;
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
    | (exists l: Lane do lanes[l].valid & lanes[l].request.old end)
    | (exists s: Slot do slots[s].busy & slots[s].request.old end);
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

procedure ClearWay(w: Way);
begin
  undefine ways[w];
  ways[w].valid := false;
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

startstate
begin
  undefine queue;
  queue_count := 0;
  for l: Lane do ClearLane(l); endfor;
  for s: Slot do ClearSlot(s); endfor;
  for w: Way do ClearWay(w); endfor;
  bypass_pending := false;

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
  for e: Epoch do epoch_counters[e] := 0; endfor;
  commit_done := true;
  ClearArrivals();
end;

-- Headers compared in this cycle, up to two

ruleset source: Source; kind: Kind do
  rule "header compared"
    arrival_count < LANE_COUNT
    & queue_count + arrival_count < QUEUE_DEPTH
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

-- One clock edge, with the emissions, fabric responses and APB COMMIT
-- write of the cycle as inputs

ruleset first: SlotOrNone; second: SlotOrNone;
        r_input: TagOrNone; b_input: TagOrNone; commit_input: boolean do
  rule "clock"
    (r_input = TAG_COUNT | fabric[r_input].r_pending > 0)
    & (b_input = TAG_COUNT | fabric[b_input].b_pending > 0)
    & (first = SLOT_COUNT | Eligible(first))
    & (second = SLOT_COUNT | (first != SLOT_COUNT & first < second & Eligible(second)))
    & output_count + OutputNeeded(first) + OutputNeeded(second) <= OUTPUT_DEPTH
  ==>
  var
    emit: array [Slot] of boolean;
    tail_emitted: array [Way] of boolean;
    tail_appended: array [Way] of boolean;
    way_matched: array [Way] of boolean;
    successor: array [Slot] of SlotOrNone;

    take: array [Lane] of boolean;
    take_slot: array [Lane] of Slot;
    take_lines: array [Lane] of array [Part] of Line;
    take_link: array [Lane] of Link;
    take_way: array [Lane] of Way;
    take_new_way: array [Lane] of boolean;
    stalled: boolean;
    tag_used: 0..TAG_HEAD_COUNT;
    line_used: 0..LINE_HEAD_COUNT;
    fault_used: 0..FAULT_HEAD_COUNT;
    need_lines: PartCount;
    found: boolean;
    w: Way;
    bypass_now: boolean;

    predecessor: SlotOrNone;
    chained: boolean;
    lane_head: array [Lane] of boolean;
    s: Slot;
    t: Tag;
    l: Line;
    part: Part;
    accepted: boolean;
    carried: Count;
    done_ready: boolean;
    freed_tag: array [Tag] of boolean;
    freed_fault: array [Slot] of boolean;
    freed_line: array [Line] of boolean;
    new_count: QueueCount;
  begin
    -- Sample the registered counters for COMMIT and commit-done
    accepted := commit_input & epoch_counters[EPOCH_COUNT-1] = 0;
    done_ready := forall e: Epoch do e = 0 | epoch_counters[e] = 0 end;

    for x: Slot do emit[x] := (x = first | x = second); successor[x] := SLOT_COUNT; endfor;
    for x: Way do
      tail_emitted[x] := false;
      tail_appended[x] := false;
      way_matched[x] := false;
    endfor;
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
        assert ways[w].valid & !ways[w].empty & ways[w].source = slots[x].request.source
          "emitted slot is not on its list";
        if ways[w].tail = x then
          tail_emitted[w] := true;
        else
          successor[x] := slots[x].next;
        endif;
      endif;
    endfor;

    -- Stage 5: take tags, lines, fault slots and list ways for up to two lanes
    stalled := false;
    tag_used := 0;
    line_used := 0;
    fault_used := 0;
    bypass_now := bypass_pending;
    for a: Lane do
      take[a] := false;
      if !stalled & a < queue_count then
        take_new_way[a] := false;
        if queue[a].kind = FAULT then
          if fault_used < fault_head_count then
            take_slot[a] := fault_heads[fault_used];
          else
            stalled := true;
          endif;
        else
          need_lines := LinesOf(queue[a].kind);
          if tag_used < tag_head_count & line_used + need_lines <= line_head_count then
            take_slot[a] := tag_heads[tag_used];
            for p: Part do
              if p < need_lines then take_lines[a][p] := line_heads[line_used + p]; endif;
            endfor;
          else
            stalled := true;
          endif;
        endif;

        if !stalled then
          -- Match the exact key, then lane A's new list, then a free way
          found := false;
          for x: Way do
            if !found & ways[x].valid & ways[x].source = queue[a].source then
              found := true;
              w := x;
            endif;
          endfor;
          if !found & a = 1 & take[0] & take_new_way[0]
             & queue[0].source = queue[a].source then
            found := true;
            w := take_way[0];
          endif;
          if found then
            take_link[a] := LINK_LIST;
            take_way[a] := w;
          elsif bypass_now then
            stalled := true;
          else
            for x: Way do
              if !found & !ways[x].valid & !(a = 1 & take[0] & take_new_way[0] & take_way[0] = x) then
                found := true;
                w := x;
              endif;
            endfor;
            if found then
              take_link[a] := LINK_LIST;
              take_way[a] := w;
              take_new_way[a] := true;
            elsif queue[a].kind = FAULT then
              assert queue[a].ahead = 0 "unlinked fault behind pending requests";
              take_link[a] := LINK_BYPASS;
              bypass_now := true;
            else
              stalled := true;
            endif;
          endif;
        endif;

        if !stalled then
          take[a] := true;
          if queue[a].kind = FAULT then
            fault_used := fault_used + 1;
          else
            tag_used := tag_used + 1;
            line_used := line_used + LinesOf(queue[a].kind);
          endif;
          if take_link[a] = LINK_LIST & !take_new_way[a] then
            way_matched[take_way[a]] := true;
          endif;
        endif;
      endif;
    endfor;

    -- Stage 6: append to the lists, forwarding a tail emitted in this cycle
    for a: Lane do
      if lanes[a].valid & lanes[a].link = LINK_LIST then
        w := lanes[a].way;
        assert ways[w].valid "append to a list freed since its lookup";
        assert ways[w].source = lanes[a].request.source "append to another key's list";
        chained := a = 1 & lanes[0].valid & lanes[0].link = LINK_LIST & lanes[0].way = w;
        if chained then
          predecessor := lanes[0].slot;
        elsif ways[w].empty | tail_emitted[w] then
          predecessor := SLOT_COUNT;
        else
          predecessor := ways[w].tail;
        endif;
        assert (predecessor = SLOT_COUNT) = (lanes[a].request.ahead = 0)
          "append position disagrees with request order";
        if predecessor != SLOT_COUNT & !chained then
          assert slots[predecessor].request.source = lanes[a].request.source
            "request linked behind another key";
        endif;
        s := lanes[a].slot;
        lane_head[a] := predecessor = SLOT_COUNT;
        if predecessor != SLOT_COUNT then
          slots[predecessor].next := s;
        endif;
        tail_appended[w] := true;
      endif;
    endfor;

    -- Write the context and issue to the fabric
    for a: Lane do
      if lanes[a].valid then
        s := lanes[a].slot;
        slots[s].busy := true;
        slots[s].request := lanes[a].request;
        slots[s].link := lanes[a].link;
        slots[s].done := lanes[a].request.kind = FAULT;
        if lanes[a].link = LINK_LIST then
          slots[s].way := lanes[a].way;
          slots[s].head := lane_head[a];
        endif;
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

    -- Update the list tails, keep or free the lists whose tail left
    for x: Way do
      for a: Lane do
        if lanes[a].valid & lanes[a].link = LINK_LIST & lanes[a].way = x then
          ways[x].tail := lanes[a].slot;
          ways[x].empty := false;
        endif;
      endfor;
      if tail_emitted[x] & !tail_appended[x] then
        if way_matched[x] then
          undefine ways[x].tail;
          ways[x].empty := true;
        else
          ClearWay(x);
        endif;
      endif;
    endfor;

    -- Mark the successors of emitted slots as heads
    for x: Slot do
      if emit[x] & successor[x] != SLOT_COUNT then
        slots[successor[x]].head := true;
      endif;
    endfor;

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
        slots[x].done := true;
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

    -- Load stage 6 from stage 5 and pop the decision queue
    new_count := 0;
    for a: Lane do
      ClearLane(a);
      if take[a] then
        new_count := new_count + 1;
        lanes[a].valid := true;
        lanes[a].request := queue[a];
        lanes[a].slot := take_slot[a];
        lanes[a].link := take_link[a];
        if take_link[a] = LINK_LIST then
          lanes[a].way := take_way[a];
        endif;
        if take_link[a] = LINK_BYPASS then
          bypass_pending := true;
        endif;
        if take_new_way[a] then
          ways[take_way[a]].valid := true;
          ways[take_way[a]].source := queue[a].source;
          ways[take_way[a]].empty := true;
        endif;
        if queue[a].kind != FAULT then
          for p: Part do
            if p < LinesOf(queue[a].kind) then
              lanes[a].line_index[p] := take_lines[a][p];
              lines[take_lines[a][p]].place := LINE_TAG;
              lines[take_lines[a][p]].tag := take_slot[a];
              lines[take_lines[a][p]].written := false;
            endif;
          endfor;
          tag_place[take_slot[a]] := IN_USE;
        else
          fault_place[take_slot[a]] := IN_USE;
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

    -- Push the headers compared in this cycle and count them
    for a: Lane do
      if a < arrival_count then
        queue[queue_count] := arrivals[a];
        queue_count := queue_count + 1;
        epoch_counters[0] := epoch_counters[0] + 1;
      endif;
    endfor;

    -- Commit, with its clear taking priority over the done set
    if accepted then
      for i: 0..QUEUE_DEPTH-1 do
        if i < queue_count then AgeRequest(queue[i]); endif;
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
    (ways[w].valid & !ways[w].empty) ->
      (slots[ways[w].tail].busy
       & slots[ways[w].tail].link = LINK_LIST
       & slots[ways[w].tail].way = w)
  end;

liveness "every request is answered"
  Idle();
