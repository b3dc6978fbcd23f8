-- Remote and local lines are explored from separate start states, since they
-- share only port B. Each side sees the other's port B traffic as a lost cycle.

const
  OUT_DEPTH: 2;
  ACK_DEPTH: 2;
  FAR_SNOOP_DEPTH: 2;
  IN_DEPTH: 3;
  SNOOP_DEPTH: 2;
  SNOOP_RESERVED: 1;
  LINES: 3;
  SETS: 2;
  WAYS: 2;
  -- far requests and local-home snoops accepted between two idle points
  LOCAL_ARRIVALS: 2;

  -- each of these set false gives the rule as first planned
  LIVE_ONLY: true;
  SAME_CYCLE_WAKE: true;
  ACK_MOVE_CARRY: true;
  FILTER_MERGE_AT_RESULT: true;
  PRESERVE_PENDING_GRANT: true;
  VICTIM_SKIPS_SNOOPED: true;
  JOIN_ONLY_SENT: true;

type
  Config: enum { REMOTE, LOCAL };
  Index: 0..2;
  OutIndex: 0..OUT_DEPTH-1;
  AckIndex: 0..ACK_DEPTH-1;
  FarSnoopIndex: 0..FAR_SNOOP_DEPTH-1;
  InIndex: 0..IN_DEPTH-1;
  SnoopIndex: 0..SNOOP_DEPTH-1;
  Line: 0..LINES-1;
  SetIndex: 0..SETS-1;
  WayIndex: 0..WAYS-1;

  BlockKind: enum { BLOCK_OUT, BLOCK_ACK, BLOCK_FAR_SNOOP, BLOCK_IN, BLOCK_SNOOP };
  Blocker: record
    kind: BlockKind;
    index: Index;
  end;

  -- remote configuration
  OutState: enum { OUT_FREE, OUT_LOOKUP, OUT_WAIT, OUT_WOKEN, OUT_SENT, OUT_ARRIVED };
  OutEntry: record
    state: OutState;
    blocker: Blocker;
  end;
  FarSnoopState: enum { FS_FREE, FS_LOOKUP, FS_WAIT, FS_WOKEN, FS_ISSUED };
  FarSnoopEntry: record
    state: FarSnoopState;
    blocker: Blocker;
  end;
  PortA: record
    valid: boolean;
    entry: OutIndex;
    out_match: array[OutIndex] of boolean;
    ack_match: array[AckIndex] of boolean;
  end;
  PortBRemote: record
    valid: boolean;
    entry: FarSnoopIndex;
    out_match: array[OutIndex] of boolean;
    ack_match: array[AckIndex] of boolean;
    snoop_match: array[FarSnoopIndex] of boolean;
  end;

  -- local configuration
  InState: enum { IN_FREE, IN_LOOKUP, IN_WAIT, IN_WOKEN, IN_FILTER_QUEUED, IN_FILTER,
                  IN_VICTIM_WAIT, IN_ISSUED, IN_ANSWERED, IN_REMOVE_QUEUED };
  Opcode: enum { READ_SHARED, READ_UNIQUE, WRITE_BACK };
  InEntry: record
    state: InState;
    line: Line;
    opcode: Opcode;
    blocker: Blocker;
  end;
  SnoopKind: enum { SNOOP_SHARED, SNOOP_UNIQUE, BACK_INVALIDATE };
  SnoopState: enum { SN_FREE, SN_QUEUED, SN_LOOKUP, SN_WAIT, SN_WOKEN, SN_FILTER_QUEUED, SN_FILTER,
                     SN_SENT, SN_UPDATE_QUEUED, SN_JOINED, SN_WRITE };
  SnoopEntry: record
    state: SnoopState;
    kind: SnoopKind;
    line: Line;
    keep_grant: boolean;
    blocker: Blocker;
  end;
  PortBLocal: record
    valid: boolean;
    is_snoop: boolean;
    entry: Index;
    in_match: array[InIndex] of boolean;
    snoop_match: array[SnoopIndex] of boolean;
  end;
  FilterState: enum { FILTER_S, FILTER_E };
  Way: record
    valid: boolean;
    line: Line;
    state: FilterState;
  end;
  Word: array[WayIndex] of Way;
  FilterOp: enum { OP_ALLOCATE, OP_REMOVE, OP_SNOOP_LOOKUP, OP_SNOOP_UPDATE };
  FilterResult: record
    valid: boolean;
    op: FilterOp;
    entry: Index;
    set: SetIndex;
    word: Word;
  end;
  QueueEntry: record
    valid: boolean;
    word: Word;
  end;

var
  config: Config;

  out_entries: array[OutIndex] of OutEntry;
  ack_entries: array[AckIndex] of boolean;
  far_snoops: array[FarSnoopIndex] of FarSnoopEntry;
  port_a: PortA;
  port_b_remote: PortBRemote;

  in_entries: array[InIndex] of InEntry;
  snoops: array[SnoopIndex] of SnoopEntry;
  port_b_local: PortBLocal;
  filter_ram: array[SetIndex] of Word;
  set_valid: array[SetIndex] of boolean;
  round_robin: array[SetIndex] of WayIndex;
  write_queue: array[SetIndex] of QueueEntry;
  filter_result: FilterResult;

  -- reference state, not hardware
  golden: array[SetIndex] of Word;
  far_holds: array[Line] of boolean;
  arrivals_left: 0..LOCAL_ARRIVALS;

function set_of(l: Line): SetIndex;
begin
  return 0;
end;

function partial_key(l: Line): 0..1;
begin
  return l % 2;
end;

-- common helpers

procedure clear_word(var w: Word);
begin
  for way: WayIndex do
    undefine w[way];
    w[way].valid := false;
  endfor;
end;

function word_equal(a: Word; b: Word): boolean;
begin
  for way: WayIndex do
    if a[way].valid != b[way].valid then return false; endif;
    if a[way].valid then
      if a[way].line != b[way].line | a[way].state != b[way].state then return false; endif;
    endif;
  endfor;
  return true;
end;

function find_way(w: Word; l: Line): 0..WAYS;
begin
  for way: WayIndex do
    if w[way].valid & w[way].line = l then return way; endif;
  endfor;
  return WAYS;
end;

-- the newest contents of a set, read through the write queue
function newest_holds(s: SetIndex; l: Line): boolean;
begin
  if write_queue[s].valid then return find_way(write_queue[s].word, l) != WAYS; endif;
  if set_valid[s] then return find_way(filter_ram[s], l) != WAYS; endif;
  return false;
end;

function newest_is_golden(s: SetIndex): boolean;
var w: Word;
begin
  if write_queue[s].valid then return word_equal(write_queue[s].word, golden[s]); endif;
  if set_valid[s] then return word_equal(filter_ram[s], golden[s]); endif;
  clear_word(w);
  return word_equal(w, golden[s]);
end;

procedure undefine_remote();
begin
  undefine out_entries; undefine ack_entries; undefine far_snoops;
  undefine port_a; undefine port_b_remote;
end;

procedure undefine_local();
begin
  undefine in_entries; undefine snoops; undefine port_b_local;
  undefine filter_ram; undefine set_valid; undefine round_robin;
  undefine write_queue; undefine filter_result; undefine golden; undefine far_holds;
  undefine arrivals_left;
end;

-- remote configuration: match rules at stage 2

-- a local request waits for an outbound or CompAck table entry of its line
function out_blocks(e: OutEntry): boolean;
begin
  if LIVE_ONLY then
    return e.state = OUT_SENT | e.state = OUT_ARRIVED;
  else
    return e.state != OUT_FREE;
  endif;
end;

function far_snoop_blocks(e: FarSnoopEntry): boolean;
begin
  if LIVE_ONLY then
    return e.state = FS_ISSUED;
  else
    return e.state != FS_FREE;
  endif;
end;

startstate "remote"
begin
  undefine_local();
  config := REMOTE;
  for i: OutIndex do undefine out_entries[i]; out_entries[i].state := OUT_FREE; endfor;
  for i: AckIndex do ack_entries[i] := false; endfor;
  for i: FarSnoopIndex do undefine far_snoops[i]; far_snoops[i].state := FS_FREE; endfor;
  undefine port_a; port_a.valid := false;
  undefine port_b_remote; port_b_remote.valid := false;
end;

-- one clock of the remote configuration
--   request: a local request is offered to port A
--   port_b: 0 idle, 1 a far snoop is decoded and offered, 2 taken by the local domain
--   response: far response decoded for outbound entry response-1
--   deliver, to_ack: data or completion delivered to the local requester for
--     entry deliver-1, a read moving to the CompAck table
--   comp_ack: local CompAck frees CompAck table entry comp_ack-1
--   snoop_done: local caches answered far snoop entry snoop_done-1
ruleset request: boolean; port_b: 0..2; response: 0..OUT_DEPTH; deliver: 0..OUT_DEPTH;
        to_ack: boolean; comp_ack: 0..ACK_DEPTH; snoop_done: 0..FAR_SNOOP_DEPTH do
rule "remote cycle"
  config = REMOTE
  & (response = 0 | out_entries[response-1].state = OUT_SENT)
  & (deliver = 0 | out_entries[deliver-1].state = OUT_ARRIVED)
  & (deliver != 0 | !to_ack)
  & (comp_ack = 0 | ack_entries[comp_ack-1])
  & (snoop_done = 0 | far_snoops[snoop_done-1].state = FS_ISSUED)
==>
var
  old_out: array[OutIndex] of OutEntry;
  old_ack: array[AckIndex] of boolean;
  old_snoop: array[FarSnoopIndex] of FarSnoopEntry;
  old_a: PortA;
  old_b: PortBRemote;
  freed_out: array[OutIndex] of boolean;
  freed_ack: array[AckIndex] of boolean;
  freed_snoop: array[FarSnoopIndex] of boolean;
  was_waiting_out: array[OutIndex] of boolean;
  was_waiting_snoop: array[FarSnoopIndex] of boolean;
  blocked: boolean;
  ideal: boolean;
  blocker: Blocker;
  new_ack: 0..ACK_DEPTH;
  chosen: 0..OUT_DEPTH;
  chosen_snoop: 0..FAR_SNOOP_DEPTH;
  allocated_a: 0..OUT_DEPTH;
begin
  old_out := out_entries;
  old_ack := ack_entries;
  old_snoop := far_snoops;
  old_a := port_a;
  old_b := port_b_remote;
  for i: OutIndex do freed_out[i] := false; was_waiting_out[i] := old_out[i].state = OUT_WAIT; endfor;
  for i: AckIndex do freed_ack[i] := false; endfor;
  for i: FarSnoopIndex do freed_snoop[i] := false; was_waiting_snoop[i] := old_snoop[i].state = FS_WAIT; endfor;

  -- link receive decode marks response arrived
  if response != 0 then
    out_entries[response-1].state := OUT_ARRIVED;
  endif;

  -- delivery to the local requester
  new_ack := ACK_DEPTH;
  if deliver != 0 then
    undefine out_entries[deliver-1];
    out_entries[deliver-1].state := OUT_FREE;
    freed_out[deliver-1] := true;
    if to_ack then
      for j: AckIndex do
        if new_ack = ACK_DEPTH & !old_ack[j] then new_ack := j; endif;
      endfor;
      assert new_ack != ACK_DEPTH "CompAck table full";
      ack_entries[new_ack] := true;
    endif;
  endif;

  if comp_ack != 0 then
    ack_entries[comp_ack-1] := false;
    freed_ack[comp_ack-1] := true;
  endif;

  if snoop_done != 0 then
    undefine far_snoops[snoop_done-1];
    far_snoops[snoop_done-1].state := FS_FREE;
    freed_snoop[snoop_done-1] := true;
  endif;

  -- the move to the CompAck table carries a pending match along
  if ACK_MOVE_CARRY & deliver != 0 & new_ack != ACK_DEPTH then
    if old_a.valid then
      if old_a.out_match[deliver-1] then old_a.ack_match[new_ack] := true; endif;
    endif;
    if old_b.valid then
      if old_b.out_match[deliver-1] then old_b.ack_match[new_ack] := true; endif;
    endif;
  endif;

  -- port A stage 2: full compare of candidates
  if old_a.valid then
    blocked := false;
    ideal := false;
    for k: OutIndex do
      if k != old_a.entry & out_blocks(old_out[k]) then
        ideal := true;
        if old_a.out_match[k] then blocked := true; blocker.kind := BLOCK_OUT; blocker.index := k; endif;
      endif;
    endfor;
    for j: AckIndex do
      if old_ack[j] then
        ideal := true;
        if old_a.ack_match[j] then blocked := true; blocker.kind := BLOCK_ACK; blocker.index := j; endif;
      endif;
    endfor;
    assert ideal = blocked "port A lookup missed an entry allocated in an earlier cycle";
    if blocked then
      out_entries[old_a.entry].state := OUT_WAIT;
      out_entries[old_a.entry].blocker := blocker;
    else
      out_entries[old_a.entry].state := OUT_SENT;
      undefine out_entries[old_a.entry].blocker;
    endif;
  endif;

  -- port B stage 2: far snoop
  if old_b.valid then
    blocked := false;
    ideal := false;
    for k: OutIndex do
      if old_out[k].state = OUT_ARRIVED then
        ideal := true;
        if old_b.out_match[k] then blocked := true; blocker.kind := BLOCK_OUT; blocker.index := k; endif;
      endif;
    endfor;
    for j: AckIndex do
      if old_ack[j] then
        ideal := true;
        if old_b.ack_match[j] then blocked := true; blocker.kind := BLOCK_ACK; blocker.index := j; endif;
      endif;
    endfor;
    for f: FarSnoopIndex do
      if f != old_b.entry & far_snoop_blocks(old_snoop[f]) then
        ideal := true;
        if old_b.snoop_match[f] then blocked := true; blocker.kind := BLOCK_FAR_SNOOP; blocker.index := f; endif;
      endif;
    endfor;
    assert ideal = blocked "port B lookup missed an entry allocated in an earlier cycle";
    if blocked then
      far_snoops[old_b.entry].state := FS_WAIT;
      far_snoops[old_b.entry].blocker := blocker;
    else
      -- a snoop decoded after the response must not reach a requester before its CompAck
      for k: OutIndex do
        assert old_out[k].state != OUT_ARRIVED "far snoop issued after response arrived";
      endfor;
      for j: AckIndex do
        assert !old_ack[j] "far snoop issued before CompAck";
      endfor;
      far_snoops[old_b.entry].state := FS_ISSUED;
      undefine far_snoops[old_b.entry].blocker;
    endif;
  endif;

  -- port A stage 1: woken entries first, then a new request
  chosen := OUT_DEPTH;
  for i: OutIndex do
    if chosen = OUT_DEPTH & old_out[i].state = OUT_WOKEN then chosen := i; endif;
  endfor;
  if chosen = OUT_DEPTH & request then
    for i: OutIndex do
      if chosen = OUT_DEPTH & old_out[i].state = OUT_FREE then chosen := i; endif;
    endfor;
  endif;
  allocated_a := OUT_DEPTH;
  undefine port_a;
  port_a.valid := false;
  if chosen != OUT_DEPTH then
    if old_out[chosen].state = OUT_FREE then allocated_a := chosen; endif;
    out_entries[chosen].state := OUT_LOOKUP;
    undefine out_entries[chosen].blocker;
    port_a.valid := true;
    port_a.entry := chosen;
    for k: OutIndex do port_a.out_match[k] := k != chosen & old_out[k].state != OUT_FREE; endfor;
    for j: AckIndex do port_a.ack_match[j] := old_ack[j]; endfor;
  endif;

  -- port B stage 1: woken snoops first, then a decoded snoop
  chosen_snoop := FAR_SNOOP_DEPTH;
  undefine port_b_remote;
  port_b_remote.valid := false;
  if port_b != 2 then
    for f: FarSnoopIndex do
      if chosen_snoop = FAR_SNOOP_DEPTH & old_snoop[f].state = FS_WOKEN then chosen_snoop := f; endif;
    endfor;
    if chosen_snoop = FAR_SNOOP_DEPTH & port_b = 1 then
      for f: FarSnoopIndex do
        if chosen_snoop = FAR_SNOOP_DEPTH & old_snoop[f].state = FS_FREE then chosen_snoop := f; endif;
      endfor;
    endif;
  endif;
  if chosen_snoop != FAR_SNOOP_DEPTH then
    far_snoops[chosen_snoop].state := FS_LOOKUP;
    undefine far_snoops[chosen_snoop].blocker;
    port_b_remote.valid := true;
    port_b_remote.entry := chosen_snoop;
    for k: OutIndex do
      port_b_remote.out_match[k] := old_out[k].state != OUT_FREE | k = allocated_a;
    endfor;
    for j: AckIndex do port_b_remote.ack_match[j] := old_ack[j]; endfor;
    for f: FarSnoopIndex do
      port_b_remote.snoop_match[f] := f != chosen_snoop & old_snoop[f].state != FS_FREE;
    endfor;
  endif;

  -- lookups entering stage 1 take the move too
  if ACK_MOVE_CARRY & deliver != 0 & new_ack != ACK_DEPTH then
    if port_a.valid then
      if port_a.out_match[deliver-1] then port_a.ack_match[new_ack] := true; endif;
    endif;
    if port_b_remote.valid then
      if port_b_remote.out_match[deliver-1] then port_b_remote.ack_match[new_ack] := true; endif;
    endif;
  endif;

  -- wake entries whose blocker freed
  for i: OutIndex do
    if out_entries[i].state = OUT_WAIT & (was_waiting_out[i] | SAME_CYCLE_WAKE) then
      if (out_entries[i].blocker.kind = BLOCK_OUT & freed_out[out_entries[i].blocker.index])
       | (out_entries[i].blocker.kind = BLOCK_ACK & freed_ack[out_entries[i].blocker.index]) then
        out_entries[i].state := OUT_WOKEN;
        undefine out_entries[i].blocker;
      endif;
    endif;
  endfor;
  for f: FarSnoopIndex do
    if far_snoops[f].state = FS_WAIT & (was_waiting_snoop[f] | SAME_CYCLE_WAKE) then
      if (far_snoops[f].blocker.kind = BLOCK_OUT & freed_out[far_snoops[f].blocker.index])
       | (far_snoops[f].blocker.kind = BLOCK_ACK & freed_ack[far_snoops[f].blocker.index])
       | (far_snoops[f].blocker.kind = BLOCK_FAR_SNOOP & freed_snoop[far_snoops[f].blocker.index]) then
        far_snoops[f].state := FS_WOKEN;
        undefine far_snoops[f].blocker;
      endif;
    endif;
  endfor;
endrule;
endruleset;

function remote_out_crossing(): 0..OUT_DEPTH+ACK_DEPTH;
var n: 0..OUT_DEPTH+ACK_DEPTH;
begin
  n := 0;
  for i: OutIndex do
    if out_entries[i].state = OUT_SENT | out_entries[i].state = OUT_ARRIVED then n := n + 1; endif;
  endfor;
  for j: AckIndex do
    if ack_entries[j] then n := n + 1; endif;
  endfor;
  return n;
end;

function remote_in_crossing(): 0..FAR_SNOOP_DEPTH;
var n: 0..FAR_SNOOP_DEPTH;
begin
  n := 0;
  for f: FarSnoopIndex do
    if far_snoops[f].state = FS_ISSUED then n := n + 1; endif;
  endfor;
  return n;
end;

invariant "remote: one outbound transaction per line"
  config != REMOTE | remote_out_crossing() <= 1;

invariant "remote: one inbound snoop per line"
  config != REMOTE | remote_in_crossing() <= 1;

invariant "remote: every wait names a live blocker"
  config != REMOTE |
  ((forall i: OutIndex do out_entries[i].state != OUT_WAIT
     | (out_entries[i].blocker.kind = BLOCK_OUT & out_entries[out_entries[i].blocker.index].state != OUT_FREE
        & out_entries[i].blocker.index != i)
     | (out_entries[i].blocker.kind = BLOCK_ACK & ack_entries[out_entries[i].blocker.index]) endforall)
   & (forall f: FarSnoopIndex do far_snoops[f].state != FS_WAIT
     | (far_snoops[f].blocker.kind = BLOCK_OUT & out_entries[far_snoops[f].blocker.index].state != OUT_FREE)
     | (far_snoops[f].blocker.kind = BLOCK_ACK & ack_entries[far_snoops[f].blocker.index])
     | (far_snoops[f].blocker.kind = BLOCK_FAR_SNOOP & far_snoops[far_snoops[f].blocker.index].state != FS_FREE) endforall));


-- local configuration

function in_pins(e: InEntry; l: Line): boolean;
begin
  return e.state != IN_FREE & e.line = l;
end;

-- a far request waits for a live inbound request or snoop-tracker entry of its line
function in_live(e: InEntry): boolean;
begin
  if LIVE_ONLY then
    return e.state = IN_FILTER_QUEUED | e.state = IN_FILTER | e.state = IN_VICTIM_WAIT
         | e.state = IN_ISSUED | e.state = IN_ANSWERED | e.state = IN_REMOVE_QUEUED;
  else
    return e.state != IN_FREE;
  endif;
end;

function in_answered(e: InEntry): boolean;
begin
  return e.state = IN_ANSWERED | e.state = IN_REMOVE_QUEUED;
end;

function snoop_live(e: SnoopEntry): boolean;
begin
  if LIVE_ONLY then
    return e.state = SN_FILTER_QUEUED | e.state = SN_FILTER | e.state = SN_SENT
         | e.state = SN_UPDATE_QUEUED | e.state = SN_JOINED | e.state = SN_WRITE;
  else
    return e.state != SN_FREE;
  endif;
end;

function snoop_free_count(s: array[SnoopIndex] of SnoopEntry): 0..SNOOP_DEPTH;
var n: 0..SNOOP_DEPTH;
begin
  n := 0;
  for i: SnoopIndex do
    if s[i].state = SN_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

startstate "local"
begin
  undefine_remote();
  config := LOCAL;
  for i: InIndex do undefine in_entries[i]; in_entries[i].state := IN_FREE; endfor;
  for i: SnoopIndex do undefine snoops[i]; snoops[i].state := SN_FREE; endfor;
  undefine port_b_local; port_b_local.valid := false;
  undefine filter_ram;
  for s: SetIndex do
    set_valid[s] := false;
    round_robin[s] := 0;
    undefine write_queue[s]; write_queue[s].valid := false;
    clear_word(golden[s]);
  endfor;
  undefine filter_result; filter_result.valid := false;
  for l: Line do far_holds[l] := false; endfor;
  arrivals_left := LOCAL_ARRIVALS;
end;

-- one clock of the local configuration
--   arrival: 0 idle, 1 port B taken by the remote domain, then a far request
--     (line, opcode) or a local-home snoop (line, shared or unique)
--   in_event: 1..IN_DEPTH the local home answers that entry, then far-side
--     completion (CompData flit left, or far WriteData written)
--   snoop_event: far snoop response clean, then with dirty data, then the
--     local home answering the write of a back-invalidation
ruleset arrival: 0..2+5*LINES-1; in_event: 0..2*IN_DEPTH; snoop_event: 0..3*SNOOP_DEPTH do
alias
  source: (arrival < 2 ? arrival : (arrival < 2+3*LINES ? 2 : 3));
  line: (arrival < 2 ? 0 : (arrival < 2+3*LINES ? (arrival-2) / 3 : (arrival-2-3*LINES) / 2));
  kind: (arrival < 2 ? 0 : (arrival < 2+3*LINES ? (arrival-2) % 3 : (arrival-2-3*LINES) % 2));
  in_kind: (in_event = 0 ? 0 : (in_event <= IN_DEPTH ? 1 : 2));
  in_index: (in_event = 0 ? 0 : (in_event - 1) % IN_DEPTH);
  snoop_kind: (snoop_event = 0 ? 0 : (snoop_event - 1) / SNOOP_DEPTH + 1);
  snoop_index: (snoop_event = 0 ? 0 : (snoop_event - 1) % SNOOP_DEPTH)
do
rule "local cycle"
  config = LOCAL
  & (source < 2 | arrivals_left > 0)
  & (in_kind != 1 | in_entries[in_index].state = IN_ISSUED)
  & (in_kind != 2 | in_entries[in_index].state = IN_ANSWERED)
  & (snoop_kind = 0 | snoop_kind = 3 | snoops[snoop_index].state = SN_SENT)
  & (snoop_kind != 3 | snoops[snoop_index].state = SN_WRITE)
==>
var
  old_in: array[InIndex] of InEntry;
  old_snoop: array[SnoopIndex] of SnoopEntry;
  old_b: PortBLocal;
  old_result: FilterResult;
  old_queue: array[SetIndex] of QueueEntry;
  freed_in: array[InIndex] of boolean;
  freed_snoop: array[SnoopIndex] of boolean;
  was_waiting_in: array[InIndex] of boolean;
  was_waiting_snoop: array[SnoopIndex] of boolean;
  taken_snoop: array[SnoopIndex] of boolean;
  word: Word;
  before: Word;
  way: 0..WAYS;
  victim: 0..WAYS;
  pinner: 0..IN_DEPTH;
  back_invalidate: 0..SNOOP_DEPTH;
  entry: Index;
  l: Line;
  read_set: 0..SETS;
  blocked: boolean;
  ideal: boolean;
  join: 0..SNOOP_DEPTH;
  blocker: Blocker;
  ideal_blocked: boolean;
  chosen: 0..3;
  chosen_snoop: boolean;
  found: boolean;
  pinned: boolean;
  n: 0..IN_DEPTH;
begin
  old_in := in_entries;
  old_snoop := snoops;
  old_b := port_b_local;
  old_result := filter_result;
  old_queue := write_queue;
  for i: InIndex do freed_in[i] := false;
    was_waiting_in[i] := old_in[i].state = IN_WAIT | old_in[i].state = IN_VICTIM_WAIT; endfor;
  for i: SnoopIndex do freed_snoop[i] := false; taken_snoop[i] := false;
    was_waiting_snoop[i] := old_snoop[i].state = SN_WAIT; endfor;

  -- local home and far side events on inbound entries
  if in_kind = 1 then
    in_entries[in_index].state := IN_ANSWERED;
  elsif in_kind = 2 then
    l := old_in[in_index].line;
    if old_in[in_index].opcode = WRITE_BACK then
      in_entries[in_index].state := IN_REMOVE_QUEUED;
      far_holds[l] := false;
    else
      undefine in_entries[in_index];
      in_entries[in_index].state := IN_FREE;
      freed_in[in_index] := true;
      far_holds[l] := true;
      -- the grant must still be in the filter when the data leaves
      assert newest_holds(set_of(l), l) "CompData sent for a line not in the filter";
    endif;
  endif;

  -- far snoop responses and back-invalidation writes
  if snoop_kind = 1 | snoop_kind = 2 then
    l := old_snoop[snoop_index].line;
    if old_snoop[snoop_index].kind = BACK_INVALIDATE then
      far_holds[l] := false;
      join := SNOOP_DEPTH;
      for j: SnoopIndex do
        if old_snoop[j].state = SN_JOINED & old_snoop[j].blocker.index = snoop_index then
          undefine snoops[j]; snoops[j].state := SN_FREE; freed_snoop[j] := true; join := j;
        endif;
      endfor;
      if snoop_kind = 2 & join = SNOOP_DEPTH then
        snoops[snoop_index].state := SN_WRITE;
      else
        undefine snoops[snoop_index]; snoops[snoop_index].state := SN_FREE; freed_snoop[snoop_index] := true;
      endif;
    else
      if old_snoop[snoop_index].kind = SNOOP_UNIQUE then far_holds[l] := false; endif;
      snoops[snoop_index].state := SN_UPDATE_QUEUED;
    endif;
  elsif snoop_kind = 3 then
    undefine snoops[snoop_index]; snoops[snoop_index].state := SN_FREE; freed_snoop[snoop_index] := true;
  endif;

  -- filter result stage: merge, decide, queue the whole word
  back_invalidate := SNOOP_DEPTH;
  if old_result.valid then
    entry := old_result.entry;
    if FILTER_MERGE_AT_RESULT & old_queue[old_result.set].valid then
      word := old_queue[old_result.set].word;
    else
      word := old_result.word;
    endif;
    assert word_equal(word, golden[old_result.set]) "filter lookup lost an earlier update to its set";
    before := word;
    switch old_result.op
    case OP_ALLOCATE:
      l := old_in[entry].line;
      way := find_way(word, l);
      if old_in[entry].opcode = WRITE_BACK then
        if way != WAYS & word[way].state = FILTER_E then
          in_entries[entry].state := IN_ISSUED;
        else
          -- stale WriteBack is answered Comp at once
          undefine in_entries[entry]; in_entries[entry].state := IN_FREE; freed_in[entry] := true;
        endif;
      elsif way != WAYS then
        if old_in[entry].opcode = READ_UNIQUE then word[way].state := FILTER_E; endif;
        in_entries[entry].state := IN_ISSUED;
      else
        victim := WAYS;
        for w: WayIndex do
          if victim = WAYS & !word[w].valid then victim := w; endif;
        endfor;
        pinner := IN_DEPTH;
        if victim = WAYS then
          for step: WayIndex do
            if victim = WAYS then
              pinned := false;
              for i: InIndex do
                if in_pins(old_in[i], word[(round_robin[old_result.set] + step) % WAYS].line) then
                  pinned := true; pinner := i;
                endif;
              endfor;
              if VICTIM_SKIPS_SNOOPED then
                for j: SnoopIndex do
                  if old_snoop[j].state != SN_FREE
                   & old_snoop[j].line = word[(round_robin[old_result.set] + step) % WAYS].line then
                    pinned := true;
                  endif;
                endfor;
              endif;
              if !pinned then victim := (round_robin[old_result.set] + step) % WAYS; endif;
            endif;
          endfor;
          if victim != WAYS then
            round_robin[old_result.set] := (victim + 1) % WAYS;
          endif;
        endif;
        if victim = WAYS then
          -- every way pinned, so wait for a pinning entry to free
          if pinner = IN_DEPTH then
            -- pinned only by snoop-tracker entries: retry
            in_entries[entry].state := IN_FILTER_QUEUED;
          else
            in_entries[entry].state := IN_VICTIM_WAIT;
            in_entries[entry].blocker.kind := BLOCK_IN;
            in_entries[entry].blocker.index := pinner;
          endif;
        else
          found := true;
          if word[victim].valid then
            -- victim needs a snoop-tracker entry for its back-invalidation
            for i: InIndex do
              assert !in_pins(old_in[i], word[victim].line) "filter evicted a pinned way";
            endfor;
            for j: SnoopIndex do
              if back_invalidate = SNOOP_DEPTH & old_snoop[j].state = SN_FREE then back_invalidate := j; endif;
            endfor;
            if back_invalidate = SNOOP_DEPTH then
              found := false;
            else
              snoops[back_invalidate].state := SN_QUEUED;
              snoops[back_invalidate].kind := BACK_INVALIDATE;
              snoops[back_invalidate].line := word[victim].line;
              undefine snoops[back_invalidate].blocker;
              taken_snoop[back_invalidate] := true;
            endif;
          endif;
          if found then
            word[victim].valid := true;
            word[victim].line := l;
            word[victim].state := (old_in[entry].opcode = READ_UNIQUE ? FILTER_E : FILTER_S);
            in_entries[entry].state := IN_ISSUED;
          else
            in_entries[entry].state := IN_FILTER_QUEUED;
          endif;
        endif;
      endif;

    case OP_REMOVE:
      l := old_in[entry].line;
      way := find_way(word, l);
      if way != WAYS then
        undefine word[way]; word[way].valid := false;
      endif;
      undefine in_entries[entry]; in_entries[entry].state := IN_FREE; freed_in[entry] := true;

    case OP_SNOOP_LOOKUP:
      l := old_snoop[entry].line;
      way := find_way(word, l);
      if way != WAYS then
        snoops[entry].state := SN_SENT;
      else
        undefine snoops[entry]; snoops[entry].state := SN_FREE; freed_snoop[entry] := true;
      endif;

    case OP_SNOOP_UPDATE:
      l := old_snoop[entry].line;
      way := find_way(word, l);
      -- a grant written for an unanswered far request must survive the snoop
      if way != WAYS & !old_snoop[entry].keep_grant then
        if old_snoop[entry].kind = SNOOP_UNIQUE then
          undefine word[way]; word[way].valid := false;
        else
          word[way].state := FILTER_S;
        endif;
      endif;
      undefine snoops[entry]; snoops[entry].state := SN_FREE; freed_snoop[entry] := true;
    endswitch;

    if !word_equal(word, before) then
      write_queue[old_result.set].valid := true;
      write_queue[old_result.set].word := word;
      golden[old_result.set] := word;
    endif;
  endif;

  -- filter read stage: one lookup per cycle
  undefine filter_result;
  filter_result.valid := false;
  chosen := 0;
  for j: SnoopIndex do
    if chosen = 0 & old_snoop[j].state = SN_UPDATE_QUEUED then
      chosen := 1; filter_result.op := OP_SNOOP_UPDATE; filter_result.entry := j;
      snoops[j].state := SN_FILTER; filter_result.set := set_of(old_snoop[j].line);
    endif;
  endfor;
  for i: InIndex do
    if chosen = 0 & old_in[i].state = IN_REMOVE_QUEUED then
      chosen := 1; filter_result.op := OP_REMOVE; filter_result.entry := i;
      in_entries[i].state := IN_FILTER; filter_result.set := set_of(old_in[i].line);
    endif;
  endfor;
  for j: SnoopIndex do
    if chosen = 0 & old_snoop[j].state = SN_FILTER_QUEUED then
      chosen := 1; filter_result.op := OP_SNOOP_LOOKUP; filter_result.entry := j;
      snoops[j].state := SN_FILTER; filter_result.set := set_of(old_snoop[j].line);
    endif;
  endfor;
  for i: InIndex do
    if chosen = 0 & old_in[i].state = IN_FILTER_QUEUED & in_entries[i].state = IN_FILTER_QUEUED then
      chosen := 1; filter_result.op := OP_ALLOCATE; filter_result.entry := i;
      in_entries[i].state := IN_FILTER; filter_result.set := set_of(old_in[i].line);
    endif;
  endfor;
  read_set := SETS;
  if chosen = 1 then
    filter_result.valid := true;
    read_set := filter_result.set;
    if old_queue[read_set].valid then
      filter_result.word := old_queue[read_set].word;
    elsif set_valid[read_set] then
      filter_result.word := filter_ram[read_set];
    else
      clear_word(filter_result.word);
    endif;
  endif;

  -- write queue drains into banks not read this cycle
  for s: SetIndex do
    if old_queue[s].valid & s != read_set then
      filter_ram[s] := old_queue[s].word;
      set_valid[s] := true;
      if word_equal(write_queue[s].word, old_queue[s].word) then
        undefine write_queue[s]; write_queue[s].valid := false;
      endif;
    endif;
  endfor;

  -- port B stage 2
  if old_b.valid then
    entry := old_b.entry;
    blocked := false;
    ideal_blocked := false;
    join := SNOOP_DEPTH;
    if !old_b.is_snoop then
      l := old_in[entry].line;
      for i: InIndex do
        if i != entry & in_live(old_in[i]) & old_in[i].line = l then
          ideal_blocked := true;
          if old_b.in_match[i] then blocked := true; blocker.kind := BLOCK_IN; blocker.index := i; endif;
        endif;
      endfor;
      for j: SnoopIndex do
        if snoop_live(old_snoop[j]) & old_snoop[j].line = l then
          ideal_blocked := true;
          if old_b.snoop_match[j] then blocked := true; blocker.kind := BLOCK_SNOOP; blocker.index := j; endif;
        endif;
      endfor;
      assert ideal_blocked = blocked "far request lookup missed an entry allocated in an earlier cycle";
      if blocked then
        in_entries[entry].state := IN_WAIT;
        in_entries[entry].blocker := blocker;
      else
        in_entries[entry].state := IN_FILTER_QUEUED;
        undefine in_entries[entry].blocker;
      endif;
    elsif old_snoop[entry].kind = BACK_INVALIDATE then
      l := old_snoop[entry].line;
      for i: InIndex do
        if old_in[i].state != IN_FREE & old_in[i].line = l then
          ideal_blocked := true;
          if old_b.in_match[i] then blocked := true; blocker.kind := BLOCK_IN; blocker.index := i; endif;
        endif;
      endfor;
      assert ideal_blocked = blocked "back-invalidation lookup missed an entry allocated in an earlier cycle";
      if blocked then
        snoops[entry].state := SN_WAIT;
        snoops[entry].blocker := blocker;
      else
        snoops[entry].state := SN_SENT;
        undefine snoops[entry].blocker;
      endif;
    else
      -- local-home snoop: join a back-invalidation, wait, or proceed
      l := old_snoop[entry].line;
      for j: SnoopIndex do
        if j != entry & old_snoop[j].state != SN_FREE & old_snoop[j].line = l then
          if old_snoop[j].kind = BACK_INVALIDATE
           & (!JOIN_ONLY_SENT | old_snoop[j].state = SN_SENT | old_snoop[j].state = SN_WRITE) then
            ideal_blocked := true;
            if old_b.snoop_match[j] then join := j; endif;
          elsif snoop_live(old_snoop[j]) then
            ideal_blocked := true;
            if old_b.snoop_match[j] then blocked := true; blocker.kind := BLOCK_SNOOP; blocker.index := j; endif;
          endif;
        endif;
      endfor;
      for i: InIndex do
        if old_in[i].state != IN_FREE & old_in[i].line = l & in_answered(old_in[i]) then
          ideal_blocked := true;
          if old_b.in_match[i] then blocked := true; blocker.kind := BLOCK_IN; blocker.index := i; endif;
        endif;
      endfor;
      assert ideal_blocked = (blocked | join != SNOOP_DEPTH) "local-home snoop lookup missed an entry allocated in an earlier cycle";
      if join != SNOOP_DEPTH then
        if old_snoop[join].state = SN_WRITE then
          -- answered at once from the data the write carries
          undefine snoops[entry]; snoops[entry].state := SN_FREE; freed_snoop[entry] := true;
        else
          snoops[entry].state := SN_JOINED;
          snoops[entry].blocker.kind := BLOCK_SNOOP;
          snoops[entry].blocker.index := join;
        endif;
      elsif blocked then
        snoops[entry].state := SN_WAIT;
        snoops[entry].blocker := blocker;
      else
        -- a snoop ordered ahead of an unanswered far read leaves that read's grant in place
        snoops[entry].keep_grant := false;
        if PRESERVE_PENDING_GRANT then
          for i: InIndex do
            if old_in[i].state != IN_FREE & old_in[i].line = l & old_in[i].opcode != WRITE_BACK then
              snoops[entry].keep_grant := true;
            endif;
          endfor;
        endif;
        snoops[entry].state := SN_FILTER_QUEUED;
        undefine snoops[entry].blocker;
      endif;
    endif;
  endif;

  -- port B stage 1: queued back-invalidations, woken entries, then new arrivals
  undefine port_b_local;
  port_b_local.valid := false;
  if source != 1 then
    chosen := 0;
    for j: SnoopIndex do
      if chosen = 0 & old_snoop[j].state = SN_QUEUED then chosen := 1; chosen_snoop := true; entry := j; endif;
    endfor;
    for j: SnoopIndex do
      if chosen = 0 & old_snoop[j].state = SN_WOKEN then chosen := 1; chosen_snoop := true; entry := j; endif;
    endfor;
    for i: InIndex do
      if chosen = 0 & old_in[i].state = IN_WOKEN then chosen := 1; chosen_snoop := false; entry := i; endif;
    endfor;
    if chosen = 0 & source = 3 then
      -- reserved entries stay for back-invalidations
      n := 0;
      for j: SnoopIndex do
        if old_snoop[j].state = SN_FREE & !taken_snoop[j] then n := n + 1; endif;
      endfor;
      if n > SNOOP_RESERVED then
        for j: SnoopIndex do
          if chosen = 0 & old_snoop[j].state = SN_FREE & !taken_snoop[j] then
            chosen := 2; chosen_snoop := true; entry := j;
            snoops[j].kind := (kind = 0 ? SNOOP_SHARED : SNOOP_UNIQUE);
            snoops[j].line := line;
          endif;
        endfor;
      endif;
    endif;
    if chosen = 0 & source = 2 then
      for i: InIndex do
        if chosen = 0 & old_in[i].state = IN_FREE then
          chosen := 2; chosen_snoop := false; entry := i;
          in_entries[i].line := line;
          in_entries[i].opcode := (kind = 0 ? READ_SHARED : (kind = 1 ? READ_UNIQUE : WRITE_BACK));
        endif;
      endfor;
    endif;
    if chosen = 2 then
      arrivals_left := arrivals_left - 1;
    endif;
    if chosen != 0 then
      port_b_local.valid := true;
      port_b_local.is_snoop := chosen_snoop;
      port_b_local.entry := entry;
      if chosen_snoop then
        l := snoops[entry].line;
        snoops[entry].state := SN_LOOKUP;
        undefine snoops[entry].blocker;
      else
        l := in_entries[entry].line;
        in_entries[entry].state := IN_LOOKUP;
        undefine in_entries[entry].blocker;
      endif;
      -- stage 1 compares the partial key over every allocated entry
      for i: InIndex do
        port_b_local.in_match[i] := (chosen_snoop | i != entry) & old_in[i].state != IN_FREE
                                    & partial_key(old_in[i].line) = partial_key(l);
      endfor;
      for j: SnoopIndex do
        port_b_local.snoop_match[j] := (!chosen_snoop | j != entry) & old_snoop[j].state != SN_FREE
                                       & partial_key(old_snoop[j].line) = partial_key(l);
      endfor;
    endif;
  endif;

  -- wake entries whose blocker freed
  for i: InIndex do
    if (in_entries[i].state = IN_WAIT | in_entries[i].state = IN_VICTIM_WAIT)
     & (was_waiting_in[i] | SAME_CYCLE_WAKE) then
      if (in_entries[i].blocker.kind = BLOCK_IN & freed_in[in_entries[i].blocker.index])
       | (in_entries[i].blocker.kind = BLOCK_SNOOP & freed_snoop[in_entries[i].blocker.index]) then
        if in_entries[i].state = IN_VICTIM_WAIT then
          in_entries[i].state := IN_FILTER_QUEUED;
        else
          in_entries[i].state := IN_WOKEN;
        endif;
        undefine in_entries[i].blocker;
      endif;
    endif;
  endfor;
  for j: SnoopIndex do
    if snoops[j].state = SN_WAIT & (was_waiting_snoop[j] | SAME_CYCLE_WAKE) then
      if (snoops[j].blocker.kind = BLOCK_IN & freed_in[snoops[j].blocker.index])
       | (snoops[j].blocker.kind = BLOCK_SNOOP & freed_snoop[snoops[j].blocker.index]) then
        snoops[j].state := SN_WOKEN;
        undefine snoops[j].blocker;
      endif;
    endif;
  endfor;
endrule;
endalias;
endruleset;

-- a new burst of arrivals opens once every entry has freed
rule "local burst"
  config = LOCAL & arrivals_left = 0 & !port_b_local.valid & !filter_result.valid
  & (forall i: InIndex do in_entries[i].state = IN_FREE endforall)
  & (forall j: SnoopIndex do snoops[j].state = SN_FREE endforall)
==>
begin
  arrivals_left := LOCAL_ARRIVALS;
endrule;

-- local checks

function local_issued(l: Line): 0..IN_DEPTH;
var n: 0..IN_DEPTH;
begin
  n := 0;
  for i: InIndex do
    if (in_entries[i].state = IN_ISSUED | in_entries[i].state = IN_ANSWERED) & in_entries[i].line = l then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function local_snooped(l: Line): 0..SNOOP_DEPTH;
var n: 0..SNOOP_DEPTH;
begin
  n := 0;
  for j: SnoopIndex do
    if (snoops[j].state = SN_SENT) & snoops[j].line = l then n := n + 1; endif;
  endfor;
  return n;
end;

function in_flight_back_invalidate(l: Line): boolean;
begin
  for j: SnoopIndex do
    if snoops[j].state != SN_FREE & snoops[j].kind = BACK_INVALIDATE & snoops[j].line = l then
      return true;
    endif;
  endfor;
  return false;
end;

invariant "local: one far request per line reaches the home"
  config != LOCAL | (forall l: Line do local_issued(l) <= 1 endforall);

invariant "local: one snoop per line reaches the far socket"
  config != LOCAL | (forall l: Line do local_snooped(l) <= 1 endforall);

invariant "local: back-invalidation never passes a far request"
  config != LOCAL | (forall l: Line do
    !(in_flight_back_invalidate(l) & local_issued(l) > 0
      & exists j: SnoopIndex do snoops[j].state = SN_SENT & snoops[j].kind = BACK_INVALIDATE & snoops[j].line = l endexists)
  endforall);

invariant "local: write queue holds the newest word of each set"
  config != LOCAL | (forall s: SetIndex do newest_is_golden(s) endforall);

invariant "local: filter is inclusive"
  config != LOCAL | (forall l: Line do
    !far_holds[l] | newest_holds(set_of(l), l) | in_flight_back_invalidate(l)
  endforall);

invariant "local: every wait names a live blocker"
  config != LOCAL |
  ((forall i: InIndex do (in_entries[i].state != IN_WAIT & in_entries[i].state != IN_VICTIM_WAIT)
     | (in_entries[i].blocker.kind = BLOCK_IN & in_entries[in_entries[i].blocker.index].state != IN_FREE
        & in_entries[i].blocker.index != i)
     | (in_entries[i].blocker.kind = BLOCK_SNOOP & snoops[in_entries[i].blocker.index].state != SN_FREE) endforall)
   & (forall j: SnoopIndex do (snoops[j].state != SN_WAIT & snoops[j].state != SN_JOINED)
     | (snoops[j].blocker.kind = BLOCK_IN & in_entries[snoops[j].blocker.index].state != IN_FREE)
     | (snoops[j].blocker.kind = BLOCK_SNOOP & snoops[snoops[j].blocker.index].state != SN_FREE
        & snoops[j].blocker.index != j) endforall));

