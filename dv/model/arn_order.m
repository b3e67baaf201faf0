-- Response ordering and commit, message level

const
  SOURCE_COUNT: 2;
  STREAM_COUNT: 1;
  SET_COUNT: 1;
  WAY_COUNT: 1;
  TAG_COUNT: 2;
  FAULT_SLOT_COUNT: 1;
  LINE_COUNT: 2;

  -- Cut the requests in flight at the requester to two, which keeps the
  -- run within minutes
  RECORD_COUNT: 2;

  HEADER_WINDOW: 2;
  WRITE_BUFFER_DEPTH: 2;
  EPOCH_COUNT: 4;
  SLOT_COUNT: TAG_COUNT + FAULT_SLOT_COUNT;

type
  Source: 0..SOURCE_COUNT-1;
  Stream: 0..STREAM_COUNT-1;
  SetIndex: 0..SET_COUNT-1;
  Way: 0..WAY_COUNT-1;
  Tag: 0..TAG_COUNT-1;
  Slot: 0..SLOT_COUNT-1;
  Line: 0..LINE_COUNT-1;
  RequestIndex: scalarset(RECORD_COUNT);
  RequesterTag: 0..RECORD_COUNT-1;
  Epoch: 0..EPOCH_COUNT-1;
  Part: 0..1;
  PartCount: 0..2;
  Count: 0..RECORD_COUNT;

  Op: enum {READ_SPLIT, WRITE_SPLIT, ATOMIC_LOAD};

  -- A regulator refusal takes the path of a malformed read or of a denied
  -- write or atomic, so it has no decision of its own
  Decision: enum {PERMIT, DENY, MALFORMED};
  Status: enum {STATUS_OK, STATUS_POISON, STATUS_FAULT, STATUS_FABRIC_ERROR};
  RecordState: enum {RECORD_FREE, RECORD_INTAKE, RECORD_OUTSTANDING};
  Link: enum {LINK_NONE, LINK_LIST, LINK_BYPASS};

  -- Requester side of one request, with the checker's own bookkeeping
  RequestRecord: record
    state: RecordState;
    source: Source;
    stream: Stream;
    ordered: boolean;
    op: Op;
    requester_tag: RequesterTag;
    decision: Decision;
    epoch: Epoch;
    old: boolean;
    ahead: Count;
    fabric_error: boolean;
    slot: Slot;
  end;

  -- Tag or fault slot context, order links and response state
  SlotEntry: record
    busy: boolean;
    source: Source;
    stream: Stream;
    requester_tag: RequesterTag;
    address: RequestIndex;
    op: Op;
    status: Status;
    epoch: Epoch;
    link: Link;
    set_index: SetIndex;
    way: Way;
    next: Slot;
    head: boolean;
    done: boolean;
    line_count: PartCount;
    line_index: array [Part] of Line;
    r_expected: PartCount;
    r_received: PartCount;
    b_expected: PartCount;
    b_received: PartCount;
    flits_in: PartCount;
  end;

  LineEntry: record
    busy: boolean;
    owner: Tag;
    written: boolean;
    token: RequestIndex;
    part: Part;
  end;

  ListEntry: record
    valid: boolean;
    source: Source;
    stream: Stream;
    tail: Slot;
  end;

  -- Fabric view of one AXI ID
  FabricEntry: record
    active: boolean;
    address: RequestIndex;
    op: Op;
    aw_count: PartCount;
    w_count: PartCount;
    r_sent: PartCount;
    b_sent: PartCount;
  end;

  RxEntry: record
    tag: Tag;
    remaining: PartCount;
    forward: boolean;
  end;

var
  requests: array [RequestIndex] of RequestRecord;
  intake: RequestIndex;
  intake_valid: boolean;
  slots: array [Slot] of SlotEntry;
  lines: array [Line] of LineEntry;
  lists: array [SetIndex] of array [Way] of ListEntry;
  bypass_pending: array [SetIndex] of boolean;
  fabric: array [Tag] of FabricEntry;
  rx_queue: array [0..HEADER_WINDOW-1] of RxEntry;
  rx_count: 0..HEADER_WINDOW;
  aw_queue: array [0..TAG_COUNT-1] of Tag;
  aw_count: 0..TAG_COUNT;
  write_buffer: array [0..WRITE_BUFFER_DEPTH-1] of Tag;
  write_buffer_count: 0..WRITE_BUFFER_DEPTH;
  epoch_counters: array [Epoch] of Count;
  commit_done: boolean;

-- Op properties

function LinesOf(op: Op): PartCount;
begin
  switch op
    case READ_SPLIT: return 2;
    case WRITE_SPLIT: return 0;
    case ATOMIC_LOAD: return 1;
  endswitch;
end;

function FlitsOf(op: Op): PartCount;
begin
  switch op
    case WRITE_SPLIT: return 2;
    case ATOMIC_LOAD: return 1;
  else
    return 0;
  endswitch;
end;

function ReadBurstsOf(op: Op): PartCount;
begin
  switch op
    case READ_SPLIT: return 2;
    case ATOMIC_LOAD: return 1;
  else
    return 0;
  endswitch;
end;

function WriteBurstsOf(op: Op): PartCount;
begin
  switch op
    case WRITE_SPLIT: return 2;
    case ATOMIC_LOAD: return 1;
  else
    return 0;
  endswitch;
end;

function IsReadOp(op: Op): boolean;
begin
  return op = READ_SPLIT;
end;

function SetOf(source: Source; stream: Stream): SetIndex;
begin
  -- Fold both sources onto one set, so equal streams collide
  return stream % SET_COUNT;
end;

-- Queries on the tables

function FreeTagCount(): 0..TAG_COUNT;
var count: 0..TAG_COUNT;
begin
  count := 0;
  for t: Tag do
    if !slots[t].busy then count := count + 1; endif;
  endfor;
  return count;
end;

function FreeLineCount(): 0..LINE_COUNT;
var count: 0..LINE_COUNT;
begin
  count := 0;
  for l: Line do
    if !lines[l].busy then count := count + 1; endif;
  endfor;
  return count;
end;

function FreeFaultSlotCount(): 0..FAULT_SLOT_COUNT;
var count: 0..FAULT_SLOT_COUNT;
begin
  count := 0;
  for s: Slot do
    if s >= TAG_COUNT & !slots[s].busy then count := count + 1; endif;
  endfor;
  return count;
end;

function MatchWay(set_index: SetIndex; source: Source; stream: Stream): boolean;
begin
  return exists w: Way do
    lists[set_index][w].valid
    & lists[set_index][w].source = source
    & lists[set_index][w].stream = stream
  end;
end;

function FreeWay(set_index: SetIndex): boolean;
begin
  return exists w: Way do !lists[set_index][w].valid end;
end;

function NeedsFabric(r: RequestIndex): boolean;
begin
  return requests[r].decision = PERMIT;
end;

-- Whether the order list table lets request r be decided now
function ListAdmits(r: RequestIndex): boolean;
var set_index: SetIndex;
begin
  if !requests[r].ordered then return true; endif;
  set_index := SetOf(requests[r].source, requests[r].stream);
  if MatchWay(set_index, requests[r].source, requests[r].stream) then
    return true;
  endif;
  if bypass_pending[set_index] then return false; endif;
  if FreeWay(set_index) then return true; endif;
  return !NeedsFabric(r);
end;

function ResourcesAdmit(r: RequestIndex): boolean;
begin
  if NeedsFabric(r) then
    return FreeTagCount() > 0 & FreeLineCount() >= LinesOf(requests[r].op);
  else
    return FreeFaultSlotCount() > 0;
  endif;
end;

function ExpectedStatus(r: RequestIndex): Status;
begin
  switch requests[r].decision
    case MALFORMED: return STATUS_FAULT;
    case DENY:
      if IsReadOp(requests[r].op) then return STATUS_POISON; endif;
      return STATUS_FAULT;
  else
    if requests[r].fabric_error then return STATUS_FABRIC_ERROR; endif;
    return STATUS_OK;
  endswitch;
end;

function ExpectedDataCount(r: RequestIndex): PartCount;
begin
  if ExpectedStatus(r) = STATUS_FAULT then return 0; endif;
  return LinesOf(requests[r].op);
end;

function CountedIn(e: Epoch): Count;
var count: Count;
begin
  count := 0;
  for q: RequestIndex do
    if requests[q].state != RECORD_FREE
       & requests[q].epoch = e then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function SameKey(a: RequestIndex; b: RequestIndex): boolean;
begin
  return requests[a].source = requests[b].source
    & requests[a].stream = requests[b].stream;
end;

-- Clearing of idle entries

procedure ClearSlot(s: Slot);
begin
  undefine slots[s];
  slots[s].busy := false;
end;

procedure ClearLine(l: Line);
begin
  undefine lines[l];
  lines[l].busy := false;
end;

procedure ClearList(set_index: SetIndex; w: Way);
begin
  undefine lists[set_index][w];
  lists[set_index][w].valid := false;
end;

procedure ClearFabric(t: Tag);
begin
  undefine fabric[t];
  fabric[t].active := false;
end;

procedure ClearRequest(r: RequestIndex);
begin
  undefine requests[r];
  requests[r].state := RECORD_FREE;
end;

procedure PopRx();
begin
  for i: 0..HEADER_WINDOW-1 do
    if i + 1 < rx_count then
      rx_queue[i] := rx_queue[i+1];
    else
      undefine rx_queue[i];
    endif;
  endfor;
  rx_count := rx_count - 1;
end;

procedure PopAw();
begin
  for i: 0..TAG_COUNT-1 do
    if i + 1 < aw_count then
      aw_queue[i] := aw_queue[i+1];
    else
      undefine aw_queue[i];
    endif;
  endfor;
  aw_count := aw_count - 1;
end;

procedure PopWriteBuffer();
begin
  for i: 0..WRITE_BUFFER_DEPTH-1 do
    if i + 1 < write_buffer_count then
      write_buffer[i] := write_buffer[i+1];
    else
      undefine write_buffer[i];
    endif;
  endfor;
  write_buffer_count := write_buffer_count - 1;
end;

-- Mark a tag done once every expected response is in
procedure UpdateDone(t: Tag);
begin
  if slots[t].r_received = slots[t].r_expected
     & slots[t].b_received = slots[t].b_expected then
    slots[t].done := true;
  endif;
end;

startstate
begin
  for r: RequestIndex do ClearRequest(r); endfor;
  undefine intake;
  intake_valid := false;
  for s: Slot do ClearSlot(s); endfor;
  for l: Line do ClearLine(l); endfor;
  for i: SetIndex do
    for w: Way do ClearList(i, w); endfor;
    bypass_pending[i] := false;
  endfor;
  for t: Tag do ClearFabric(t); endfor;
  undefine rx_queue;
  rx_count := 0;
  undefine aw_queue;
  aw_count := 0;
  undefine write_buffer;
  write_buffer_count := 0;
  for e: Epoch do epoch_counters[e] := 0; endfor;
  commit_done := true;
end;

-- A header arrives from the link and is compared

ruleset r: RequestIndex; source: Source; stream: Stream; ordered: boolean;
        op: Op; decision: Decision do
  rule "arrive"
    !intake_valid
    & rx_count < HEADER_WINDOW
    & requests[r].state = RECORD_FREE
    & (decision != MALFORMED | IsReadOp(op))
  ==>
  var requester_tag: RequesterTag;
      ahead: Count;
  begin
    -- Take the lowest free requester tag of the source
    requester_tag := 0;
    while exists q: RequestIndex do
        requests[q].state != RECORD_FREE
        & requests[q].source = source
        & requests[q].requester_tag = requester_tag
      end do
      requester_tag := requester_tag + 1;
    endwhile;

    -- Count older ordered requests of the same exact key
    ahead := 0;
    if ordered then
      for q: RequestIndex do
        if requests[q].state != RECORD_FREE & requests[q].ordered
           & requests[q].source = source & requests[q].stream = stream then
          ahead := ahead + 1;
        endif;
      endfor;
    endif;

    requests[r].state := RECORD_INTAKE;
    requests[r].source := source;
    requests[r].stream := stream;
    requests[r].ordered := ordered;
    requests[r].op := op;
    requests[r].requester_tag := requester_tag;
    requests[r].ahead := ahead;
    requests[r].old := false;
    requests[r].fabric_error := false;

    -- Compare under the current table and count under the current epoch
    requests[r].decision := decision;
    requests[r].epoch := 0;
    epoch_counters[0] := epoch_counters[0] + 1;

    intake := r;
    intake_valid := true;
  end;
end;

-- The oldest decided header takes its resources and is linked

rule "decide"
  intake_valid
  & ResourcesAdmit(intake)
  & ListAdmits(intake)
==>
var r: RequestIndex;
    s: Slot;
    t: Tag;
    l: Line;
    set_index: SetIndex;
    w: Way;
    k: PartCount;
begin
  r := intake;

  -- Take a tag and lines, or a fault slot
  if NeedsFabric(r) then
    s := 0;
    while slots[s].busy do s := s + 1; endwhile;
  else
    s := TAG_COUNT;
    while slots[s].busy do s := s + 1; endwhile;
  endif;

  slots[s].busy := true;
  slots[s].source := requests[r].source;
  slots[s].stream := requests[r].stream;
  slots[s].requester_tag := requests[r].requester_tag;
  slots[s].op := requests[r].op;
  slots[s].epoch := requests[r].epoch;
  slots[s].line_count := 0;
  requests[r].slot := s;

  if NeedsFabric(r) then
    t := s;
    slots[s].address := r;
    slots[s].status := STATUS_OK;
    slots[s].done := false;
    slots[s].r_expected := ReadBurstsOf(requests[r].op);
    slots[s].b_expected := WriteBurstsOf(requests[r].op);
    slots[s].r_received := 0;
    slots[s].b_received := 0;
    slots[s].flits_in := 0;
    k := 0;
    while k < LinesOf(requests[r].op) do
      l := 0;
      while lines[l].busy do l := l + 1; endwhile;
      lines[l].busy := true;
      lines[l].owner := t;
      lines[l].written := false;
      slots[s].line_index[k] := l;
      k := k + 1;
    endwhile;
    slots[s].line_count := LinesOf(requests[r].op);
  else
    slots[s].done := true;
    if requests[r].decision = DENY & IsReadOp(requests[r].op) then
      slots[s].status := STATUS_POISON;
      slots[s].line_count := LinesOf(requests[r].op);
    else
      slots[s].status := STATUS_FAULT;
    endif;
  endif;

  -- Link into the exact key's order list
  if requests[r].ordered then
    set_index := SetOf(requests[r].source, requests[r].stream);
    slots[s].set_index := set_index;
    if MatchWay(set_index, requests[r].source, requests[r].stream) then
      w := 0;
      while !(lists[set_index][w].valid
              & lists[set_index][w].source = requests[r].source
              & lists[set_index][w].stream = requests[r].stream) do
        w := w + 1;
      endwhile;
      assert !(requests[r].decision != PERMIT & requests[r].ahead = 0)
        "fault with nothing pending linked behind another request";
      slots[lists[set_index][w].tail].next := s;
      lists[set_index][w].tail := s;
      slots[s].link := LINK_LIST;
      slots[s].way := w;
      slots[s].head := false;
    elsif FreeWay(set_index) then
      w := 0;
      while lists[set_index][w].valid do w := w + 1; endwhile;
      assert requests[r].ahead = 0 "order list allocated behind pending requests";
      lists[set_index][w].valid := true;
      lists[set_index][w].source := requests[r].source;
      lists[set_index][w].stream := requests[r].stream;
      lists[set_index][w].tail := s;
      slots[s].link := LINK_LIST;
      slots[s].way := w;
      slots[s].head := true;
    else
      -- Send a fault on an idle key unlinked when its set is full
      assert requests[r].ahead = 0 "unlinked fault behind pending requests";
      slots[s].link := LINK_BYPASS;
      bypass_pending[set_index] := true;
    endif;
  else
    slots[s].link := LINK_NONE;
  endif;

  -- Hand the request to the AXI side
  if NeedsFabric(r) then
    t := s;
    assert !fabric[t].active "AXI ID still in use at the fabric";
    if WriteBurstsOf(requests[r].op) > 0 then
      aw_queue[aw_count] := t;
      aw_count := aw_count + 1;
    else
      fabric[t].active := true;
      fabric[t].address := r;
      fabric[t].op := requests[r].op;
      fabric[t].aw_count := 0;
      fabric[t].w_count := 0;
      fabric[t].r_sent := 0;
      fabric[t].b_sent := 0;
    endif;
  endif;

  -- Queue the data flits for forwarding or dropping
  if FlitsOf(requests[r].op) > 0 then
    rx_queue[rx_count].remaining := FlitsOf(requests[r].op);
    rx_queue[rx_count].forward := NeedsFabric(r);
    if NeedsFabric(r) then
      rx_queue[rx_count].tag := s;
    endif;
    rx_count := rx_count + 1;
  endif;

  requests[r].state := RECORD_OUTSTANDING;
  undefine intake;
  intake_valid := false;
end;

-- A data flit leaves the receive buffer

rule "data flit"
  rx_count > 0
  & (!rx_queue[0].forward | write_buffer_count < WRITE_BUFFER_DEPTH)
==>
var t: Tag;
begin
  if rx_queue[0].forward then
    t := rx_queue[0].tag;
    write_buffer[write_buffer_count] := t;
    write_buffer_count := write_buffer_count + 1;
    slots[t].flits_in := slots[t].flits_in + 1;
  endif;
  rx_queue[0].remaining := rx_queue[0].remaining - 1;
  if rx_queue[0].remaining = 0 then PopRx(); endif;
end;

-- AW leaves once every data flit of its write is inside

rule "aw issue"
  aw_count > 0
  & slots[aw_queue[0]].flits_in = FlitsOf(slots[aw_queue[0]].op)
==>
var t: Tag;
begin
  t := aw_queue[0];
  assert requests[slots[t].address].decision = PERMIT "denied request on AW";
  assert !fabric[t].active "AXI ID still in use at the fabric";
  fabric[t].active := true;
  fabric[t].address := slots[t].address;
  fabric[t].op := slots[t].op;
  fabric[t].aw_count := WriteBurstsOf(slots[t].op);
  fabric[t].w_count := 0;
  fabric[t].r_sent := 0;
  fabric[t].b_sent := 0;
  PopAw();
end;

-- The fabric takes a W beat only after its AW, the worst case AXI allows

rule "w beat"
  write_buffer_count > 0
  & fabric[write_buffer[0]].active
  & fabric[write_buffer[0]].aw_count > fabric[write_buffer[0]].w_count
==>
var t: Tag;
begin
  t := write_buffer[0];
  assert requests[fabric[t].address].decision = PERMIT "denied request on W";
  fabric[t].w_count := fabric[t].w_count + 1;
  PopWriteBuffer();
end;

-- The fabric answers any outstanding burst, in order within one ID

ruleset t: Tag; failure: boolean do
  rule "r burst"
    fabric[t].active
    & fabric[t].r_sent < ReadBurstsOf(fabric[t].op)
    & (fabric[t].op != ATOMIC_LOAD | fabric[t].w_count = 1)
  ==>
  var part: Part;
      l: Line;
  begin
    part := fabric[t].r_sent;
    fabric[t].r_sent := fabric[t].r_sent + 1;
    if failure then requests[fabric[t].address].fabric_error := true; endif;

    -- Receive R at the tracker
    if !slots[t].busy | slots[t].done | slots[t].r_received >= slots[t].r_expected then
      error "unexpected R";
    endif;
    l := slots[t].line_index[part];
    assert lines[l].busy & lines[l].owner = t "R into a line the tag does not own";
    lines[l].written := true;
    lines[l].token := fabric[t].address;
    lines[l].part := part;
    slots[t].r_received := slots[t].r_received + 1;
    if failure then slots[t].status := STATUS_FABRIC_ERROR; endif;
    UpdateDone(t);

    if fabric[t].r_sent = ReadBurstsOf(fabric[t].op)
       & fabric[t].b_sent = WriteBurstsOf(fabric[t].op) then
      ClearFabric(t);
    endif;
  end;

  rule "b response"
    fabric[t].active
    & fabric[t].b_sent < WriteBurstsOf(fabric[t].op)
    & fabric[t].w_count > fabric[t].b_sent
  ==>
  begin
    fabric[t].b_sent := fabric[t].b_sent + 1;
    if failure then requests[fabric[t].address].fabric_error := true; endif;

    -- Receive B at the tracker
    if !slots[t].busy | slots[t].done | slots[t].b_received >= slots[t].b_expected then
      error "unexpected B";
    endif;
    slots[t].b_received := slots[t].b_received + 1;
    if failure then slots[t].status := STATUS_FABRIC_ERROR; endif;
    UpdateDone(t);

    if fabric[t].r_sent = ReadBurstsOf(fabric[t].op)
       & fabric[t].b_sent = WriteBurstsOf(fabric[t].op) then
      ClearFabric(t);
    endif;
  end;
end;

-- An eligible response leaves on the link

ruleset s: Slot do
  rule "emit"
    slots[s].busy
    & slots[s].done
    & (slots[s].link != LINK_LIST | slots[s].head)
  ==>
  var r: RequestIndex;
      found: boolean;
      set_index: SetIndex;
      w: Way;
      l: Line;
  begin
    -- Route by source and requester tag
    found := false;
    for q: RequestIndex do
      if requests[q].state = RECORD_OUTSTANDING
         & requests[q].source = slots[s].source
         & requests[q].requester_tag = slots[s].requester_tag then
        if found then error "two requests share source and requester tag"; endif;
        found := true;
        r := q;
      endif;
    endfor;
    if !found then error "response for no outstanding request"; endif;

    -- Check status, data and order at the requester
    assert requests[r].slot = s "response from another request's slot";
    assert slots[s].status = ExpectedStatus(r) "wrong response status";
    assert slots[s].line_count = ExpectedDataCount(r) "wrong data flit count";
    if s < TAG_COUNT then
      for k: Part do
        if k < slots[s].line_count then
          l := slots[s].line_index[k];
          assert lines[l].busy & lines[l].owner = s & lines[l].written
                 & lines[l].token = r & lines[l].part = k
            "response carries another request's data";
        endif;
      endfor;
    endif;
    assert !requests[r].ordered | requests[r].ahead = 0 "ordered response overtook an older one";

    -- Advance the order list
    if slots[s].link = LINK_LIST then
      set_index := slots[s].set_index;
      w := slots[s].way;
      assert lists[set_index][w].valid "emitted slot on a freed list";
      if lists[set_index][w].tail = s then
        ClearList(set_index, w);
      else
        slots[slots[s].next].head := true;
      endif;
    elsif slots[s].link = LINK_BYPASS then
      bypass_pending[slots[s].set_index] := false;
    endif;

    -- Return lines and the slot, and uncount the request
    if s < TAG_COUNT then
      for k: Part do
        if k < slots[s].line_count then ClearLine(slots[s].line_index[k]); endif;
      endfor;
    endif;
    epoch_counters[slots[s].epoch] := epoch_counters[slots[s].epoch] - 1;
    ClearSlot(s);

    -- Retire the request at the requester
    if requests[r].ordered then
      for q: RequestIndex do
        if q != r & requests[q].state != RECORD_FREE & requests[q].ordered
           & SameKey(q, r) then
          assert requests[q].ahead > 0 "order bookkeeping";
          requests[q].ahead := requests[q].ahead - 1;
        endif;
      endfor;
    endif;
    ClearRequest(r);
  end;
end;

-- Software writes COMMIT, which is refused without effect while the
-- next epoch still has requests counted. Epochs are held as their age
-- behind the current epoch, which maps one to one onto the four
-- counters indexed by absolute epoch, and age 3 is the next epoch.

rule "commit"
  epoch_counters[EPOCH_COUNT-1] = 0
==>
var carried: Count;
begin
  for q: RequestIndex do
    if requests[q].state != RECORD_FREE then
      requests[q].old := true;
      requests[q].epoch := (requests[q].epoch + 1) % EPOCH_COUNT;
    endif;
  endfor;
  for s: Slot do
    if slots[s].busy then
      slots[s].epoch := (slots[s].epoch + 1) % EPOCH_COUNT;
    endif;
  endfor;
  carried := epoch_counters[EPOCH_COUNT-1];
  for e: Epoch do
    if e > 0 then
      epoch_counters[EPOCH_COUNT-e] := epoch_counters[EPOCH_COUNT-1-e];
    endif;
  endfor;
  epoch_counters[0] := carried;
  commit_done := false;
end;

rule "commit done"
  !commit_done
  & forall e: Epoch do e = 0 | epoch_counters[e] = 0 end
==>
begin
  commit_done := true;
end;

-- Properties

invariant "commit done only after older epochs retire"
  commit_done ->
    forall q: RequestIndex do !(requests[q].state != RECORD_FREE & requests[q].old) end;

invariant "epoch counters match compared requests"
  forall e: Epoch do
    epoch_counters[e] = CountedIn(e)
  end;

invariant "one owner per slot"
  forall s: Slot do
    slots[s].busy ->
      (exists q: RequestIndex do
        requests[q].state = RECORD_OUTSTANDING & requests[q].slot = s end)
  end
  & forall q: RequestIndex do
    requests[q].state = RECORD_OUTSTANDING ->
      (slots[requests[q].slot].busy
       & forall p: RequestIndex do
           p = q | requests[p].state != RECORD_OUTSTANDING
           | requests[p].slot != requests[q].slot end)
  end;

invariant "one owner per line"
  forall l: Line do
    lines[l].busy ->
      (slots[lines[l].owner].busy
       & exists k: Part do
           k < slots[lines[l].owner].line_count & slots[lines[l].owner].line_index[k] = l end)
  end
  & forall t: Tag do
    slots[t].busy ->
      forall k: Part do
        k < slots[t].line_count -> (lines[slots[t].line_index[k]].busy
                                    & lines[slots[t].line_index[k]].owner = t)
      end
  end;

invariant "list tails belong to their list"
  forall i: SetIndex do forall w: Way do
    lists[i][w].valid ->
      (slots[lists[i][w].tail].busy
       & slots[lists[i][w].tail].link = LINK_LIST
       & slots[lists[i][w].tail].set_index = i
       & slots[lists[i][w].tail].way = w)
  end end;

invariant "fault on an idle key never waits on the fabric"
  !(intake_valid
    & requests[intake].decision != PERMIT
    & requests[intake].ahead = 0
    & FreeFaultSlotCount() > 0
    & !ListAdmits(intake)
    & !bypass_pending[SetOf(requests[intake].source, requests[intake].stream)]);

liveness "every request is answered"
  forall q: RequestIndex do requests[q].state = RECORD_FREE end;
