-- Tincal-RC completion reassembly pipeline, one rule per clock

const
  TAGS: 2;
  IDS: 2;
  BANKS: 2;
  BANK_CELLS: 2;
  CELLS: 4;
  REQUEST_CELLS: 2;
  ISSUES: 2;
  FAULTS: 1;

type
  tag_t: 0..TAGS-1;
  issue_choice_t: 0..TAGS*IDS;
  input_choice_t: 0..12;
  id_t: 0..IDS-1;
  cell_t: 0..CELLS-1;
  bank_t: 0..BANKS-1;
  slot_t: 0..BANK_CELLS-1;
  fill_t: 0..BANK_CELLS;
  size_t: 0..REQUEST_CELLS;
  length_t: 1..REQUEST_CELLS;
  index_t: 0..REQUEST_CELLS-1;
  byte_count_t: 0..REQUEST_CELLS+1;
  reserve_t: 0..CELLS;
  issue_count_t: 0..ISSUES;
  tally_t: 0..3;
  gen_t: 0..1;

  tag_state_t: enum {FREE, WAITING, COMPLETE, STREAMING, FAILED, QUARANTINED};
  op_t: enum {NONE, BEAT, EXPIRE, FLUSH};
  input_t: enum {IDLE, COMPLETION, BAD_COMPLETION, EXPIRY, FLUSH_EVENT, HAND_FREE};
  owner_t: enum {NOBODY, ISSUE, RMW, SEQUENCER, HAND};

  data_t: record
    tag: tag_t;
    gen: gen_t;
    index: index_t;
  end;

  -- one beat or one injected event in the receive pipeline
  op_rec_t: record
    op: op_t;
    tag: tag_t;
    sop: boolean;
    eop: boolean;
    length: length_t;
    byte_count: byte_count_t;
    lower: index_t;
    data: data_t;
  end;

  -- dynamic tag entry, written only by the check stage
  entry_t: record
    remaining: size_t;
    expected: size_t;
    head: cell_t;
    tail: cell_t;
    count: size_t;
  end;

  ready_t: record
    tag: tag_t;
    head: cell_t;
    count: size_t;
  end;

  sequencer_t: record
    active: boolean;
    tag: tag_t;
    gen: gen_t;
    current: cell_t;
    cells: size_t;
    collected: size_t;
    beats: size_t;
    beat: index_t;
    slverr: boolean;
  end;

  read_t: record
    valid: boolean;
    has_cell: boolean;
    cell: cell_t;
    tag: tag_t;
    gen: gen_t;
    beat: index_t;
    last: boolean;
    slverr: boolean;
  end;

  beat_t: record
    valid: boolean;
    tag: tag_t;
    gen: gen_t;
    beat: index_t;
    last: boolean;
    slverr: boolean;
    data: data_t;
  end;

var
  -- tag state flops, one write enable per owner
  state: array [tag_t] of tag_state_t;
  fresh: array [tag_t] of boolean;
  quarantine: array [tag_t] of boolean;
  head: array [tag_t] of boolean;

  -- issue table
  request_id: array [tag_t] of id_t;
  request_cells: array [tag_t] of size_t;
  gen: array [tag_t] of gen_t;
  next: array [tag_t] of tag_t;

  -- per-ID chain tails
  tail: array [id_t] of tag_t;
  tail_valid: array [id_t] of boolean;

  -- check-stage table and cell tables
  dynamic: array [tag_t] of entry_t;
  link: array [cell_t] of cell_t;
  cell_data: array [cell_t] of data_t;

  -- per-bank free FIFOs and fill counters
  fifo: array [bank_t] of array [slot_t] of cell_t;
  fifo_count: array [bank_t] of fill_t;
  fill: array [bank_t] of fill_t;
  reserved: reserve_t;

  -- receive pipeline: input register, tag read, check and commit
  stage0: op_rec_t;
  stage1: op_rec_t;
  stage2: op_rec_t;
  stage2_read: entry_t;
  forward_valid: boolean;
  forward_tag: tag_t;
  forward_entry: entry_t;
  accept: boolean;

  -- ready FIFO and R sequencer
  ready: array [tag_t] of ready_t;
  ready_count: 0..TAGS;
  sequencer: sequencer_t;
  ram_read: read_t;
  r_beat: beat_t;

  -- device
  device_pending: array [tag_t] of boolean;
  device_sent: array [tag_t] of size_t;
  device_cells: array [tag_t] of size_t;
  device_gen: array [tag_t] of gen_t;

  -- checker
  issues: issue_count_t;
  faults: 0..FAULTS;
  pushes: array [tag_t] of 0..2;
  answered: array [tag_t] of array [gen_t] of boolean;
  out_beat: array [tag_t] of array [gen_t] of size_t;
  unexpected: boolean;
  yielded: boolean;

function bank_of(c: cell_t): bank_t;
begin
  return c / BANK_CELLS;
end;

function cell_has_room(b: bank_t): boolean;
begin
  return fifo_count[b] > 0 | fill[b] < BANK_CELLS;
end;

function receive_busy(t: tag_t): boolean;
begin
  return (stage0.op = BEAT & stage0.tag = t) | (stage1.op = BEAT & stage1.tag = t)
    | (stage2.op = BEAT & stage2.tag = t);
end;

function mid_packet(): boolean;
begin
  return stage0.op = BEAT & !stage0.eop;
end;

function idle(): boolean;
begin
  if issues != ISSUES | ready_count != 0 | sequencer.active | ram_read.valid
     | r_beat.valid then
    return false;
  endif;
  if stage0.op != NONE | stage1.op != NONE | stage2.op != NONE then return false; endif;
  for t: tag_t do
    if state[t] != FREE | device_pending[t] then return false; endif;
  end;
  return true;
end;

procedure clear_op(var o: op_rec_t);
begin
  undefine o;
  o.op := NONE;
end;

procedure push_ready(t: tag_t; e: entry_t);
begin
  assert ready_count < TAGS "ready FIFO overflow";
  assert pushes[t] = 0 "tag entered the ready FIFO twice";
  pushes[t] := pushes[t] + 1;
  ready[ready_count].tag := t;
  if e.count > 0 then
    ready[ready_count].head := e.head;
  else
    undefine ready[ready_count].head;
  endif;
  ready[ready_count].count := e.count;
  ready_count := ready_count + 1;
end;

procedure write_state(var writer: owner_t; who: owner_t; t: tag_t; from_ok: boolean;
                      new_state: tag_state_t);
begin
  assert writer = NOBODY "two owners wrote one tag state in a cycle";
  assert from_ok "owner moved a tag out of a state it does not own";
  writer := who;
  state[t] := new_state;
end;

-- clock inputs, decoded from the ruleset parameters
function issue_tag_of(x: issue_choice_t): tag_t;
begin
  return (x - 1) / IDS;
end;

function issue_id_of(x: issue_choice_t): id_t;
begin
  return (x - 1) % IDS;
end;

function input_of(y: input_choice_t): input_t;
begin
  if y = 0 then return IDLE;
  elsif y <= 4 then return COMPLETION;
  elsif y <= 6 then return BAD_COMPLETION;
  elsif y <= 8 then return EXPIRY;
  elsif y <= 10 then return FLUSH_EVENT;
  else return HAND_FREE;
  endif;
end;

function input_tag_of(y: input_choice_t): tag_t;
begin
  if y = 0 then return 0;
  elsif y <= 4 then return (y - 1) / 2;
  else return (y - 5) % 2;
  endif;
end;

function input_length_of(y: input_choice_t): length_t;
begin
  if y >= 1 & y <= 4 then return (y - 1) % 2 + 1; else return 1; endif;
end;

function issue_allowed(x: issue_choice_t): boolean;
var t: tag_t;
begin
  if x = 0 then return true; endif;
  t := issue_tag_of(x);
  return issues < ISSUES & state[t] = FREE & reserved + REQUEST_CELLS <= CELLS;
end;

function input_allowed(y: input_choice_t): boolean;
var t: tag_t; i: input_t;
begin
  i := input_of(y);
  t := input_tag_of(y);
  if mid_packet() & i != IDLE & i != HAND_FREE then return false; endif;
  if faults = FAULTS & (i = BAD_COMPLETION | i = EXPIRY | i = FLUSH_EVENT) then
    return false;
  endif;
  switch i
  case IDLE:
    return true;
  case COMPLETION:
    return device_pending[t] & input_length_of(y) <= device_cells[t] - device_sent[t];
  case BAD_COMPLETION:
    return device_pending[t];
  case EXPIRY, FLUSH_EVENT:
    return state[t] = WAITING;
  case HAND_FREE:
    -- no completion for a tag is in flight when its quarantine ends
    return state[t] = QUARANTINED & !receive_busy(t);
  endswitch;
end;

-- the bank choice matters only when a beat takes a cell and no read blocks a bank
function bank_choice_allowed(b: bank_t): boolean;
begin
  if b = 0 then return true; endif;
  if stage2.op != BEAT then return false; endif;
  if stage2.sop then
    if state[stage2.tag] != WAITING then return false; endif;
  elsif !accept then
    return false;
  endif;
  return !(sequencer.active & sequencer.cells > 0);
end;

startstate "reset"
begin
  for t: tag_t do
    state[t] := FREE;
    fresh[t] := false;
    quarantine[t] := false;
    head[t] := false;
    undefine request_id[t];
    undefine request_cells[t];
    gen[t] := 0;
    undefine next[t];
    undefine dynamic[t];
    device_pending[t] := false;
    undefine device_sent[t];
    undefine device_cells[t];
    undefine device_gen[t];
    pushes[t] := 0;
    for g: gen_t do
      answered[t][g] := false;
      out_beat[t][g] := 0;
    end;
  end;
  for i: id_t do
    undefine tail[i];
    tail_valid[i] := false;
  end;
  undefine link;
  undefine cell_data;
  undefine fifo;
  for b: bank_t do
    fifo_count[b] := 0;
    fill[b] := 0;
  end;
  reserved := 0;

  clear_op(stage0);
  clear_op(stage1);
  clear_op(stage2);
  undefine stage2_read;
  forward_valid := false;
  undefine forward_tag;
  undefine forward_entry;
  accept := false;

  undefine ready;
  ready_count := 0;
  undefine sequencer;
  sequencer.active := false;
  undefine ram_read;
  ram_read.valid := false;
  undefine r_beat;
  r_beat.valid := false;

  issues := 0;
  faults := 0;
  unexpected := false;
  yielded := false;
end;

ruleset issue_choice: issue_choice_t; input_choice: input_choice_t; write_bank: bank_t do
rule "clock"
  issue_allowed(issue_choice) & input_allowed(input_choice) & bank_choice_allowed(write_bank)
==>
var
  old_state: array [tag_t] of tag_state_t;
  old_head: array [tag_t] of boolean;
  writer: array [tag_t] of owner_t;
  read_bank: bank_t;
  reading: boolean;
  yield_read: boolean;
  e: entry_t;
  t: tag_t;
  c: cell_t;
  b: bank_t;
  found: boolean;
  write_cell: boolean;
  wrote: boolean;
  settled: boolean;
  picked: boolean;
  pick_tag: tag_t;
  promoted: boolean;
  promote_tag: tag_t;
  id: id_t;
  entry_in: op_rec_t;
  leftover: size_t;
  g: gen_t;
  empties: boolean;
  table_read: entry_t;
  issue_tag: 0..TAGS;
  issue_id: id_t;
  issue_cells: length_t;
  input: input_t;
  input_tag: tag_t;
  input_length: length_t;
  hand_tag: 0..TAGS;
begin
  issue_tag := TAGS;
  if issue_choice > 0 then
    issue_tag := issue_tag_of(issue_choice);
    issue_id := issue_id_of(issue_choice);
    issue_cells := REQUEST_CELLS;
  endif;
  input := input_of(input_choice);
  input_tag := input_tag_of(input_choice);
  input_length := input_length_of(input_choice);
  if input = BAD_COMPLETION | input = EXPIRY | input = FLUSH_EVENT then
    faults := faults + 1;
  endif;
  hand_tag := TAGS;
  if input = HAND_FREE then hand_tag := input_tag; endif;

  for u: tag_t do
    old_state[u] := state[u];
    old_head[u] := head[u];
    writer[u] := NOBODY;
  end;

  -- tag table read for stage 1, before this cycle's write-back
  if stage1.op != NONE then
    table_read := dynamic[stage1.tag];
  else
    undefine table_read;
  endif;

  -- R register: the beat leaves
  if r_beat.valid then
    t := r_beat.tag;
    g := r_beat.gen;
    assert !answered[t][g] "tag answered twice";
    assert r_beat.beat = out_beat[t][g] "beats out of order";
    if !r_beat.slverr then
      assert r_beat.data.tag = t & r_beat.data.gen = r_beat.gen "data from another tag";
      assert r_beat.data.index = r_beat.beat "data out of address order";
    endif;
    if r_beat.last then
      answered[t][g] := true;
      out_beat[t][g] := 0;
    else
      out_beat[t][g] := out_beat[t][g] + 1;
    endif;
  endif;

  -- RAM output: the cell goes back to its bank
  undefine r_beat;
  r_beat.valid := false;
  if ram_read.valid then
    r_beat.valid := true;
    r_beat.tag := ram_read.tag;
    r_beat.gen := ram_read.gen;
    r_beat.beat := ram_read.beat;
    r_beat.last := ram_read.last;
    r_beat.slverr := ram_read.slverr;
    if ram_read.has_cell then
      c := ram_read.cell;
      if !ram_read.slverr then r_beat.data := cell_data[c]; endif;
      undefine cell_data[c];
      undefine link[c];
      b := bank_of(c);
      fifo[b][fifo_count[b]] := c;
      fifo_count[b] := fifo_count[b] + 1;
      reserved := reserved - 1;
    endif;
  endif;

  -- sequencer read intent
  reading := sequencer.active & sequencer.cells > 0;
  if reading then read_bank := bank_of(sequencer.current); endif;
  yield_read := false;

  -- sequencer pick, and promotion of the next tag of the ID in the same cycle
  picked := !sequencer.active & ready_count > 0;
  promoted := false;
  empties := false;
  if picked then
    pick_tag := ready[0].tag;
    assert pushes[pick_tag] = 1 "picked tag entered the ready FIFO other than once";
    assert old_head[pick_tag] "picked tag is not at the head of its ID";
    id := request_id[pick_tag];
    empties := tail_valid[id] & tail[id] = pick_tag;
    if !empties then
      promoted := true;
      promote_tag := next[pick_tag];
    endif;
  endif;

  -- check and commit
  wrote := false;
  settled := false;
  write_cell := false;
  if stage2.op != NONE then
    t := stage2.tag;
    if fresh[t] then
      e.remaining := request_cells[t];
      e.expected := 0;
      e.count := 0;
      undefine e.head;
      undefine e.tail;
    elsif forward_valid & forward_tag = t then
      e := forward_entry;
    else
      e := stage2_read;
    endif;

    if stage2.op = EXPIRE | stage2.op = FLUSH then
      -- an event changes only a waiting tag
      if old_state[t] = WAITING then
        write_state(writer[t], RMW, t, true, FAILED);
        quarantine[t] := stage2.op = EXPIRE;
        fresh[t] := false;
        wrote := true;
        settled := true;
      endif;
    elsif stage2.sop then
      accept := false;
      if old_state[t] != WAITING then
        unexpected := true;
      elsif stage2.byte_count != e.remaining | stage2.lower != e.expected
            | stage2.length > e.remaining then
        write_state(writer[t], RMW, t, true, FAILED);
        quarantine[t] := true;
        fresh[t] := false;
        wrote := true;
        settled := true;
      else
        accept := true;
        fresh[t] := false;
        e.remaining := e.remaining - stage2.length;
        e.expected := e.expected + stage2.length;
      endif;
    endif;

    if stage2.op = BEAT & accept then
      assert old_state[t] = WAITING "beat accepted for a tag that is not waiting";
      write_cell := true;
      wrote := true;

      -- bank choice: never the bank the sequencer reads this cycle
      found := false;
      for k: bank_t do
        if !found & k = write_bank & cell_has_room(k) & !(reading & k = read_bank) then
          found := true;
          b := k;
        endif;
      end;
      for k: bank_t do
        if !found & cell_has_room(k) & !(reading & k = read_bank) then
          found := true;
          b := k;
        endif;
      end;
      if !found & reading then
        if cell_has_room(read_bank) then
          -- the read yields when its bank holds the only free cells
          found := true;
          b := read_bank;
          yield_read := true;
          yielded := true;
        endif;
      endif;
      assert found "no free cell for an admitted completion";
      assert !(reading & !yield_read & b = read_bank) "cell write and read on one bank";

      -- never-used cells first, then recycled ones
      if fill[b] < BANK_CELLS then
        c := b * BANK_CELLS + fill[b];
        fill[b] := fill[b] + 1;
      else
        c := fifo[b][0];
        for k: slot_t do
          if k + 1 < fifo_count[b] then fifo[b][k] := fifo[b][k + 1]; endif;
        end;
        fifo_count[b] := fifo_count[b] - 1;
        undefine fifo[b][fifo_count[b]];
      endif;

      cell_data[c] := stage2.data;
      if e.count = 0 then
        e.head := c;
      else
        link[e.tail] := c;
      endif;
      e.tail := c;
      e.count := e.count + 1;

      if stage2.eop then
        if e.remaining = 0 then
          write_state(writer[t], RMW, t, true, COMPLETE);
          settled := true;
        endif;
        accept := false;
      endif;
    endif;

    -- a settled tag at the head of its ID, or promoted now, enters the ready FIFO once
    if settled then
      if old_head[t] | (promoted & promote_tag = t) then
        push_ready(t, e);
      endif;
    endif;

    if wrote then
      dynamic[t] := e;
    endif;
  endif;
  forward_valid := wrote;
  if wrote then
    forward_tag := stage2.tag;
    forward_entry := e;
  else
    undefine forward_tag;
    undefine forward_entry;
  endif;

  -- sequencer
  if picked then
    t := pick_tag;
    write_state(writer[t], SEQUENCER, t, old_state[t] = COMPLETE | old_state[t] = FAILED, STREAMING);
    sequencer.active := true;
    sequencer.tag := t;
    sequencer.gen := gen[t];
    sequencer.cells := ready[0].count;
    sequencer.collected := ready[0].count;
    if ready[0].count > 0 then sequencer.current := ready[0].head; endif;
    sequencer.beats := request_cells[t];
    sequencer.beat := 0;
    sequencer.slverr := old_state[t] = FAILED;
    head[t] := false;
    for q: tag_t do
      if q + 1 < ready_count then ready[q] := ready[q + 1]; endif;
    end;
    ready_count := ready_count - 1;
    undefine ready[ready_count];
  endif;

  if promoted then
    head[promote_tag] := true;
    if old_state[promote_tag] = COMPLETE | old_state[promote_tag] = FAILED then
      push_ready(promote_tag, dynamic[promote_tag]);
    endif;
  endif;

  undefine ram_read;
  ram_read.valid := false;
  if sequencer.active & !picked & !yield_read then
    t := sequencer.tag;
    ram_read.valid := true;
    ram_read.tag := t;
    ram_read.gen := sequencer.gen;
    ram_read.beat := sequencer.beat;
    ram_read.slverr := sequencer.slverr;
    ram_read.last := sequencer.beats = 1;
    ram_read.has_cell := sequencer.cells > 0;
    if sequencer.cells > 0 then
      ram_read.cell := sequencer.current;
      if sequencer.cells > 1 then
        sequencer.current := link[sequencer.current];
      else
        undefine sequencer.current;
      endif;
      sequencer.cells := sequencer.cells - 1;
    endif;
    sequencer.beats := sequencer.beats - 1;

    if sequencer.beats = 0 then
      -- retire: a failed tag may hold fewer cells than it reserved
      assert sequencer.cells = 0 "tag retired with cells on its list";
      leftover := request_cells[t] - sequencer.collected;
      reserved := reserved - leftover;
        if quarantine[t] then
        write_state(writer[t], SEQUENCER, t, old_state[t] = STREAMING, QUARANTINED);
      else
        write_state(writer[t], SEQUENCER, t, old_state[t] = STREAMING, FREE);
      endif;
      undefine dynamic[t];
      undefine request_id[t];
      undefine request_cells[t];
      fresh[t] := false;
      undefine sequencer;
      sequencer.active := false;
    else
      sequencer.beat := sequencer.beat + 1;
    endif;
  endif;

  -- timer hand ends a quarantine
  if hand_tag < TAGS then
    write_state(writer[hand_tag], HAND, hand_tag, old_state[hand_tag] = QUARANTINED, FREE);
    quarantine[hand_tag] := false;
    device_pending[hand_tag] := false;
    undefine device_sent[hand_tag];
    undefine device_cells[hand_tag];
    undefine device_gen[hand_tag];
  endif;

  -- issue: append to the ID chain
  if issue_tag < TAGS then
    t := issue_tag;
    write_state(writer[t], ISSUE, t, old_state[t] = FREE, WAITING);
    issues := issues + 1;
    fresh[t] := true;
    quarantine[t] := false;
    request_id[t] := issue_id;
    request_cells[t] := issue_cells;
    g := 1 - gen[t];
    gen[t] := g;
    undefine next[t];
    pushes[t] := 0;
    answered[t][g] := false;
    out_beat[t][g] := 0;
    reserved := reserved + issue_cells;
    device_pending[t] := true;
    device_sent[t] := 0;
    device_cells[t] := issue_cells;
    device_gen[t] := g;

    -- an issue behind a tail whose pick is promoted in this cycle starts the chain again
    if tail_valid[issue_id] & !(empties & id = issue_id) then
      next[tail[issue_id]] := t;
      head[t] := false;
    else
      head[t] := true;
    endif;
    tail[issue_id] := t;
    tail_valid[issue_id] := true;
  endif;
  if empties & !(issue_tag < TAGS & issue_id = id) then
    tail_valid[id] := false;
    undefine tail[id];
  endif;

  -- receive pipeline shifts
  stage2_read := table_read;
  stage2 := stage1;
  stage1 := stage0;

  clear_op(entry_in);
  if mid_packet() then
    entry_in := stage0;
    entry_in.sop := false;
    entry_in.eop := true;
    entry_in.data.index := stage0.data.index + 1;
  elsif input = COMPLETION | input = BAD_COMPLETION then
    t := input_tag;
    entry_in.op := BEAT;
    entry_in.tag := t;
    entry_in.sop := true;
    entry_in.eop := input_length = 1;
    entry_in.length := input_length;
    entry_in.lower := device_sent[t];
    entry_in.byte_count := device_cells[t] - device_sent[t];
    if input = BAD_COMPLETION then entry_in.byte_count := entry_in.byte_count + 1; endif;
    entry_in.data.tag := t;
    entry_in.data.gen := device_gen[t];
    entry_in.data.index := device_sent[t];
    device_sent[t] := device_sent[t] + input_length;
    if device_sent[t] = device_cells[t] then
      device_pending[t] := false;
      undefine device_sent[t];
      undefine device_cells[t];
      undefine device_gen[t];
    endif;
  elsif input = EXPIRY then
    entry_in.op := EXPIRE;
    entry_in.tag := input_tag;
  elsif input = FLUSH_EVENT then
    -- the link is disabled before flushes are injected
    entry_in.op := FLUSH;
    entry_in.tag := input_tag;
    device_pending[input_tag] := false;
    undefine device_sent[input_tag];
    undefine device_cells[input_tag];
    undefine device_gen[input_tag];
  endif;
  stage0 := entry_in;
end;
endruleset;

rule "run ends"
  idle()
==>
begin
  issues := 0;
  faults := 0;
  unexpected := false;
  yielded := false;
  for t: tag_t do
    gen[t] := 0;
    pushes[t] := 0;
    undefine next[t];
    for g: gen_t do
      answered[t][g] := false;
      out_beat[t][g] := 0;
    end;
  end;
end;

function pending_tag(t: tag_t): boolean;
begin
  return state[t] = WAITING | state[t] = COMPLETE | state[t] = FAILED;
end;

function cell_owners(c: cell_t): 0..8;
var n: 0..8; b: bank_t; k: cell_t;
begin
  n := 0;
  b := bank_of(c);
  for f: slot_t do
    if f < fifo_count[b] then
      if fifo[b][f] = c then n := n + 1; endif;
    endif;
  end;
  if c % BANK_CELLS >= fill[b] then n := n + 1; endif;
  for t: tag_t do
    if pending_tag(t) & !fresh[t] then
      if dynamic[t].count > 0 then
        k := dynamic[t].head;
        for q: index_t do
          if q < dynamic[t].count then
            if k = c then n := n + 1; endif;
            if q + 1 < dynamic[t].count then k := link[k]; endif;
          endif;
        end;
      endif;
    endif;
  end;
  if sequencer.active then
    if sequencer.cells > 0 then
      k := sequencer.current;
      for q: index_t do
        if q < sequencer.cells then
          if k = c then n := n + 1; endif;
          if q + 1 < sequencer.cells then k := link[k]; endif;
        endif;
      end;
    endif;
  endif;
  if ram_read.valid then
    if ram_read.has_cell & ram_read.cell = c then n := n + 1; endif;
  endif;
  return n;
end;

function cells_in_use(): reserve_t;
var n: reserve_t;
begin
  n := 0;
  for c: cell_t do
    if c % BANK_CELLS < fill[bank_of(c)] then n := n + 1; endif;
  end;
  for b: bank_t do
    n := n - fifo_count[b];
  end;
  return n;
end;

function list_in_order(t: tag_t): boolean;
var k: cell_t;
begin
  if !pending_tag(t) | fresh[t] then return true; endif;
  if dynamic[t].count = 0 then return true; endif;
  k := dynamic[t].head;
  for q: index_t do
    if q < dynamic[t].count then
      if cell_data[k].tag != t | cell_data[k].gen != gen[t] | cell_data[k].index != q then
        return false;
      endif;
      if q + 1 < dynamic[t].count then k := link[k]; endif;
    endif;
  end;
  return true;
end;

function heads_of(i: id_t): tally_t;
var n: tally_t;
begin
  n := 0;
  for t: tag_t do
    if pending_tag(t) & request_id[t] = i & head[t] then n := n + 1; endif;
  end;
  return n;
end;

function pending_of(i: id_t): tally_t;
var n: tally_t;
begin
  n := 0;
  for t: tag_t do
    if pending_tag(t) & request_id[t] = i then n := n + 1; endif;
  end;
  return n;
end;

invariant "cell owned by exactly one of free FIFO, never used, one list, being read"
  forall c: cell_t do cell_owners(c) = 1 end;

invariant "cells in use are reserved"
  cells_in_use() <= reserved;

invariant "cell list in address order"
  forall t: tag_t do list_in_order(t) end;

invariant "one head per ID chain"
  forall i: id_t do
    heads_of(i) <= 1
    & (pending_of(i) > 0 -> heads_of(i) = 1)
  end;

invariant "settled head tag is in the ready FIFO"
  forall t: tag_t do
    ((state[t] = COMPLETE | state[t] = FAILED) & head[t]) -> pushes[t] = 1
  end;

invariant "ready FIFO holds settled tags only"
  forall q: tag_t do
    q < ready_count -> (state[ready[q].tag] = COMPLETE | state[ready[q].tag] = FAILED)
  end;

invariant "only the sequencer tag streams"
  forall t: tag_t do
    state[t] = STREAMING -> (sequencer.active & sequencer.tag = t)
  end;

liveness "every tag retires" forall t: tag_t do state[t] = FREE end;

cover "read yields to a cell write" yielded;
cover "forwarded entry used" forward_valid & stage2.op = BEAT & stage2.tag = forward_tag;
cover "late completion dropped" unexpected;
cover "two-cell completion" stage2.op = BEAT & !stage2.sop;
