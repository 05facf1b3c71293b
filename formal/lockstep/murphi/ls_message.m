-- =============================================================================
-- ls_message.m : message-level model of the lockstep data port
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

const
  PROG_LEN    : 7;
  QUEUE_DEPTH : 2;
  LAG         : 2;
  GOLD_LEN    : 5;
  VALUE_MAX   : 3;

type
  value_t : 0 .. VALUE_MAX;
  pc_t    : 0 .. PROG_LEN;
  instr_t : 0 .. PROG_LEN - 1;
  link_t  : 0 .. PROG_LEN;
  reg_t   : 0 .. 1;
  qidx_t  : 0 .. QUEUE_DEPTH - 1;
  qcnt_t  : 0 .. QUEUE_DEPTH;
  lidx_t  : 0 .. LAG - 1;
  lcnt_t  : 0 .. LAG;
  gold_t  : 0 .. GOLD_LEN;

  op_t    : enum { OP_LOAD, OP_STORE, OP_ADD };
  addr_t  : enum { MEM0, MEM1, DEV };

  request_t : record
    write : boolean;
    addr  : addr_t;
    data  : value_t;
  end;

  beat_t : record
    instr  : instr_t;
    data   : value_t;
    access : boolean;
    bad    : boolean;
  end;

  core_t : record
    pc      : pc_t;
    regs    : array [reg_t] of value_t;
    waiting : boolean;
    req_pc  : instr_t;
    ret_ok  : boolean;
    ret     : beat_t;
  end;

  -- one lead event and the lead outputs it produced, replayed on the trail
  event_kind_t : enum { EV_REQ, EV_RESP, EV_RET, EV_ALU };
  fault_kind_t : enum { F_NONE, F_REQ, F_BEAT, F_VALUE };

  output_t : record
    has_req  : boolean;
    req      : request_t;
    has_beat : boolean;
    beat     : beat_t;
  end;

  event_t : record
    kind : event_kind_t;
    data : value_t;
    out  : output_t;
  end;

  entry_t : record
    write     : boolean;
    addr      : addr_t;
    data      : value_t;
    link      : link_t;
    req_ok    : boolean;
    committed : boolean;
  end;

  mode_t : enum { RUN, FLAGGED, DRAIN, FATAL };
  resp_t : enum { R_NONE, R_SYS, R_CORE };

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------

var
  lead       : core_t;
  trail      : core_t;
  mode       : mode_t;
  fault_used : boolean;

  skew       : array [lidx_t] of event_t;
  skew_count : lcnt_t;

  req_seq    : link_t;
  req_cmp    : link_t;
  ret_link   : link_t;

  queue      : array [qidx_t] of entry_t;
  q_count    : qcnt_t;
  held       : boolean;
  held_addr  : addr_t;
  resp       : resp_t;
  resp_data  : value_t;
  absorb     : boolean;
  dev_open   : boolean;
  dev_link   : link_t;

  ckpt_pc    : pc_t;
  ckpt_regs  : array [reg_t] of value_t;

  mem        : array [addr_t] of value_t;
  counter    : value_t;
  sys_pos    : gold_t;

-- -----------------------------------------------------------------------------
-- Program and fault-free run
-- -----------------------------------------------------------------------------

-- 0 LOAD r0, DEV   1 STORE MEM0, r0   2 LOAD r1, MEM0   3 ADD r1, r1, r0
-- 4 STORE MEM1, r1 5 LOAD r0, DEV     6 STORE MEM0, r0

function prog_op(i : instr_t) : op_t;
begin
  switch i
    case 0, 2, 5 : return OP_LOAD;
    case 3       : return OP_ADD;
    else           return OP_STORE;
  endswitch;
end;

function prog_addr(i : instr_t) : addr_t;
begin
  switch i
    case 0, 5 : return DEV;
    case 4    : return MEM1;
    else        return MEM0;
  endswitch;
end;

-- destination of a load or add, source of a store
function prog_reg(i : instr_t) : reg_t;
begin
  switch i
    case 2, 3, 4 : return 1;
    else           return 0;
  endswitch;
end;

function gold_write(k : gold_t) : boolean;
begin
  return k = 1 | k = 2 | k = 4;
end;

function gold_addr(k : gold_t) : addr_t;
begin
  switch k
    case 1, 4 : return MEM0;
    case 2    : return MEM1;
    else        return DEV;
  endswitch;
end;

function gold_data(k : gold_t) : value_t;
begin
  switch k
    case 1 : return 1;
    else     return 2;
  endswitch;
end;

function dev_reads_before(p : pc_t) : value_t;
begin
  if p = 0 then return 0;
  elsif p <= 5 then return 1;
  else return 2;
  endif;
end;

const
  COUNTER_RESET : 1;
  GOLD_R0       : 2;
  GOLD_R1       : 2;
  GOLD_MEM0     : 2;
  GOLD_MEM1     : 2;
  GOLD_COUNTER  : 3;

-- -----------------------------------------------------------------------------
-- System side
-- -----------------------------------------------------------------------------

procedure system_access(write : boolean; addr : addr_t; data : value_t);
begin
  assert sys_pos < GOLD_LEN "system access beyond the fault-free run";
  assert write = gold_write(sys_pos) & addr = gold_addr(sys_pos)
    "system access differs from the fault-free run";
  if write then
    assert data = gold_data(sys_pos) "write data differs from the fault-free run";
  endif;
  sys_pos := sys_pos + 1;
end;

procedure queue_pop();
begin
  for i : qidx_t do
    if i < QUEUE_DEPTH - 1 then
      queue[i] := queue[i + 1];
    endif;
  endfor;
  undefine queue[QUEUE_DEPTH - 1];
  q_count := q_count - 1;
end;

function hazard(a : addr_t) : boolean;
begin
  for i : qidx_t do
    if i < q_count then
      if !queue[i].write then return true; endif;
      if queue[i].addr = a then return true; endif;
    endif;
  endfor;
  return false;
end;

procedure issue_read(a : addr_t);
begin
  assert resp = R_NONE "memory read with a response already owed";
  resp := R_SYS;
  resp_data := mem[a];
end;

-- -----------------------------------------------------------------------------
-- Core
-- -----------------------------------------------------------------------------

function beat_equal(a : beat_t; b : beat_t) : boolean;
begin
  if a.instr != b.instr | a.access != b.access | a.bad | b.bad then
    return false;
  endif;
  if prog_op(a.instr) != OP_STORE then
    return a.data = b.data;
  endif;
  return true;
end;

function request_equal(a : request_t; b : request_t) : boolean;
begin
  if a.write != b.write | a.addr != b.addr then return false; endif;
  if a.write then return a.data = b.data; endif;
  return true;
end;

function add_result(c : core_t) : value_t;
begin
  return (c.regs[1] + c.regs[0]) % (VALUE_MAX + 1);
end;

-- One core step. A fault changes the request payload, marks the retire beat
-- as differing, or replaces the result that the core writes and reports.
procedure core_step(var c : core_t; kind : event_kind_t; data : value_t;
                    fk : fault_kind_t; fw : boolean; fa : addr_t; fd : value_t;
                    var o : output_t);
var
  result : value_t;
begin
  undefine o;
  o.has_req := false;
  o.has_beat := false;

  switch kind
    case EV_REQ :
      assert !c.waiting & c.pc < PROG_LEN "request from a busy core";
      assert prog_op(c.pc) != OP_ADD "request from an add";
      o.has_req := true;
      o.req.write := prog_op(c.pc) = OP_STORE;
      o.req.addr := prog_addr(c.pc);
      if o.req.write then
        o.req.data := c.regs[prog_reg(c.pc)];
      endif;
      if fk = F_REQ then
        o.req.write := fw;
        o.req.addr := fa;
        undefine o.req.data;
        if fw then o.req.data := fd; endif;
      endif;
      c.waiting := true;
      c.req_pc := c.pc;
      c.pc := c.pc + 1;

    case EV_RESP :
      assert c.waiting "response to a core that owes none";
      if c.ret_ok then
        o.has_beat := true;
        o.beat := c.ret;
        if fk = F_BEAT then o.beat.bad := true; endif;
      endif;
      c.ret_ok := true;
      undefine c.ret;
      c.ret.instr := c.req_pc;
      c.ret.access := true;
      c.ret.bad := false;
      if prog_op(c.req_pc) = OP_LOAD then
        result := data;
        if fk = F_VALUE then result := fd; endif;
        c.regs[prog_reg(c.req_pc)] := result;
        c.ret.data := result;
      endif;
      c.waiting := false;
      undefine c.req_pc;

    case EV_RET :
      assert c.ret_ok "retire without a finished instruction";
      o.has_beat := true;
      o.beat := c.ret;
      if fk = F_BEAT then o.beat.bad := true; endif;
      c.ret_ok := false;
      undefine c.ret;

    case EV_ALU :
      assert !c.waiting & !c.ret_ok & c.pc < PROG_LEN "add on a busy core";
      assert prog_op(c.pc) = OP_ADD "add event on a memory instruction";
      result := add_result(c);
      if fk = F_VALUE then result := fd; endif;
      c.regs[prog_reg(c.pc)] := result;
      o.has_beat := true;
      o.beat.instr := c.pc;
      o.beat.data := result;
      o.beat.access := false;
      o.beat.bad := fk = F_BEAT;
      c.pc := c.pc + 1;
  endswitch;
end;

function correct_request(c : core_t) : request_t;
var
  r : request_t;
begin
  undefine r;
  r.write := prog_op(c.pc) = OP_STORE;
  r.addr := prog_addr(c.pc);
  if r.write then r.data := c.regs[prog_reg(c.pc)]; endif;
  return r;
end;

function faulty_request(fw : boolean; fa : addr_t; fd : value_t) : request_t;
var
  r : request_t;
begin
  undefine r;
  r.write := fw;
  r.addr := fa;
  if fw then r.data := fd; endif;
  return r;
end;

function queued(fk : fault_kind_t; fw : boolean; fa : addr_t; pc : instr_t) : boolean;
begin
  if fk = F_REQ then return fw | fa = DEV; endif;
  return prog_op(pc) = OP_STORE | prog_addr(pc) = DEV;
end;

-- Fault choices are canonical so that a fault-free step fires once
function fault_valid(fk : fault_kind_t; fw : boolean; fa : addr_t; fd : value_t) : boolean;
begin
  switch fk
    case F_NONE, F_BEAT : return !fw & fa = MEM0 & fd = 0;
    case F_VALUE        : return !fw & fa = MEM0;
    case F_REQ          : return fw | fd = 0;
  endswitch;
  return false;
end;

-- -----------------------------------------------------------------------------
-- Checker
-- -----------------------------------------------------------------------------

procedure accept_request(r : request_t);
begin
  assert mode = RUN "request accepted after a flagged mismatch";
  assert resp = R_NONE & !held "request with a response still owed";

  if r.write | r.addr = DEV then
    assert q_count < QUEUE_DEPTH "queue overflow";
    queue[q_count].write := r.write;
    queue[q_count].addr := r.addr;
    undefine queue[q_count].data;
    if r.write then queue[q_count].data := r.data; endif;
    queue[q_count].link := req_seq;
    queue[q_count].req_ok := false;
    queue[q_count].committed := false;
    q_count := q_count + 1;
    if r.write then
      resp := R_CORE;
      resp_data := 0;
    endif;
  else
    if hazard(r.addr) then
      held := true;
      held_addr := r.addr;
    else
      issue_read(r.addr);
    endif;
  endif;

  req_seq := req_seq + 1;
end;

procedure flag_mismatch();
begin
  if mode = RUN then
    if dev_open then
      mode := FATAL;
    else
      mode := FLAGGED;
    endif;
  endif;
end;

procedure request_compared(equal : boolean);
var
  n : link_t;
begin
  n := req_cmp;
  req_cmp := req_cmp + 1;
  if !equal then
    flag_mismatch();
  elsif mode = RUN then
    for i : qidx_t do
      if i < q_count then
        if queue[i].link = n then queue[i].req_ok := true; endif;
      endif;
    endfor;
  endif;
end;

procedure beat_compared(b : beat_t; equal : boolean);
var
  j     : link_t;
  found : boolean;
begin
  if !equal then
    flag_mismatch();
  elsif mode = RUN then
    ckpt_pc := b.instr + 1;
    if prog_op(b.instr) != OP_STORE then
      ckpt_regs[prog_reg(b.instr)] := b.data;
    endif;

    if b.access then
      j := ret_link;
      ret_link := ret_link + 1;
      assert j < req_cmp "retire compared before its request";
      found := false;
      for i : qidx_t do
        if i < q_count then
          if queue[i].link = j then
            found := true;
            assert queue[i].write "device read retired before its release";
            assert queue[i].req_ok "write retired with its request not compared equal";
            queue[i].committed := true;
          endif;
        endif;
      endfor;
      if dev_open & dev_link = j then
        dev_open := false;
        undefine dev_link;
      endif;
    endif;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Lead core
-- -----------------------------------------------------------------------------

procedure lead_event(kind : event_kind_t; data : value_t;
                     fk : fault_kind_t; fw : boolean; fa : addr_t; fd : value_t);
var
  o : output_t;
begin
  core_step(lead, kind, data, fk, fw, fa, fd, o);
  if fk != F_NONE then fault_used := true; endif;
  skew[skew_count].kind := kind;
  undefine skew[skew_count].data;
  if kind = EV_RESP then skew[skew_count].data := data; endif;
  skew[skew_count].out := o;
  skew_count := skew_count + 1;
  if o.has_req then accept_request(o.req); endif;
end;

ruleset fk : fault_kind_t; fw : boolean; fa : addr_t; fd : value_t do

  rule "lead request"
    mode = RUN & skew_count < LAG & fault_valid(fk, fw, fa, fd)
    & (fk = F_NONE | fk = F_REQ & !fault_used)
    & !lead.waiting & lead.pc < PROG_LEN & prog_op(lead.pc) != OP_ADD
    -- readies stay low while the queue is full
    & (q_count < QUEUE_DEPTH | !queued(fk, fw, fa, lead.pc))
    & !(fk = F_REQ & request_equal(correct_request(lead), faulty_request(fw, fa, fd)))
  ==>
  begin
    lead_event(EV_REQ, 0, fk, fw, fa, fd);
  end;

  rule "lead response"
    (mode = RUN | mode = FLAGGED) & skew_count < LAG & resp = R_CORE
    & fault_valid(fk, fw, fa, fd)
    & (fk = F_NONE | !fault_used & (fk = F_BEAT & lead.ret_ok
       | fk = F_VALUE & lead.waiting & prog_op(lead.req_pc) = OP_LOAD & fd != resp_data))
  ==>
  begin
    assert lead.waiting "response to a lead core that owes none";
    resp := R_NONE;
    lead_event(EV_RESP, resp_data, fk, fw, fa, fd);
    undefine resp_data;
  end;

  rule "lead retire"
    (mode = RUN | mode = FLAGGED) & skew_count < LAG & lead.ret_ok
    & fault_valid(fk, fw, fa, fd) & (fk = F_NONE | fk = F_BEAT & !fault_used)
  ==>
  begin
    lead_event(EV_RET, 0, fk, fw, fa, fd);
  end;

  rule "lead add"
    (mode = RUN | mode = FLAGGED) & skew_count < LAG
    & !lead.waiting & !lead.ret_ok & lead.pc < PROG_LEN & prog_op(lead.pc) = OP_ADD
    & fault_valid(fk, fw, fa, fd)
    & (fk = F_NONE | !fault_used & (fk = F_BEAT
       | fk = F_VALUE & fd != add_result(lead)))
  ==>
  begin
    lead_event(EV_ALU, 0, fk, fw, fa, fd);
  end;

-- -----------------------------------------------------------------------------
-- Trail core and comparators
-- -----------------------------------------------------------------------------

  rule "trail replay"
    (mode = RUN | mode = FLAGGED) & skew_count > 0 & fault_valid(fk, fw, fa, fd)
    & (fk = F_NONE | !fault_used & (
         fk = F_REQ & skew[0].kind = EV_REQ & !trail.waiting & trail.pc < PROG_LEN
         & !request_equal(correct_request(trail), faulty_request(fw, fa, fd))
       | fk = F_BEAT & (skew[0].kind = EV_RET | skew[0].kind = EV_ALU
                        | skew[0].kind = EV_RESP & trail.ret_ok)
       | fk = F_VALUE & (skew[0].kind = EV_ALU & trail.pc < PROG_LEN & fd != add_result(trail)
                         | skew[0].kind = EV_RESP & trail.waiting
                           & prog_op(trail.req_pc) = OP_LOAD & fd != skew[0].data)))
  ==>
  var
    o  : output_t;
    ev : event_t;
  begin
    ev := skew[0];
    for i : lidx_t do
      if i < LAG - 1 then skew[i] := skew[i + 1]; endif;
    endfor;
    undefine skew[LAG - 1];
    skew_count := skew_count - 1;

    core_step(trail, ev.kind, ev.data, fk, fw, fa, fd, o);
    if fk != F_NONE then fault_used := true; endif;

    assert o.has_req = ev.out.has_req & o.has_beat = ev.out.has_beat
      "valid bits of the two cores differ";
    assert !(o.has_req & o.has_beat) "request and beat in one step";
    if o.has_req then
      request_compared(request_equal(o.req, ev.out.req));
    endif;
    if o.has_beat then
      beat_compared(ev.out.beat, beat_equal(o.beat, ev.out.beat));
    endif;
  end;

endruleset;

-- -----------------------------------------------------------------------------
-- Queue, release and system bus
-- -----------------------------------------------------------------------------

rule "held read issues"
  (mode = RUN | mode = FLAGGED) & held & !hazard(held_addr)
==>
begin
  held := false;
  issue_read(held_addr);
  undefine held_addr;
end;

rule "committed write issues"
  (mode = RUN | mode = FLAGGED | mode = DRAIN) & q_count > 0
  & queue[0].write & queue[0].committed
==>
begin
  system_access(true, queue[0].addr, queue[0].data);
  if queue[0].addr != DEV then
    mem[queue[0].addr] := queue[0].data;
  endif;
  queue_pop();
end;

rule "device read released"
  mode = RUN & q_count > 0 & !queue[0].write & queue[0].req_ok
==>
begin
  assert queue[0].addr = DEV "memory read in the queue";
  assert !dev_open "second device read in the release span";
  system_access(false, DEV, 0);
  dev_open := true;
  dev_link := queue[0].link;
  assert resp = R_NONE "device read with a response already owed";
  resp := R_SYS;
  resp_data := counter;
  assert counter < VALUE_MAX "device counter overflow";
  counter := counter + 1;
  queue_pop();
end;

rule "system answers"
  resp = R_SYS
==>
begin
  resp := R_CORE;
end;

rule "drained response absorbed"
  absorb
==>
begin
  assert mode = DRAIN "absorbed response outside the drain";
  absorb := false;
end;

-- -----------------------------------------------------------------------------
-- Rollback
-- -----------------------------------------------------------------------------

procedure core_flush(var c : core_t);
begin
  undefine c;
  c.waiting := false;
  c.ret_ok := false;
end;

rule "flush"
  mode = FLAGGED
==>
var
  kept : qcnt_t;
begin
  kept := 0;
  for i : qidx_t do
    if i < q_count then
      if queue[i].committed then
        queue[kept] := queue[i];
        kept := kept + 1;
      endif;
    endif;
  endfor;
  for i : qidx_t do
    if i >= kept then undefine queue[i]; endif;
  endfor;
  q_count := kept;

  held := false;
  undefine held_addr;
  if resp = R_SYS then absorb := true; endif;
  resp := R_NONE;
  undefine resp_data;

  undefine skew;
  skew_count := 0;
  req_seq := 0;
  req_cmp := 0;
  ret_link := 0;

  core_flush(lead);
  core_flush(trail);
  mode := DRAIN;
end;

rule "restore and restart"
  mode = DRAIN & q_count = 0 & !absorb
==>
begin
  lead.pc := ckpt_pc;
  lead.regs := ckpt_regs;
  trail.pc := ckpt_pc;
  trail.regs := ckpt_regs;
  mode := RUN;
end;

-- -----------------------------------------------------------------------------
-- End of run
-- -----------------------------------------------------------------------------

function finished() : boolean;
begin
  return mode = RUN & lead.pc = PROG_LEN & trail.pc = PROG_LEN
    & !lead.waiting & !trail.waiting & !lead.ret_ok & !trail.ret_ok
    & skew_count = 0 & q_count = 0 & resp = R_NONE & !held;
end;

rule "stopped"
  finished() | mode = FATAL
==>
begin
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------

startstate
begin
  undefine lead;
  lead.pc := 0;
  lead.regs[0] := 0;
  lead.regs[1] := 0;
  lead.waiting := false;
  lead.ret_ok := false;
  trail := lead;

  mode := RUN;
  fault_used := false;
  undefine skew;
  skew_count := 0;
  req_seq := 0;
  req_cmp := 0;
  ret_link := 0;

  undefine queue;
  q_count := 0;
  held := false;
  undefine held_addr;
  resp := R_NONE;
  undefine resp_data;
  absorb := false;
  dev_open := false;
  undefine dev_link;

  ckpt_pc := 0;
  ckpt_regs := lead.regs;

  undefine mem;
  mem[MEM0] := 0;
  mem[MEM1] := 0;
  counter := COUNTER_RESET;
  sys_pos := 0;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "final state equals the fault-free run"
  finished() ->
    lead.regs[0] = GOLD_R0 & lead.regs[1] = GOLD_R1
    & trail.regs[0] = GOLD_R0 & trail.regs[1] = GOLD_R1
    & ckpt_pc = PROG_LEN & ckpt_regs[0] = GOLD_R0 & ckpt_regs[1] = GOLD_R1
    & mem[MEM0] = GOLD_MEM0 & mem[MEM1] = GOLD_MEM1
    & counter = GOLD_COUNTER & sys_pos = GOLD_LEN;

-- a fatal end is allowed only where a rollback would repeat a device read
invariant "fatal only with a device read past the checkpoint"
  mode = FATAL -> counter - COUNTER_RESET > dev_reads_before(ckpt_pc);

invariant "fault-free run never rolls back"
  !fault_used -> mode = RUN;

invariant "device reads match the checkpoint after the drain"
  mode = DRAIN & q_count = 0 ->
    counter - COUNTER_RESET = dev_reads_before(ckpt_pc);

liveness "run completes"
  finished() | mode = FATAL;

-- -----------------------------------------------------------------------------
-- Cases that must be reached
-- -----------------------------------------------------------------------------

cover "memory read held by a queued write"
  held;

cover "committed write issued in the drain"
  mode = DRAIN & q_count > 0;

cover "read response absorbed"
  absorb;

cover "run completes after a rollback"
  finished() & fault_used;

cover "fatal device read"
  mode = FATAL;
