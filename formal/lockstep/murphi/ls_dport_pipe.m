-- =============================================================================
-- ls_dport_pipe.m : cycle model of the lockstep data port pipeline
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

const
  PROG_LEN        : 4;
  STAGE_DEPTH     : 2;
  QUEUE_DEPTH     : 2;
  MAX_OUTSTANDING : 2;
  SKEW            : 1;

type
  id_t    : 0 .. PROG_LEN - 1;
  pc_t    : 0 .. PROG_LEN;
  link_t  : 0 .. PROG_LEN;
  value_t : 0 .. PROG_LEN;
  sidx_t  : 0 .. STAGE_DEPTH - 1;
  scnt_t  : 0 .. STAGE_DEPTH;
  qidx_t  : 0 .. QUEUE_DEPTH - 1;
  qcnt_t  : 0 .. QUEUE_DEPTH;
  oidx_t  : 0 .. MAX_OUTSTANDING - 1;
  ocnt_t  : 0 .. MAX_OUTSTANDING;
  aidx_t  : 0 .. PROG_LEN - 1;
  acnt_t  : 0 .. PROG_LEN;
  pipe_t  : 0 .. SKEW;
  wait_t  : 0 .. SKEW;

  kind_t  : enum { READ_A, READ_B, WRITE_A, WRITE_B, DEV_READ };
  word_t  : enum { WORD_A, WORD_B };

  -- request stage and queue entry (id is the program index, kept for checks)
  entry_t : record
    id        : id_t;
    link      : link_t;
    kind      : kind_t;
    req_ok    : boolean;
    committed : boolean;
  end;

  -- request on the system bus, and outstanding at the system
  bus_t : record
    id     : id_t;
    link   : link_t;
    kind   : kind_t;
    value  : value_t;
    absorb : boolean;
  end;

  -- answer owed to the lead core, in request order
  answer_t : record
    id     : id_t;
    write  : boolean;
    posted : boolean;
  end;

  read_data_t : record
    id    : id_t;
    value : value_t;
  end;

  core_t : record
    next    : pc_t;
    present : boolean;
    ans     : pc_t;
    ret     : pc_t;
    running : boolean;
  end;

  phase_t  : enum { RUN, FLUSH, DRAIN, RESTORE, FATAL };
  source_t : enum { SRC_NONE, SRC_HELD, SRC_QUEUE, SRC_STAGE };

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------

var
  prog         : array [id_t] of kind_t;
  core         : core_t;

  phase        : phase_t;
  faults_left  : 0 .. 1;
  trail_wait   : wait_t;

  ready_q      : boolean;
  stage        : array [sidx_t] of entry_t;
  stage_count  : scnt_t;
  queue        : array [qidx_t] of entry_t;
  q_count      : qcnt_t;
  held_valid   : boolean;
  held         : bus_t;
  outst        : array [oidx_t] of bus_t;
  out_count    : ocnt_t;
  answers      : array [aidx_t] of answer_t;
  ans_count    : acnt_t;
  rbuf         : array [oidx_t] of read_data_t;
  rb_count     : ocnt_t;

  req_pipe     : array [pipe_t] of boolean;
  ret_pipe     : array [pipe_t] of boolean;
  acc_link     : link_t;
  req_link     : link_t;
  ret_link     : link_t;
  dev_open     : boolean;
  dev_link     : link_t;
  ckpt         : pc_t;

  -- system and reference
  writer       : array [word_t] of value_t;
  dev_count    : value_t;
  last_write   : value_t;
  last_dev     : value_t;

-- -----------------------------------------------------------------------------
-- Program and reference
-- -----------------------------------------------------------------------------

function is_write(k : kind_t) : boolean;
begin
  return k = WRITE_A | k = WRITE_B;
end;

function is_queued(k : kind_t) : boolean;
begin
  return is_write(k) | k = DEV_READ;
end;

function word_of(k : kind_t) : word_t;
begin
  if k = READ_A | k = WRITE_A then return WORD_A; endif;
  return WORD_B;
end;

-- value a read must return: writer of the word (id + 1, 0 at reset) or
-- device reads made before it
function expected_value(i : id_t) : value_t;
var
  v : value_t;
begin
  v := 0;
  for j : id_t do
    if j < i then
      if prog[i] = DEV_READ then
        if prog[j] = DEV_READ then v := v + 1; endif;
      elsif is_write(prog[j]) & word_of(prog[j]) = word_of(prog[i]) then
        v := j + 1;
      endif;
    endif;
  endfor;
  return v;
end;

-- first id at or after a position with a kind, PROG_LEN when none
function next_of(from : value_t; dev : boolean) : pc_t;
begin
  for j : id_t do
    if j >= from then
      if dev & prog[j] = DEV_READ | !dev & is_write(prog[j]) then return j; endif;
    endif;
  endfor;
  return PROG_LEN;
end;

function final_writer(w : word_t) : value_t;
var
  v : value_t;
begin
  v := 0;
  for j : id_t do
    if is_write(prog[j]) & word_of(prog[j]) = w then v := j + 1; endif;
  endfor;
  return v;
end;

function expected_value_end() : value_t;
var
  v : value_t;
begin
  v := 0;
  for j : id_t do
    if prog[j] = DEV_READ then v := v + 1; endif;
  endfor;
  return v;
end;

-- id + 1 of the last write or device read, 0 when none
function last_of(dev : boolean) : value_t;
var
  v : value_t;
begin
  v := 0;
  for j : id_t do
    if dev & prog[j] = DEV_READ | !dev & is_write(prog[j]) then v := j + 1; endif;
  endfor;
  return v;
end;

-- -----------------------------------------------------------------------------
-- System side checks
-- -----------------------------------------------------------------------------

procedure system_accepts(var b : bus_t);
begin
  if is_write(b.kind) then
    assert b.id < ckpt "write issued before its instruction compared";
    assert b.id = next_of(last_write, false) "write issued out of order or twice";
    last_write := b.id + 1;
    writer[word_of(b.kind)] := b.id + 1;
    undefine b.value;
  elsif b.kind = DEV_READ then
    assert b.id = next_of(last_dev, true) "device read out of order or repeated";
    last_dev := b.id + 1;
    b.value := dev_count;
    dev_count := dev_count + 1;
  else
    b.value := writer[word_of(b.kind)];
  endif;

  assert out_count < MAX_OUTSTANDING "too many outstanding requests";
  outst[out_count] := b;
  out_count := out_count + 1;
end;

procedure core_answer(id : id_t; value : value_t; write : boolean);
begin
  assert core.running "response delivered to a flushed core";
  assert id = core.ans "response out of request order";
  if !write then
    assert value = expected_value(id) "read returns stale data";
  endif;
  core.ans := core.ans + 1;
end;

-- -----------------------------------------------------------------------------
-- Checker helpers
-- -----------------------------------------------------------------------------

procedure stage_pop();
begin
  for i : sidx_t do
    if i < STAGE_DEPTH - 1 then stage[i] := stage[i + 1]; endif;
  endfor;
  undefine stage[STAGE_DEPTH - 1];
  stage_count := stage_count - 1;
end;

procedure queue_pop();
begin
  for i : qidx_t do
    if i < QUEUE_DEPTH - 1 then queue[i] := queue[i + 1]; endif;
  endfor;
  undefine queue[QUEUE_DEPTH - 1];
  q_count := q_count - 1;
end;

procedure outst_pop();
begin
  for i : oidx_t do
    if i < MAX_OUTSTANDING - 1 then outst[i] := outst[i + 1]; endif;
  endfor;
  undefine outst[MAX_OUTSTANDING - 1];
  out_count := out_count - 1;
end;

procedure rbuf_pop();
begin
  for i : oidx_t do
    if i < MAX_OUTSTANDING - 1 then rbuf[i] := rbuf[i + 1]; endif;
  endfor;
  undefine rbuf[MAX_OUTSTANDING - 1];
  rb_count := rb_count - 1;
end;

procedure answers_pop();
begin
  for i : aidx_t do
    if i < PROG_LEN - 1 then answers[i] := answers[i + 1]; endif;
  endfor;
  undefine answers[PROG_LEN - 1];
  ans_count := ans_count - 1;
end;

-- memory read against queued writes to its word and any queued device read
function hazard(k : kind_t) : boolean;
begin
  for i : qidx_t do
    if i < q_count then
      if queue[i].kind = DEV_READ then return true; endif;
      if word_of(queue[i].kind) = word_of(k) then return true; endif;
    endif;
  endfor;
  return false;
end;

function to_bus(e : entry_t) : bus_t;
var
  b : bus_t;
begin
  undefine b;
  b.id := e.id;
  b.link := e.link;
  b.kind := e.kind;
  b.absorb := false;
  return b;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------

function finished() : boolean;
begin
  return phase = RUN & core.running & core.next = PROG_LEN & core.ans = PROG_LEN
    & core.ret = PROG_LEN & ckpt = PROG_LEN & stage_count = 0 & q_count = 0
    & !held_valid & out_count = 0 & ans_count = 0 & rb_count = 0;
end;

ruleset present : boolean; retire : boolean; sys_ready : boolean;
        sys_resp : boolean; mismatch : boolean do
rule "cycle"
  phase != FATAL & !finished()
  & (!present | core.running & !core.present & core.next < PROG_LEN)
  & (!retire | core.running & core.ret < core.ans)
  & (!sys_resp | out_count > 0)
  & (!mismatch | phase = RUN & faults_left > 0)
==>
var
  counting   : boolean;
  span_before : boolean;
  j          : link_t;
  found      : boolean;
  resp_valid : boolean;
  resp       : read_data_t;
  head       : bus_t;
  source     : source_t;
  bus        : bus_t;
  valid      : boolean;
  ready      : boolean;
  req_in     : boolean;
  ret_in     : boolean;
begin
  undefine resp;
  undefine head;
  undefine bus;

  -- reference: a device read at or past the checkpoint has left the checker
  span_before := last_dev > ckpt | held_valid & held.kind = DEV_READ & held.id >= ckpt;

  -- compare flags, SKEW + 1 cycles after the lead output
  counting := phase = RUN & !mismatch;

  if req_pipe[SKEW] & counting then
    for i : sidx_t do
      if i < stage_count then
        if stage[i].link = req_link then stage[i].req_ok := true; endif;
      endif;
    endfor;
    for i : qidx_t do
      if i < q_count then
        if queue[i].link = req_link then queue[i].req_ok := true; endif;
      endif;
    endfor;
    req_link := req_link + 1;
  endif;

  if ret_pipe[SKEW] & counting then
    j := ret_link;
    ret_link := ret_link + 1;
    assert j < req_link "retire compared before its request";
    ckpt := ckpt + 1;
    found := false;
    for i : sidx_t do
      if i < stage_count then
        assert stage[i].link != j "retire of a request still in the stage";
      endif;
    endfor;
    for i : qidx_t do
      if i < q_count then
        if queue[i].link = j then
          assert is_write(queue[i].kind) "device read retired before its release";
          assert queue[i].req_ok "write retired before its request compared";
          queue[i].committed := true;
          found := true;
        endif;
      endif;
    endfor;
    if is_write(prog[ckpt - 1]) then
      assert found "committed write not in the queue";
    endif;
    if dev_open & dev_link = j then
      dev_open := false;
      undefine dev_link;
    endif;
  endif;

  -- system response, in order, at least one cycle after acceptance
  resp_valid := false;
  if sys_resp then
    head := outst[0];
    outst_pop();
    if !head.absorb & !is_write(head.kind) then
      resp_valid := true;
      resp.id := head.id;
      resp.value := head.value;
    endif;
  endif;

  -- answer to the lead core, one per cycle in request order
  if phase = RUN & ans_count > 0 then
    if answers[0].write then
      if answers[0].posted then
        core_answer(answers[0].id, 0, true);
        answers_pop();
      endif;
    elsif rb_count > 0 then
      assert rbuf[0].id = answers[0].id "read data out of order";
      core_answer(rbuf[0].id, rbuf[0].value, false);
      rbuf_pop();
      answers_pop();
    elsif resp_valid then
      assert resp.id = answers[0].id "read data out of order";
      core_answer(resp.id, resp.value, false);
      answers_pop();
      resp_valid := false;
    endif;
  endif;
  if resp_valid then
    assert rb_count < MAX_OUTSTANDING "read-response buffer overflow";
    rbuf[rb_count] := resp;
    rb_count := rb_count + 1;
  endif;

  -- retire beat of the oldest answered instruction
  ret_in := false;
  if retire then
    ret_in := true;
    core.ret := core.ret + 1;
  endif;

  -- system bus: held request, then queue head, then stage head
  source := SRC_NONE;
  if held_valid then
    source := SRC_HELD;
    bus := held;
  elsif out_count < MAX_OUTSTANDING then
    if q_count > 0 & (queue[0].committed
                      | queue[0].kind = DEV_READ & queue[0].req_ok & counting) then
      source := SRC_QUEUE;
      bus := to_bus(queue[0]);
      queue_pop();
      -- the span closes with the retire of the youngest released device read
      if bus.kind = DEV_READ then
        dev_open := true;
        dev_link := bus.link;
      endif;
    elsif phase = RUN & stage_count > 0 & !is_queued(stage[0].kind)
          & !hazard(stage[0].kind) then
      source := SRC_STAGE;
      bus := to_bus(stage[0]);
      stage_pop();
    endif;
  endif;

  if source != SRC_NONE then
    if sys_ready then
      system_accepts(bus);
      held_valid := false;
      undefine held;
    else
      held_valid := true;
      held := bus;
    endif;
  endif;

  -- stage head into the queue, posting a write answer
  if phase = RUN & source != SRC_STAGE & stage_count > 0 & is_queued(stage[0].kind)
     & q_count < QUEUE_DEPTH then
    queue[q_count] := stage[0];
    q_count := q_count + 1;
    for i : aidx_t do
      if i < ans_count then
        if answers[i].id = stage[0].id then answers[i].posted := true; endif;
      endif;
    endfor;
    stage_pop();
  endif;

  -- lead request into the stage
  req_in := false;
  valid := core.present | present;
  ready := ready_q & phase = RUN & !mismatch & trail_wait = 0;
  if valid & ready then
    assert stage_count < STAGE_DEPTH "request stage overflow";
    stage[stage_count].id := core.next;
    stage[stage_count].link := acc_link;
    stage[stage_count].kind := prog[core.next];
    stage[stage_count].req_ok := false;
    stage[stage_count].committed := false;
    stage_count := stage_count + 1;
    answers[ans_count].id := core.next;
    answers[ans_count].write := is_write(prog[core.next]);
    answers[ans_count].posted := false;
    ans_count := ans_count + 1;
    acc_link := acc_link + 1;
    req_in := true;
    core.next := core.next + 1;
    core.present := false;
  elsif valid then
    core.present := true;
  endif;
  ready_q := stage_count < STAGE_DEPTH;

  -- comparator delay
  for i : pipe_t do
    if i < SKEW then req_pipe[SKEW - i] := req_pipe[SKEW - i - 1]; endif;
  endfor;
  for i : pipe_t do
    if i < SKEW then ret_pipe[SKEW - i] := ret_pipe[SKEW - i - 1]; endif;
  endfor;
  req_pipe[0] := req_in;
  ret_pipe[0] := ret_in;

  -- recovery steps
  if trail_wait > 0 then trail_wait := trail_wait - 1; endif;

  if mismatch then
    faults_left := 0;
    if dev_open then
      assert span_before "fatal without a device read released before the flag";
      phase := FATAL;
    else
      phase := FLUSH;
    endif;

  elsif phase = FLUSH then
    undefine stage;
    stage_count := 0;
    for i : qidx_t do
      if i > 0 & i < q_count then
        assert !queue[i].committed | queue[i - 1].committed
          "committed entry behind an uncommitted one";
      endif;
    endfor;
    while q_count > 0 & !queue[q_count - 1].committed do
      undefine queue[q_count - 1];
      q_count := q_count - 1;
    endwhile;
    undefine answers;
    ans_count := 0;
    undefine rbuf;
    rb_count := 0;
    for i : oidx_t do
      if i < out_count then outst[i].absorb := true; endif;
    endfor;
    if held_valid then held.absorb := true; endif;
    for i : pipe_t do
      req_pipe[i] := false;
      ret_pipe[i] := false;
    endfor;
    acc_link := 0;
    req_link := 0;
    ret_link := 0;
    undefine core;
    core.running := false;
    core.present := false;
    phase := DRAIN;

  elsif phase = DRAIN then
    if q_count = 0 & !held_valid & out_count = 0 then
      phase := RESTORE;
    endif;

  elsif phase = RESTORE then
    core.next := ckpt;
    core.ans := ckpt;
    core.ret := ckpt;
    core.present := false;
    core.running := true;
    trail_wait := SKEW;
    phase := RUN;
  endif;
end;
endruleset;

rule "stopped"
  finished() | phase = FATAL
==>
begin
end;

-- -----------------------------------------------------------------------------
-- Start, one state per program
-- -----------------------------------------------------------------------------

ruleset k0 : kind_t; k1 : kind_t; k2 : kind_t; k3 : kind_t do
startstate
begin
  prog[0] := k0;
  prog[1] := k1;
  prog[2] := k2;
  prog[3] := k3;

  core.next := 0;
  core.present := false;
  core.ans := 0;
  core.ret := 0;
  core.running := true;

  phase := RUN;
  faults_left := 1;
  trail_wait := 0;

  ready_q := true;
  undefine stage;
  stage_count := 0;
  undefine queue;
  q_count := 0;
  held_valid := false;
  undefine held;
  undefine outst;
  out_count := 0;
  undefine answers;
  ans_count := 0;
  undefine rbuf;
  rb_count := 0;

  for i : pipe_t do
    req_pipe[i] := false;
    ret_pipe[i] := false;
  endfor;
  acc_link := 0;
  req_link := 0;
  ret_link := 0;
  dev_open := false;
  undefine dev_link;
  ckpt := 0;

  writer[WORD_A] := 0;
  writer[WORD_B] := 0;
  dev_count := 0;
  last_write := 0;
  last_dev := 0;
end;
endruleset;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "final state equals the program"
  finished() ->
    writer[WORD_A] = final_writer(WORD_A) & writer[WORD_B] = final_writer(WORD_B)
    & dev_count = expected_value_end() & last_write = last_of(false)
    & last_dev = last_of(true);

-- a fatal end is allowed only where a rollback would repeat a device read
invariant "fatal only with a device read past the checkpoint"
  phase = FATAL ->
    last_dev > ckpt | held_valid & held.kind = DEV_READ & held.id >= ckpt;

invariant "responses owed match the core"
  phase = RUN & core.running -> ans_count = core.next - core.ans;

liveness "run completes"
  finished() | phase = FATAL;

-- -----------------------------------------------------------------------------
-- Cases that must be reached
-- -----------------------------------------------------------------------------

cover "read data waits behind a posted answer"
  ans_count > 0 & answers[0].write & answers[0].posted & rb_count > 0;

cover "memory read held by a queued write"
  stage_count > 0 & !is_queued(stage[0].kind) & hazard(stage[0].kind)
  & q_count > 0 & is_write(queue[0].kind);

cover "memory read passes a queued write"
  q_count > 0 & is_write(queue[0].kind) & out_count > 0
  & !is_queued(outst[out_count - 1].kind) & outst[out_count - 1].id > queue[0].id;

cover "request presented in the flag cycle"
  phase = FLUSH & core.present;

cover "committed write issued in the drain"
  phase = DRAIN & q_count > 0;

cover "request held across the flush"
  phase = DRAIN & held_valid;

cover "read response absorbed"
  phase = DRAIN & out_count > 0 & outst[0].absorb & !is_write(outst[0].kind);

cover "run completes after a rollback"
  finished() & faults_left = 0;

cover "fatal device read"
  phase = FATAL;
