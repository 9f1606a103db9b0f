-- context lookup and state pipeline, one rule firing per enabled cycle

const
  BUCKETS : 1;
  WAYS : 2;
  STASH : 1;
  BUCKET_KEYS : 4;
  TIMEOUT : 2;
  FRAME : 4;
  STATES : 2;
  IR_TRAFFIC : false;
  CONTROL_TRAFFIC : true;
  CLEARING_CHECK : true;

  RAM_LOCS : BUCKETS * WAYS;
  LOCS : RAM_LOCS + STASH;
  PASS : RAM_LOCS;
  NONE_STATE : 0;
  GARBAGE : STATES;

type
  bucket_t : 0 .. BUCKETS - 1;
  key_id_t : scalarset(BUCKET_KEYS);
  loc_t : 0 .. LOCS - 1;
  find_t : 0 .. LOCS;
  pointer_t : 0 .. PASS - 1;
  frame_t : 0 .. FRAME - 1;
  expiry_t : -1 .. TIMEOUT + 1;
  count_t : 0 .. STATES - 1;
  value_t : 0 .. STATES;

  -- position i holds key-path stage s19+i and state-path stage s23+i
  stage_t : 1 .. 5;

  kind_t : enum { EMPTY, PACKET, IR, DELETE, INSERT, READOUT, INVALIDATE, RESOLVED };

  key_t : record
    bucket : bucket_t;
    id : key_id_t;
  end;

  -- expiry is relative to the current epoch, and every past epoch folds into -1
  word_t : record
    valid : boolean;
    key : key_t;
    fields : 0 .. 1;
    expiry : expiry_t;
  end;

  table_t : array [loc_t] of word_t;
  died_t : array [loc_t] of boolean;

  request_t : record
    kind : kind_t;
    key : key_t;
    loc : loc_t;
    expiry : expiry_t;
  end;

  outcome_t : record
    ctx : find_t;
    learned : boolean;
    key_write : boolean;
    write_loc : loc_t;
    word : word_t;
  end;

  item_t : record
    kind : kind_t;
    stamp : frame_t;
    ctx : loc_t;
    learned : boolean;
    reads : boolean;
    state_write : boolean;
    stale : boolean;
    key_write : boolean;
    write_loc : loc_t;
    word : word_t;
    prior : word_t;
    check : boolean;
    expect : count_t;
    value : value_t;
  end;

  sweep_t : record
    busy : boolean;
    control_next : boolean;
    loc : loc_t;
    key : key_t;
    expiry : expiry_t;
  end;

var
  pointer : pointer_t;
  frame : frame_t;
  key_table : table_t;
  state_table : array [loc_t] of value_t;
  pipe : array [stage_t] of item_t;
  sweep : sweep_t;

  -- sequential reference, advanced in arrival order at s19
  golden : table_t;
  timed_out : array [loc_t] of boolean;
  applied : array [bucket_t] of array [key_id_t] of count_t;

-- context id is way * BUCKETS + bucket, and the stash entries follow the ways
function candidate(var k : key_t; l : loc_t) : boolean;
begin
  if l >= RAM_LOCS then
    return true;
  endif;
  return l % BUCKETS = k.bucket;
end;

function position(l : loc_t) : pointer_t;
begin
  if l < RAM_LOCS then
    return l;
  endif;
  return (l - RAM_LOCS) * (PASS / STASH);
end;

-- pointer names the location visited in the cycle that fired last
function passed(l : loc_t) : boolean;
begin
  return pointer >= position(l);
end;

function expired(var w : word_t; l : loc_t) : boolean;
begin
  return w.expiry < 0 | (w.expiry = 0 & passed(l));
end;

function live(var w : word_t; l : loc_t) : boolean;
begin
  return w.valid & !expired(w, l);
end;

function same_word(var a : word_t; var b : word_t) : boolean;
begin
  if a.valid != b.valid then
    return false;
  endif;
  return !a.valid | (a.key = b.key & a.fields = b.fields & a.expiry = b.expiry);
end;

function fresh_expiry(l : loc_t) : expiry_t;
begin
  if passed(l) then
    return TIMEOUT + 1;
  endif;
  return TIMEOUT;
end;

-- key_table is what a read issued at s16 returns at s18, and the in-flight
-- table covers every write decided in the three cycles since
procedure lookup_table(var t : table_t);
begin
  for l : loc_t do
    t[l] := key_table[l];
  end;
  for s := 3 to 1 by -1 do
    if pipe[s].key_write then
      t[pipe[s].write_loc] := pipe[s].word;
    endif;
  end;
end;

function find_key(var t : table_t; var k : key_t) : find_t;
begin
  for l : loc_t do
    if candidate(k, l) & live(t[l], l) then
      if t[l].key = k then
        return l;
      endif;
    endif;
  end;
  return LOCS;
end;

function find_free(var t : table_t; var k : key_t) : find_t;
begin
  for l : loc_t do
    if candidate(k, l) & !live(t[l], l) then
      return l;
    endif;
  end;
  return LOCS;
end;

procedure learn(var t : table_t; var k : key_t; var o : outcome_t);
var f : find_t;
begin
  f := find_free(t, k);
  if f < LOCS then
    o.ctx := f;
    o.learned := true;
    o.key_write := true;
    o.write_loc := f;
    o.word.valid := true;
    o.word.key := k;
    o.word.fields := 0;
    o.word.expiry := fresh_expiry(f);
  endif;
end;

-- the s19 decision, made once on the pipeline view and once on the reference
procedure decide(var t : table_t; var r : request_t; var o : outcome_t);
var h : find_t;
begin
  undefine o;
  o.ctx := LOCS;
  o.learned := false;
  o.key_write := false;
  switch r.kind
  case PACKET, IR, INSERT:
    h := find_key(t, r.key);
    if h = LOCS then
      learn(t, r.key, o);
    else
      o.ctx := h;
      o.key_write := true;
      o.write_loc := h;
      o.word := t[h];
      o.word.expiry := fresh_expiry(h);
      if r.kind = IR then
        o.word.fields := 1 - t[h].fields;
      elsif r.kind = INSERT then
        o.word.fields := 0;
      endif;
    endif;
  case DELETE:
    h := find_key(t, r.key);
    if h < LOCS then
      o.key_write := true;
      o.write_loc := h;
      o.word.valid := false;
    endif;
  case READOUT:
    o.ctx := r.loc;
  case INVALIDATE:
    if t[r.loc].valid then
      if t[r.loc].key = r.key & t[r.loc].expiry = r.expiry then
        o.key_write := true;
        o.write_loc := r.loc;
        o.word.valid := false;
      endif;
    endif;
  else
  endswitch;
end;

function same_outcome(var a : outcome_t; var b : outcome_t) : boolean;
begin
  if a.ctx != b.ctx | a.key_write != b.key_write then
    return false;
  endif;
  if a.ctx < LOCS & a.learned != b.learned then
    return false;
  endif;
  return !a.key_write | (a.write_loc = b.write_loc & same_word(a.word, b.word));
end;

procedure empty_item(var it : item_t);
begin
  undefine it;
  it.kind := EMPTY;
  it.reads := false;
  it.state_write := false;
  it.key_write := false;
end;

-- a dead entry's state is never read again, so once every older packet has
-- read it, it is replaced by garbage along with the writes still in flight
procedure poison(var died : died_t);
begin
  for l : loc_t do
    if died[l] then
      state_table[l] := GARBAGE;
      for s := 2 to 5 do
        if pipe[s].state_write then
          if pipe[s].ctx = l then
            pipe[s].stale := true;
          endif;
        endif;
      end;
    endif;
  end;
end;

-- the timing-out visit counts the timeout, from the pipeline's own view
procedure sweep_visit(var t : table_t; var died : died_t);
var free : boolean;
    counted : boolean;
begin
  for l : loc_t do
    if position(l) = pointer then
      free := !sweep.busy;
      counted := false;
      if t[l].valid then
        counted := t[l].expiry = 0;
      endif;
      if t[l].valid & free then
        if t[l].expiry <= 0 then
          sweep.busy := true;
          sweep.loc := l;
          sweep.key := t[l].key;
          sweep.expiry := t[l].expiry;
        endif;
      endif;

      if golden[l].valid then
        if golden[l].expiry = 0 then
          assert counted "sweep visit did not count a timeout of the reference";
          assert !timed_out[l] "entry timed out twice";
          timed_out[l] := true;
          undefine applied[golden[l].key.bucket][golden[l].key.id];
          died[l] := true;
        endif;
        if golden[l].expiry <= 0 & free then
          assert sweep.busy & sweep.loc = l "sweep passed over an expired entry with its register free";
        endif;
      endif;
      if counted then
        assert timed_out[l] "sweep visit counted a timeout the reference does not have";
      endif;
    endif;
  end;
end;

procedure set_applied(var k : key_t; v : count_t; var it : item_t);
begin
  applied[k.bucket][k.id] := v;
  it.state_write := true;
  it.stale := false;
  it.expect := v;
end;

procedure admit(var r : request_t; var t : table_t; var it : item_t; var died : died_t);
var o : outcome_t;
    g : outcome_t;
    w : word_t;
begin
  empty_item(it);
  if r.kind = EMPTY then
    return;
  endif;

  decide(t, r, o);
  decide(golden, r, g);
  assert same_outcome(o, g) "lookup differs from sequential processing";

  -- reference, where only a timed-out entry may be invalidated or learned over
  if g.key_write then
    if golden[g.write_loc].valid & (r.kind = INVALIDATE | g.learned) then
      assert timed_out[g.write_loc] "a write removed an entry the sweep never timed out";
    endif;
    timed_out[g.write_loc] := false;
    golden[g.write_loc] := g.word;
  endif;

  it.kind := r.kind;
  it.key_write := o.key_write;
  if o.key_write then
    it.write_loc := o.write_loc;
    it.word := o.word;
    it.prior := t[o.write_loc];
  endif;

  if r.kind = PACKET | r.kind = IR then
    it.stamp := frame;
  endif;

  if o.ctx < LOCS then
    it.ctx := o.ctx;
    it.learned := o.learned;
    it.reads := true;
    it.check := true;
    switch r.kind
    case PACKET:
      if o.learned then
        set_applied(r.key, (NONE_STATE + 1) % STATES, it);
      else
        set_applied(r.key, (applied[r.key.bucket][r.key.id] + 1) % STATES, it);
      endif;
    case IR:
      set_applied(r.key, 1 % STATES, it);
    case INSERT:
      set_applied(r.key, NONE_STATE, it);
    case READOUT:
      w := golden[r.loc];
      it.check := live(w, r.loc);
      if it.check then
        it.expect := applied[w.key.bucket][w.key.id];
      endif;
    else
    endswitch;
  elsif r.kind = DELETE & g.key_write then
    undefine applied[r.key.bucket][r.key.id];
    died[g.write_loc] := true;
  endif;
end;

-- s24 takes the newest older state among s26 to s28, or the ram word
procedure state_read();
var v : value_t;
    c : loc_t;
begin
  if pipe[1].reads then
    if pipe[1].learned then
      v := NONE_STATE;
    else
      c := pipe[1].ctx;
      v := state_table[c];
      for s := 5 to 3 by -1 do
        if pipe[s].state_write then
          if pipe[s].ctx = c then
            v := pipe[s].value;
          endif;
        endif;
      end;
    endif;
    pipe[1].value := v;
  endif;
end;

-- s25 selects with the verdict of the packet ahead, which is at s26 by now
procedure state_update();
var v : value_t;
begin
  if pipe[2].reads then
    v := pipe[2].value;
    if !pipe[2].learned & pipe[3].state_write then
      if pipe[3].ctx = pipe[2].ctx then
        v := pipe[3].value;
      endif;
    endif;

    switch pipe[2].kind
    case PACKET:
      if v != GARBAGE then
        v := (v + 1) % STATES;
      endif;
    case IR:
      v := 1 % STATES;
    case INSERT:
      v := NONE_STATE;
    else
    endswitch;

    if pipe[2].check then
      assert v = pipe[2].expect "context state differs from sequential processing";
    endif;
    pipe[2].value := v;
  endif;
end;

procedure advance(var it : item_t);
begin
  -- a write must find the word its s19 decision was made on
  if pipe[3].key_write then
    assert same_word(key_table[pipe[3].write_loc], pipe[3].prior) "key-table write meets an unexpected word";
    key_table[pipe[3].write_loc] := pipe[3].word;
  endif;

  if pipe[5].state_write then
    if pipe[5].stale then
      state_table[pipe[5].ctx] := GARBAGE;
    else
      state_table[pipe[5].ctx] := pipe[5].value;
    endif;
  endif;

  for s := 5 to 2 by -1 do
    pipe[s] := pipe[s - 1];
  end;
  pipe[1] := it;

  -- one item per cycle at a fixed latency keeps each port in order
  if pipe[3].kind = PACKET | pipe[3].kind = IR then
    assert (frame + FRAME - pipe[3].stamp) % FRAME = 2 "packet left out of order";
  endif;

  -- past s25 only the pending writes matter
  if pipe[3].kind != EMPTY then
    if pipe[3].state_write | pipe[3].key_write then
      pipe[3].kind := RESOLVED;
      pipe[3].reads := false;
      undefine pipe[3].stamp;
      undefine pipe[3].learned;
      undefine pipe[3].check;
      undefine pipe[3].expect;
    else
      empty_item(pipe[3]);
    endif;
  endif;
  if pipe[4].kind != EMPTY then
    pipe[4].key_write := false;
    undefine pipe[4].write_loc;
    undefine pipe[4].word;
    undefine pipe[4].prior;
    if !pipe[4].state_write then
      empty_item(pipe[4]);
    endif;
  endif;
end;

procedure age(var w : word_t);
begin
  if w.valid then
    if w.expiry >= 0 then
      w.expiry := w.expiry - 1;
    endif;
  endif;
end;

procedure tick();
begin
  frame := (frame + 1) % FRAME;
  if pointer = PASS - 1 then
    pointer := 0;
    for l : loc_t do
      age(key_table[l]);
      age(golden[l]);
    end;
    for s := 1 to 3 do
      if pipe[s].key_write then
        age(pipe[s].word);
        age(pipe[s].prior);
      endif;
    end;
    if sweep.busy then
      if sweep.expiry >= 0 then
        sweep.expiry := sweep.expiry - 1;
      endif;
    endif;
  else
    pointer := pointer + 1;
  endif;
end;

procedure cycle(kind : kind_t; var k : key_t; l : loc_t);
var r : request_t;
    it : item_t;
    t : table_t;
    died : died_t;
begin
  tick();

  undefine r;
  r.kind := kind;
  if kind = INVALIDATE then
    r.loc := sweep.loc;
    r.key := sweep.key;
    r.expiry := sweep.expiry;
    undefine sweep.loc;
    undefine sweep.key;
    undefine sweep.expiry;
    sweep.busy := false;
    sweep.control_next := true;
  elsif kind = READOUT then
    r.loc := l;
  elsif kind != EMPTY then
    r.key := k;
  endif;
  if kind = DELETE | kind = INSERT | kind = READOUT then
    sweep.control_next := false;
  endif;

  for l : loc_t do
    died[l] := false;
  end;

  lookup_table(t);
  sweep_visit(t, died);
  admit(r, t, it, died);
  state_read();
  state_update();
  advance(it);
  poison(died);
end;

function maintenance_slot() : boolean;
begin
  return (frame + 1) % FRAME = FRAME - 1;
end;

-- control and sweep take turns when both wait for a maintenance slot
function control_slot() : boolean;
begin
  return CONTROL_TRAFFIC & maintenance_slot() & (!sweep.busy | sweep.control_next);
end;

function view_ok() : boolean;
var t : table_t;
    n : 0 .. LOCS;
begin
  lookup_table(t);
  for l : loc_t do
    if !same_word(t[l], golden[l]) then
      return false;
    endif;
  end;
  for b : bucket_t do
    for i : key_id_t do
      n := 0;
      for l : loc_t do
        if live(t[l], l) then
          if t[l].key.bucket = b & t[l].key.id = i then
            n := n + 1;
          endif;
        endif;
      end;
      if n > 1 then
        return false;
      endif;
    end;
  end;
  return true;
end;

function expiry_ok() : boolean;
begin
  for l : loc_t do
    if golden[l].valid then
      if !candidate(golden[l].key, l) then
        return false;
      endif;
      if expired(golden[l], l) != timed_out[l] then
        return false;
      endif;
    elsif timed_out[l] then
      return false;
    endif;
  end;
  return true;
end;

function drained_ok() : boolean;
begin
  for s : stage_t do
    if pipe[s].kind != EMPTY then
      return true;
    endif;
  end;
  for l : loc_t do
    if live(golden[l], l) then
      if state_table[l] != applied[golden[l].key.bucket][golden[l].key.id] then
        return false;
      endif;
    endif;
  end;
  return true;
end;

function sweep_idle() : boolean;
begin
  if sweep.busy then
    return false;
  endif;
  for l : loc_t do
    if golden[l].valid then
      if expired(golden[l], l) then
        return false;
      endif;
    endif;
  end;
  return true;
end;

startstate "reset"
begin
  pointer := PASS - 1;
  frame := FRAME - 1;
  for l : loc_t do
    undefine key_table[l];
    key_table[l].valid := false;
    undefine golden[l];
    golden[l].valid := false;
    timed_out[l] := false;
    state_table[l] := GARBAGE;
  end;
  for s : stage_t do
    empty_item(pipe[s]);
  end;
  undefine sweep;
  sweep.busy := false;
  sweep.control_next := false;
  undefine applied;
end;

rule "bubble"
  !(maintenance_slot() & sweep.busy)
==>
var k : key_t;
begin
  undefine k;
  cycle(EMPTY, k, 0);
end;

ruleset b : bucket_t; i : key_id_t do
  rule "packet"
    !maintenance_slot()
  ==>
  var k : key_t;
  begin
    k.bucket := b;
    k.id := i;
    cycle(PACKET, k, 0);
  end;

  rule "decompression ir"
    IR_TRAFFIC & !maintenance_slot()
  ==>
  var k : key_t;
  begin
    k.bucket := b;
    k.id := i;
    cycle(IR, k, 0);
  end;

  rule "control delete"
    control_slot()
  ==>
  var k : key_t;
  begin
    k.bucket := b;
    k.id := i;
    cycle(DELETE, k, 0);
  end;

  rule "control insert"
    control_slot()
  ==>
  var k : key_t;
  begin
    k.bucket := b;
    k.id := i;
    cycle(INSERT, k, 0);
  end;
end;

ruleset l : loc_t do
  rule "control readout"
    control_slot()
  ==>
  var k : key_t;
  begin
    undefine k;
    cycle(READOUT, k, l);
  end;
end;

rule "sweep invalidate"
  maintenance_slot() & sweep.busy
==>
var k : key_t;
begin
  undefine k;
  cycle(INVALIDATE, k, 0);
end;

invariant "one live place per key, and the lookup view equals the reference"
  view_ok();

invariant "entries stay in their bucket or the stash, and expire only by a sweep visit"
  expiry_ok();

invariant "an idle pipeline holds the sequential state"
  drained_ok();

liveness "the sweep can always drain"
  !CLEARING_CHECK | sweep_idle();
