-- ============================================================================
-- bya_epoch.m : epoch, rollback and replay protocol model
-- ============================================================================

-- ============================================================================
-- Sizes and switches
-- ============================================================================
const
  PROG_LEN      : 5;
  MAX_IDX       : 6;
  INTERVAL      : 2;
  EPOCH_IDS     : 4;
  MAX_CLOSED    : 3;
  CKPT_SLOTS    : 3;
  SF_DEPTH      : 2;
  LOG_DEPTH     : 2;
  READS_OUT     : 2;
  QUEUE_DEPTH   : 2;
  STORE_LIMIT   : 2;
  MAX_FAULTS    : 2;
  MAX_IRQS      : 1;
  MAX_APPLY     : 1;
  BUDGET        : 2;
  VARIANTS      : 5;

  -- Design choices under test; the shipped settings are all true.
  -- Each false setting has a counterexample in the model notes.
  QUIET_AFTER_MISMATCH : true;
  HALT_ON_CKPT_FULL    : true;
  APPLY_WAITS_REPLAY   : true;
  BLOCK_CONFIRMS       : true;
  CHECKER_GATES_DEVRD  : true;
  APPLY_FENCES_DEVRD   : true;
  APPLY_HOLDS_DEVRD    : true;
  CHECKED_WAITS_CONFIRM: true;
  REPLAY_FROM_INDEX    : true;
  DIFF_IS_RECOVERED    : true;
  STORE_ENDS_REPLAY    : true;
  WFI_ENDS_REPLAY      : true;
  HOLD_FROM_ACCEPTANCE : true;

type
  Pos      : 0..PROG_LEN;
  Idx      : 0..MAX_IDX;
  EpochId  : 0..EPOCH_IDS-1;
  Variant  : 0..VARIANTS-1;
  Kind     : enum { K_ALU, K_ST, K_DST, K_ACT, K_DLD, K_SLD, K_LDX, K_LDW, K_WFI };
  Agent    : enum { A_SYNC, A_CKPT, A_RCV };
  MsgType  : enum { M_CONFIRM, M_RESTORE, M_RESTORE_DONE, M_RELEASE, M_FAULT };
  Cause    : enum { C_MISMATCH, C_DEVREQ, C_REPLAY };

  Msg : record
    kind  : MsgType;
    epoch : EpochId;
    cause : Cause;
  end;

  Queue : record
    count : 0..QUEUE_DEPTH;
    slot  : array [0..QUEUE_DEPTH-1] of Msg;
  end;

  -- core request seen by the memory path
  ReqKind  : enum { R_NONE, R_STORE, R_DEVLOAD };
  HeldState: enum { H_WAIT, H_ISSUED, H_LOG_WAIT, H_ANSWERED, H_FAULTED };

  ClosedEpoch : record
    epoch   : EpochId;
    end_idx : Idx;
    bad     : boolean;
  end;

  CkptSlot : record
    epoch   : EpochId;
    end_idx : Idx;
    end_pos : Pos;
    bad     : boolean;
  end;

  StoreEntry : record
    pos       : Pos;
    epoch     : EpochId;
    confirmed : boolean;
    device    : boolean;
    bad       : boolean;
    issued    : boolean;
  end;

  DevRead : record
    pos     : Pos;
    dropped : boolean;
    orphan  : boolean;
  end;

  -- stale: read while an older device store had not reached the device
  LogKind  : enum { L_DEV, L_IRQ, L_WAKE };
  LogEntry : record
    kind     : LogKind;
    idx      : Idx;
    pos      : Pos;
    done     : boolean;
    addr_bad : boolean;
    stale    : boolean;
  end;

  SyncState : enum { SY_RUN, SY_WAIT_RELEASE };
  ApplyState: enum { AP_NONE, AP_PENDING, AP_ACCEPTED, AP_HALT };
  CkptState : enum { CK_RUN, CK_FLUSHED, CK_RESTORING };
  RcvState  : enum { RV_IDLE, RV_HALT, RV_RESTORE, RV_RECOVERY, RV_SAFE };

var
  -- program and cores
  variant   : Variant;
  pri_idx   : Idx;
  pri_pos   : Pos;
  pri_bad   : boolean;
  pri_req   : ReqKind;
  pri_rsp   : boolean;
  pri_sleep : boolean;
  chk_idx   : Idx;

  -- message queues
  queue     : array [Agent] of Queue;

  -- sync controller and signature compare
  sy_state  : SyncState;
  open_ep   : EpochId;
  open_cnt  : 0..INTERVAL;
  open_st   : 0..STORE_LIMIT;
  open_bad  : boolean;
  closed_n  : 0..MAX_CLOSED;
  unconf_n  : 0..MAX_CLOSED;
  closed    : array [0..MAX_CLOSED-1] of ClosedEpoch;
  quiet     : boolean;
  apply     : ApplyState;
  region    : 0..1;

  -- store FIFO and memory path
  sf_n      : 0..SF_DEPTH;
  sf        : array [0..SF_DEPTH-1] of StoreEntry;
  reserved  : boolean;
  held      : ReqKind;
  held_st   : HeldState;
  held_idx  : Idx;
  held_pos  : Pos;
  held_bad  : boolean;
  held_chk  : boolean;
  rd_n      : 0..READS_OUT;
  rd        : array [0..READS_OUT-1] of DevRead;

  -- state checkpoint
  ck_state  : CkptState;
  ck_n      : 0..CKPT_SLOTS;
  ck        : array [0..CKPT_SLOTS-1] of CkptSlot;
  merging   : boolean;
  gold_idx  : Idx;
  gold_pos  : Pos;

  -- replay log
  log_n     : 0..LOG_DEPTH;
  log       : array [0..LOG_DEPTH-1] of LogEntry;
  replay    : boolean;
  replay_ptr: 0..LOG_DEPTH;
  boundary  : array [EpochId] of Idx;

  -- recovery manager
  rv_state  : RcvState;
  rollbacks : 0..BUDGET;
  halt_both : boolean;
  hold_conf : boolean;

  -- ghost state for the invariants
  faults    : 0..MAX_FAULTS;
  irqs      : 0..MAX_IRQS;
  applies   : 0..MAX_APPLY;
  released  : Pos;
  dev_read  : array [Pos] of boolean;
  dev_store : array [Pos] of boolean;
  replay_hit: boolean;

-- ============================================================================
-- Program
-- ============================================================================
function prog(v : Variant; p : Pos) : Kind;
begin
  if p = PROG_LEN then return K_ALU; endif;
  switch v
  case 0:
    switch p
    case 0: return K_DST;
    case 1: return K_SLD;
    case 2: return K_ST;
    case 3: return K_DLD;
    else    return K_ALU;
    endswitch;
  case 1:
    switch p
    case 0: return K_LDW;
    case 1: return K_ST;
    case 2: return K_ACT;
    case 3: return K_LDX;
    else    return K_ST;
    endswitch;
  case 2:
    switch p
    case 0: return K_ST;
    case 1: return K_ST;
    case 2: return K_ST;
    case 3: return K_DLD;
    else    return K_ALU;
    endswitch;
  case 3:
    switch p
    case 0: return K_WFI;
    case 1: return K_DLD;
    case 2: return K_SLD;
    else    return K_ALU;
    endswitch;
  else
    switch p
    case 0: return K_WFI;
    case 1: return K_SLD;
    else    return K_ALU;
    endswitch;
  endswitch;
end;

function is_store(k : Kind) : boolean;
begin
  return k = K_ST | k = K_DST | k = K_ACT;
end;

function is_devstore(k : Kind) : boolean;
begin
  return k = K_DST | k = K_ACT;
end;

-- K_LDX and K_LDW sit in the device region until the apply moves the
-- region, K_LDW also in the speculative-read window
function is_devload(k : Kind) : boolean;
begin
  return k = K_DLD | k = K_SLD | ((k = K_LDX | k = K_LDW) & region = 0);
end;

-- every device-class read outside the window is a checked read of a
-- register with side effects
function is_spec(k : Kind) : boolean;
begin
  return k = K_SLD | (k = K_LDW & region = 0);
end;

-- an older device store of the program that has not reached the device
function device_behind(p : Pos) : boolean;
begin
  for q : Pos do
    if q < p then
      if is_devstore(prog(variant, q)) & !dev_store[q] then return true; endif;
    endif;
  endfor;
  return false;
end;

function next_store(p : Pos) : Pos;
var q : Pos;
begin
  q := p;
  while q < PROG_LEN & !is_store(prog(variant, q)) do
    q := q + 1;
  endwhile;
  return q;
end;

-- ============================================================================
-- Queues
-- ============================================================================
function has_room(a : Agent) : boolean;
begin
  return queue[a].count < QUEUE_DEPTH;
end;

procedure send(a : Agent; k : MsgType; e : EpochId; c : Cause; use_e : boolean; use_c : boolean);
var n : 0..QUEUE_DEPTH;
begin
  n := queue[a].count;
  assert n < QUEUE_DEPTH "queue overflow";
  queue[a].slot[n].kind := k;
  if use_e then queue[a].slot[n].epoch := e; endif;
  if use_c then queue[a].slot[n].cause := c; endif;
  queue[a].count := n + 1;
end;

procedure pop(a : Agent);
begin
  for i : 0..QUEUE_DEPTH-2 do
    queue[a].slot[i] := queue[a].slot[i+1];
  endfor;
  undefine queue[a].slot[QUEUE_DEPTH-1];
  queue[a].count := queue[a].count - 1;
end;

function queue_holds(a : Agent; k : MsgType) : boolean;
begin
  for i : 0..QUEUE_DEPTH-1 do
    if i < queue[a].count then
      if queue[a].slot[i].kind = k then return true; endif;
    endif;
  endfor;
  return false;
end;

procedure raise_fault(c : Cause);
begin
  send(A_RCV, M_FAULT, 0, c, false, true);
end;

-- ============================================================================
-- Derived state
-- ============================================================================
function log_head_irq() : boolean;
begin
  if !replay then return false; endif;
  return log[replay_ptr].kind = L_IRQ & log[replay_ptr].idx = pri_idx;
end;

function pri_halted() : boolean;
begin
  return halt_both | rv_state = RV_SAFE | unconf_n = MAX_CLOSED
       | apply = AP_HALT | sy_state = SY_WAIT_RELEASE
       | (HALT_ON_CKPT_FULL & open_cnt = 0 & ck_n = CKPT_SLOTS);
end;

function sf_free() : 0..SF_DEPTH;
begin
  if reserved then return SF_DEPTH - sf_n - 1; endif;
  return SF_DEPTH - sf_n;
end;

function device_store_pending() : boolean;
begin
  for i : 0..SF_DEPTH-1 do
    if i < sf_n then
      if sf[i].device then return true; endif;
    endif;
  endfor;
  return false;
end;

-- the log still holds a device entry of this instruction
function logged(p : Pos) : boolean;
begin
  for i : 0..LOG_DEPTH-1 do
    if i < log_n then
      if log[i].kind = L_DEV & log[i].pos = p then return true; endif;
    endif;
  endfor;
  return false;
end;

function owed() : boolean;
begin
  return held != R_NONE & held_st != H_ANSWERED;
end;

-- a device-class read issued on AR, or answered, and not yet committed
function devread_in_flight() : boolean;
begin
  return held = R_DEVLOAD & held_st != H_WAIT & held_st != H_FAULTED;
end;

-- ============================================================================
-- First replay difference
-- ============================================================================
-- The differing entry and every younger one are discarded and replay ends,
-- which unmasks live interrupts. Late data of a discarded pending entry is
-- dropped: those entries are the youngest pending ones, so their reads are
-- the youngest in flight.
procedure replay_difference();
var pending : 0..LOG_DEPTH;
    marked  : 0..LOG_DEPTH;
begin
  assert replay "difference outside replay";
  if !DIFF_IS_RECOVERED then
    raise_fault(C_REPLAY);
    return;
  endif;

  pending := 0;
  for i : 0..LOG_DEPTH-1 do
    if i >= replay_ptr & i < log_n then
      if !log[i].done then pending := pending + 1; endif;
    endif;
  endfor;
  marked := 0;
  for j : 0..READS_OUT-1 do
    if READS_OUT-1-j < rd_n & marked < pending then
      if !rd[READS_OUT-1-j].orphan then
        assert rd[READS_OUT-1-j].dropped "discarded entry belongs to a live read";
        rd[READS_OUT-1-j].orphan := true;
        marked := marked + 1;
      endif;
    endif;
  endfor;
  assert marked = pending "discarded pending entry without its read";

  for i : 0..LOG_DEPTH-1 do
    if i >= replay_ptr & i < log_n then undefine log[i]; endif;
  endfor;
  log_n  := replay_ptr;
  replay := false;
end;

-- a log entry whose instruction has committed without consuming it; a
-- wake entry is consumed just after its WFI commits
function entry_passed() : boolean;
begin
  if !replay then return false; endif;
  if log[replay_ptr].kind = L_WAKE then
    return log[replay_ptr].idx < pri_idx;
  endif;
  return log[replay_ptr].idx <= pri_idx;
end;

-- ============================================================================
-- Epoch close, shared by the commit and the age or forced trigger
-- ============================================================================
procedure close_epoch();
begin
  assert open_cnt > 0 "empty epoch closed";
  assert unconf_n < MAX_CLOSED "fourth unconfirmed epoch closed";
  assert ck_n < CKPT_SLOTS "delta slot overrun at close";

  closed[closed_n].epoch   := open_ep;
  closed[closed_n].end_idx := pri_idx;
  closed[closed_n].bad     := open_bad;
  closed_n := closed_n + 1;
  unconf_n := unconf_n + 1;

  ck[ck_n].epoch   := open_ep;
  ck[ck_n].end_idx := pri_idx;
  ck[ck_n].end_pos := pri_pos;
  ck[ck_n].bad     := open_bad;
  ck_n := ck_n + 1;

  assert isundefined(boundary[open_ep]) "epoch id reused before the log took its confirm";
  boundary[open_ep] := pri_idx;

  open_ep  := (open_ep + 1) % EPOCH_IDS;
  open_cnt := 0;
  open_st  := 0;
  open_bad := false;
end;

-- ============================================================================
-- Commit of one primary instruction
-- ============================================================================
procedure commit(k : Kind; trap : boolean; consumed : boolean; req_bad : boolean);
var close : boolean;
begin
  -- open slot of the delta FIFO
  if open_cnt = 0 then
    assert ck_n < CKPT_SLOTS "delta slot overrun: first commit while every slot is held";
  endif;

  -- replay log: an entry for this index must have been consumed
  if !consumed & entry_passed() then
    replay_difference();
  endif;

  -- a corrected device store ahead of logged reads
  if STORE_ENDS_REPLAY & replay & is_devstore(k) & !trap then
    replay_difference();
  endif;

  -- store written into its reserved slot; a corrupted device store goes
  -- to RAM instead, as with a mis-addressed channel select
  if is_store(k) & !trap then
    assert reserved "store committed without a slot";
    sf[sf_n].pos       := pri_pos;
    sf[sf_n].epoch     := open_ep;
    sf[sf_n].confirmed := false;
    sf[sf_n].device    := is_devstore(k) & !req_bad;
    sf[sf_n].bad       := pri_bad | req_bad;
    sf[sf_n].issued    := false;
    sf_n     := sf_n + 1;
    reserved := false;
    open_st  := open_st + 1;
  endif;

  open_cnt := open_cnt + 1;
  open_bad := open_bad | pri_bad | req_bad;
  pri_idx  := pri_idx + 1;
  if !trap then pri_pos := pri_pos + 1; endif;

  close := open_cnt = INTERVAL | open_st = STORE_LIMIT | trap
         | (k = K_ACT & !trap);
  if close then close_epoch(); endif;
end;

-- ============================================================================
-- Start state
-- ============================================================================
ruleset v : Variant do
startstate "reset"
  variant  := v;
  pri_idx  := 0;
  pri_pos  := 0;
  pri_bad  := false;
  pri_req  := R_NONE;
  pri_rsp  := false;
  pri_sleep:= false;
  chk_idx  := 0;
  for a : Agent do
    queue[a].count := 0;
    undefine queue[a].slot;
  endfor;

  sy_state := SY_RUN;
  open_ep  := 0;
  open_cnt := 0;
  open_st  := 0;
  open_bad := false;
  closed_n := 0;
  unconf_n := 0;
  undefine closed;
  quiet    := false;
  apply    := AP_NONE;
  region   := 0;

  sf_n     := 0;
  undefine sf;
  reserved := false;
  held     := R_NONE;
  undefine held_st;
  undefine held_idx;
  undefine held_pos;
  undefine held_bad;
  undefine held_chk;
  rd_n     := 0;
  undefine rd;

  ck_state := CK_RUN;
  ck_n     := 0;
  undefine ck;
  merging  := false;
  gold_idx := 0;
  gold_pos := 0;

  log_n    := 0;
  undefine log;
  replay   := false;
  replay_ptr := 0;
  undefine boundary;

  rv_state := RV_IDLE;
  rollbacks:= 0;
  halt_both:= false;
  hold_conf:= false;

  faults   := 0;
  irqs     := 0;
  applies  := 0;
  released := next_store(0);
  for p : Pos do dev_read[p] := false; dev_store[p] := false; endfor;
  replay_hit := false;
endstartstate;
endruleset;

-- ============================================================================
-- Primary core
-- ============================================================================
function pri_ready() : boolean;
begin
  return !pri_halted() & pri_req = R_NONE & !pri_sleep & !log_head_irq()
       & pri_pos < PROG_LEN;
end;

ruleset corrupt : boolean do
rule "primary presents a store request"
  pri_ready() & is_store(prog(variant, pri_pos))
  & (!corrupt | (faults < MAX_FAULTS & is_devstore(prog(variant, pri_pos))))
==>
begin
  pri_req  := R_STORE;
  pri_rsp  := false;
  held     := R_STORE;
  held_st  := H_WAIT;
  held_idx := pri_idx;
  held_pos := pri_pos;
  held_bad := corrupt;
  if corrupt then faults := faults + 1; endif;
end;
endruleset;

ruleset corrupt : boolean do
rule "primary presents a device load"
  pri_ready() & is_devload(prog(variant, pri_pos))
  & (!corrupt | faults < MAX_FAULTS)
==>
begin
  pri_req  := R_DEVLOAD;
  pri_rsp  := false;
  held     := R_DEVLOAD;
  held_st  := H_WAIT;
  held_idx := pri_idx;
  held_pos := pri_pos;
  held_bad := corrupt;
  held_chk := false;
  if corrupt then faults := faults + 1; endif;
end;
endruleset;

rule "primary commits a register or normal load instruction"
  pri_ready()
  & !is_store(prog(variant, pri_pos)) & !is_devload(prog(variant, pri_pos))
==>
var k : Kind;
begin
  k := prog(variant, pri_pos);

  -- a normal load that passes its own device entry in the log
  if k = K_LDX | k = K_LDW then
    assert !logged(pri_pos) "device read repeated as a normal load";
  endif;
  commit(k, false, false, false);

  -- a WFI in replay needs its wake entry, or an interrupt entry at the
  -- next index, or nothing would wake it
  if k = K_WFI then
    pri_sleep := true;
    if WFI_ENDS_REPLAY & replay then
      if !((log[replay_ptr].kind = L_WAKE & log[replay_ptr].idx + 1 = pri_idx)
           | (log[replay_ptr].kind = L_IRQ & log[replay_ptr].idx = pri_idx)) then
        replay_difference();
      endif;
    endif;
  endif;
end;

-- a corrupted primary may run past a WFI and log reads the correct run
-- would make only after its wake
rule "corrupted primary skips a WFI"
  pri_ready() & pri_bad & prog(variant, pri_pos) = K_WFI
==>
begin
  commit(K_ALU, false, false, false);
end;

rule "primary commits its answered request"
  !pri_halted() & pri_req != R_NONE & pri_rsp
==>
var consumed : boolean;
begin
  consumed := pri_req = R_DEVLOAD & held_st = H_ANSWERED & replay_hit;
  commit(prog(variant, pri_pos), false, consumed, held_bad);
  pri_req  := R_NONE;
  pri_rsp  := false;
  held     := R_NONE;
  undefine held_st;
  undefine held_idx;
  undefine held_pos;
  undefine held_bad;
  undefine held_chk;
  replay_hit := false;
end;

rule "primary wakes on live lines"
  pri_sleep & !pri_halted() & !replay & log_n < LOG_DEPTH
==>
begin
  log[log_n].kind := L_WAKE;
  log[log_n].idx  := pri_idx - 1;
  log[log_n].done := true;
  log_n := log_n + 1;
  pri_sleep := false;
end;

rule "primary wakes on a replayed wake entry"
  pri_sleep & !pri_halted() & replay
  & log[replay_ptr].kind = L_WAKE & log[replay_ptr].idx + 1 = pri_idx
==>
begin
  replay_ptr := replay_ptr + 1;
  if replay_ptr = log_n then replay := false; endif;
  pri_sleep := false;
end;

rule "primary takes a live interrupt"
  !pri_halted() & pri_req = R_NONE & !replay & irqs < MAX_IRQS
  & log_n < LOG_DEPTH & rv_state != RV_SAFE
==>
begin
  irqs := irqs + 1;
  log[log_n].kind := L_IRQ;
  log[log_n].idx  := pri_idx;
  log[log_n].done := true;
  log_n := log_n + 1;
  pri_sleep := false;
  commit(K_ALU, true, false, false);
end;

rule "primary takes a replayed interrupt"
  !pri_halted() & pri_req = R_NONE & log_head_irq()
==>
begin
  replay_ptr := replay_ptr + 1;
  if replay_ptr = log_n then replay := false; endif;
  pri_sleep := false;
  commit(K_ALU, true, true, false);
end;

-- a fault that stays in one epoch, such as a flipped bit in a checker beat
rule "one beat of the open epoch corrupted"
  faults < MAX_FAULTS & rv_state != RV_SAFE & open_cnt > 0 & !open_bad
==>
begin
  faults   := faults + 1;
  open_bad := true;
end;

rule "primary state corrupted"
  faults < MAX_FAULTS & rv_state != RV_SAFE & !pri_bad
==>
begin
  faults  := faults + 1;
  pri_bad := true;
end;

-- ============================================================================
-- Confirm, taken by the store FIFO and the log in the cycle it is issued
-- ============================================================================
procedure store_fifo_confirm(e : EpochId);
var seen_young : boolean;
begin
  seen_young := false;
  for i : 0..SF_DEPTH-1 do
    if i < sf_n then
      if !sf[i].confirmed then
        if sf[i].epoch = e then
          assert !seen_young "confirm skips an older unconfirmed store";
          sf[i].confirmed := true;
        else
          seen_young := true;
        endif;
      endif;
    endif;
  endfor;
end;

procedure log_confirm(e : EpochId);
var freed : 0..LOG_DEPTH;
begin
  assert !isundefined(boundary[e]) "confirm of an epoch without a boundary";
  -- In replay a wake entry stays until it is consumed, although its index
  -- is the WFI's, because the epoch of the WFI can be confirmed while the
  -- re-executed core still sleeps. A later confirmation frees it.
  freed := 0;
  for i : 0..LOG_DEPTH-1 do
    if i < log_n then
      if log[i].idx < boundary[e] then
        if replay & i >= replay_ptr then
          assert log[i].kind = L_WAKE "unconsumed replay entry freed";
        else
          assert i = freed "log entries freed out of order";
          assert log[i].done "pending entry freed";
          freed := freed + 1;
        endif;
      endif;
    endif;
  endfor;
  if replay then
    replay_ptr := replay_ptr - freed;
  endif;
  for i : 0..LOG_DEPTH-1 do
    if i + freed < log_n then
      log[i] := log[i + freed];
    else
      undefine log[i];
    endif;
  endfor;
  log_n := log_n - freed;
  undefine boundary[e];
end;

-- ============================================================================
-- Checker core and signature compare
-- ============================================================================
function checker_at_close() : boolean;
begin
  if closed_n = 0 then return false; endif;
  return chk_idx = closed[0].end_idx;
end;

rule "checker commits"
  chk_idx < pri_idx & !halt_both & rv_state != RV_SAFE & !checker_at_close()
==>
begin
  chk_idx := chk_idx + 1;
end;

rule "checker closes the head epoch"
  checker_at_close()
  & has_room(A_CKPT) & has_room(A_RCV)
==>
var e : EpochId;
    bad : boolean;
begin
  e   := closed[0].epoch;
  bad := closed[0].bad;
  for i : 0..MAX_CLOSED-2 do closed[i] := closed[i+1]; endfor;
  undefine closed[MAX_CLOSED-1];
  closed_n := closed_n - 1;

  if bad then
    if !(QUIET_AFTER_MISMATCH & quiet) then raise_fault(C_MISMATCH); endif;
    quiet := true;
  elsif (BLOCK_CONFIRMS & (quiet | hold_conf)) then
    -- dropped: a flush will discard this epoch
  else
    assert !bad "confirm of a corrupted epoch";
    unconf_n := unconf_n - 1;
    store_fifo_confirm(e);
    log_confirm(e);
    send(A_CKPT, M_CONFIRM, e, C_MISMATCH, true, false);
    send(A_RCV,  M_CONFIRM, e, C_MISMATCH, true, false);
  endif;
end;

rule "checker presents its device request"
  CHECKER_GATES_DEVRD & held = R_DEVLOAD & held_st = H_WAIT & !replay & !held_chk
  & !is_spec(prog(variant, held_pos))
  & chk_idx = held_idx & !halt_both & has_room(A_RCV)
==>
begin
  if held_bad then
    raise_fault(C_DEVREQ);
    held_st := H_FAULTED;
  else
    held_chk := true;
  endif;
end;

-- ============================================================================
-- Sync controller
-- ============================================================================
rule "sync closes the open epoch by age or force"
  sy_state = SY_RUN & open_cnt > 0 & unconf_n < MAX_CLOSED
==>
begin
  close_epoch();
end;

procedure sync_flush();
begin
  closed_n := 0;
  unconf_n := 0;
  undefine closed;
  open_cnt := 0;
  open_st  := 0;
  open_bad := false;
  quiet    := false;
  sy_state := SY_WAIT_RELEASE;
end;

rule "sync takes a release"
  queue[A_SYNC].count > 0 & queue[A_SYNC].slot[0].kind = M_RELEASE
==>
begin
  assert sy_state = SY_WAIT_RELEASE "release without a flush";
  pop(A_SYNC);
  sy_state := SY_RUN;
end;

rule "sync receives an unexpected message"
  queue[A_SYNC].count > 0
  & queue[A_SYNC].slot[0].kind != M_RELEASE
==>
begin
  error "sync controller got an unexpected message";
end;

-- only the program with a load that changes class asks for an apply
rule "parameter apply requested"
  applies < MAX_APPLY & apply = AP_NONE & variant = 1
==>
begin
  applies := applies + 1;
  apply := AP_PENDING;
end;

-- The apply is accepted only once recovery and replay have ended. Holding
-- device requests from the write instead deadlocks a pending apply against
-- a checked read that recovery needs to commit.
rule "apply accepted"
  apply = AP_PENDING & rv_state = RV_IDLE
  & (!APPLY_WAITS_REPLAY | !replay)
==>
begin
  apply := AP_ACCEPTED;
end;

-- Older device reads are answered and commit before the halt, because a
-- halted primary could not commit an answered load.
rule "apply closes the open epoch and halts the primary"
  apply = AP_ACCEPTED & rv_state = RV_IDLE & sy_state = SY_RUN
  & (!APPLY_HOLDS_DEVRD | !devread_in_flight())
  & (open_cnt = 0 | unconf_n < MAX_CLOSED)
==>
begin
  if open_cnt > 0 then close_epoch(); endif;
  apply := AP_HALT;
end;

rule "apply loads the new parameters"
  apply = AP_HALT & rv_state = RV_IDLE & unconf_n = 0 & open_cnt = 0
  & (APPLY_FENCES_DEVRD -> !devread_in_flight())
  & (!owed() | (held = R_DEVLOAD & held_st = H_WAIT))
  & !merging & ck_n = 0 & chk_idx = pri_idx
  & queue[A_CKPT].count = 0
==>
begin
  region := 1;
  apply  := AP_NONE;

  -- a held load that left the device region is served as a normal load
  if held = R_DEVLOAD then
    if !is_devload(prog(variant, held_pos)) then
      assert !logged(held_pos) "device read repeated as a normal load";
      held_st := H_ANSWERED;
      pri_rsp := true;
    endif;
  endif;
end;

-- ============================================================================
-- Store FIFO and memory path
-- ============================================================================
rule "store slot reserved and answered"
  held = R_STORE & held_st = H_WAIT & sf_free() > 0 & !reserved
==>
begin
  reserved := true;
  held_st  := H_ANSWERED;
  pri_rsp  := true;
end;

-- every older instruction confirmed, the open epoch closed before the read
function older_confirmed() : boolean;
begin
  return unconf_n = 0 & open_cnt = 0;
end;

-- A read in the speculative-read window leaves at once. A checked read
-- waits for confirmation and the checker's matching request. From the
-- acceptance of an apply until its load, a new request is held here.
rule "device read issued on AR"
  held = R_DEVLOAD & held_st = H_WAIT & !replay & rv_state != RV_SAFE
  & (APPLY_FENCES_DEVRD -> (apply = AP_NONE | (apply = AP_PENDING & HOLD_FROM_ACCEPTANCE)))
  & (is_spec(prog(variant, held_pos))
     | ((held_chk | !CHECKER_GATES_DEVRD) & (older_confirmed() | !CHECKED_WAITS_CONFIRM)))
  & !device_store_pending() & log_n < LOG_DEPTH & rd_n < READS_OUT
==>
begin
  if !is_spec(prog(variant, held_pos)) then
    assert !held_bad "device read issued with a corrupted address";
    assert !dev_read[held_pos] "side-effecting device register read twice";
  endif;
  dev_read[held_pos] := true;

  log[log_n].kind     := L_DEV;
  log[log_n].idx      := held_idx;
  log[log_n].pos      := held_pos;
  log[log_n].done     := false;
  log[log_n].addr_bad := held_bad;
  log[log_n].stale    := device_behind(held_pos);
  log_n := log_n + 1;

  rd[rd_n].pos     := held_pos;
  rd[rd_n].dropped := false;
  rd[rd_n].orphan  := false;
  rd_n := rd_n + 1;
  held_st := H_ISSUED;
end;

rule "device read answered on R"
  rd_n > 0
==>
var found : boolean;
begin
  -- completes the oldest pending log entry, also after a flush, unless a
  -- replay difference discarded that entry
  found := rd[0].orphan;
  for i : 0..LOG_DEPTH-1 do
    if !found & i < log_n then
      if log[i].kind = L_DEV & !log[i].done then
        assert log[i].pos = rd[0].pos "read data logged against the wrong entry";
        log[i].done := true;
        found := true;
      endif;
    endif;
  endfor;
  assert found "device read data without a log entry";

  if !rd[0].dropped then
    assert held = R_DEVLOAD & held_st = H_ISSUED & held_pos = rd[0].pos "read data without its request";
    held_st := H_ANSWERED;
    pri_rsp := true;
  endif;

  for i : 0..READS_OUT-2 do rd[i] := rd[i+1]; endfor;
  undefine rd[READS_OUT-1];
  rd_n := rd_n - 1;
end;

-- A load that differs from the next entry ends replay, and is then issued
-- as in normal operation.
rule "device load sent to the replay log"
  held = R_DEVLOAD & held_st = H_WAIT & replay & has_room(A_RCV)
==>
var match : boolean;
begin
  match := false;
  if log[replay_ptr].kind = L_DEV then
    match := log[replay_ptr].idx = held_idx & log[replay_ptr].pos = held_pos
           & !held_bad & !log[replay_ptr].addr_bad;
  endif;
  if match then
    held_st := H_LOG_WAIT;
  else
    replay_difference();
    if !DIFF_IS_RECOVERED then held_st := H_FAULTED; endif;
  endif;
end;

rule "replay log answers the device load"
  held = R_DEVLOAD & held_st = H_LOG_WAIT & log[replay_ptr].done
==>
begin
  assert !log[replay_ptr].stale "replayed load answered with data the faulty run read";
  replay_ptr := replay_ptr + 1;
  if replay_ptr = log_n then replay := false; endif;
  held_st := H_ANSWERED;
  pri_rsp := true;
  replay_hit := true;
end;

function first_unissued() : 0..SF_DEPTH;
begin
  for i : 0..SF_DEPTH-1 do
    if i < sf_n then
      if !sf[i].issued then return i; endif;
    endif;
  endfor;
  return SF_DEPTH;
end;

function drain_ready() : boolean;
var i : 0..SF_DEPTH;
begin
  i := first_unissued();
  if i = SF_DEPTH then return false; endif;
  return sf[i].confirmed;
end;

rule "confirmed store issued on AW and W"
  drain_ready()
==>
var i : 0..SF_DEPTH;
begin
  i := first_unissued();
  assert !sf[i].bad "store of a corrupted instruction released";
  assert sf[i].pos = released "store released out of order or twice";
  released := next_store(sf[i].pos + 1);
  if sf[i].device then dev_store[sf[i].pos] := true; endif;
  sf[i].issued := true;
end;

rule "write response frees the oldest store"
  sf_n > 0 & sf[0].issued
==>
begin
  for i : 0..SF_DEPTH-2 do sf[i] := sf[i+1]; endfor;
  undefine sf[SF_DEPTH-1];
  sf_n := sf_n - 1;
end;

procedure store_fifo_flush();
var keep : 0..SF_DEPTH;
begin
  keep := 0;
  for i : 0..SF_DEPTH-1 do
    if i < sf_n then
      if sf[i].confirmed then
        assert keep = i "unconfirmed store older than a confirmed one";
        keep := keep + 1;
      endif;
    endif;
  endfor;
  for i : 0..SF_DEPTH-1 do
    if i >= keep then undefine sf[i]; endif;
  endfor;
  sf_n := keep;
  reserved := false;
  held := R_NONE;
  undefine held_st;
  undefine held_idx;
  undefine held_pos;
  undefine held_bad;
  undefine held_chk;
  for i : 0..READS_OUT-1 do
    if i < rd_n then rd[i].dropped := true; endif;
  endfor;
end;

-- ============================================================================
-- Replay log
-- ============================================================================
-- Replay is raised at the flush already, so that no device read can leave
-- on AR between the flush and the release of the cores.
procedure log_flush();
begin
  undefine boundary;
  replay_ptr := 0;
  replay := log_n > 0;
end;

-- Entries older than the restored index (a wake logged after its WFI's
-- epoch was confirmed) are freed, not replayed.
procedure log_free_older(restored : Idx);
var freed : 0..LOG_DEPTH;
begin
  freed := 0;
  for i : 0..LOG_DEPTH-1 do
    if i < log_n then
      if log[i].idx < restored then
        assert i = freed "older entry behind a younger one";
        assert log[i].done "pending entry older than the restore point";
        freed := freed + 1;
      endif;
    endif;
  endfor;
  for i : 0..LOG_DEPTH-1 do
    if i + freed < log_n then
      log[i] := log[i + freed];
    else
      undefine log[i];
    endif;
  endfor;
  log_n  := log_n - freed;
  replay := log_n > 0;
end;

-- ============================================================================
-- State checkpoint
-- ============================================================================
rule "checkpoint takes a confirm"
  queue[A_CKPT].count > 0 & queue[A_CKPT].slot[0].kind = M_CONFIRM & !merging
==>
begin
  assert ck_state = CK_RUN "confirm during a rollback";
  assert ck_n > 0 & ck[0].epoch = queue[A_CKPT].slot[0].epoch "confirm is not for the oldest delta slot";
  pop(A_CKPT);
  merging := true;
end;

rule "checkpoint merge ends"
  merging
==>
begin
  assert !ck[0].bad "corrupted epoch merged into the golden image";
  gold_idx := ck[0].end_idx;
  gold_pos := ck[0].end_pos;
  for i : 0..CKPT_SLOTS-2 do ck[i] := ck[i+1]; endfor;
  undefine ck[CKPT_SLOTS-1];
  ck_n := ck_n - 1;
  merging := false;
end;

procedure ckpt_flush();
begin
  if merging then
    for i : 1..CKPT_SLOTS-1 do undefine ck[i]; endfor;
    ck_n := 1;
  else
    undefine ck;
    ck_n := 0;
  endif;
  ck_state := CK_FLUSHED;
end;

rule "checkpoint starts the restore"
  queue[A_CKPT].count > 0 & queue[A_CKPT].slot[0].kind = M_RESTORE & !merging
==>
begin
  assert ck_state = CK_FLUSHED "restore without a flush";
  pop(A_CKPT);
  ck_state := CK_RESTORING;
end;

rule "checkpoint restore ends"
  ck_state = CK_RESTORING & has_room(A_RCV)
==>
begin
  pri_idx := gold_idx;
  pri_pos := gold_pos;
  pri_bad := false;
  pri_req := R_NONE;
  pri_rsp := false;
  pri_sleep := false;
  chk_idx := gold_idx;
  replay_hit := false;
  if REPLAY_FROM_INDEX then log_free_older(gold_idx); endif;
  ck_state := CK_RUN;
  send(A_RCV, M_RESTORE_DONE, 0, C_MISMATCH, false, false);
end;

rule "checkpoint receives an unexpected message"
  queue[A_CKPT].count > 0
  & queue[A_CKPT].slot[0].kind != M_CONFIRM & queue[A_CKPT].slot[0].kind != M_RESTORE
==>
begin
  error "checkpoint got an unexpected message";
end;

-- ============================================================================
-- Recovery manager
-- ============================================================================
rule "recovery takes a fault"
  queue[A_RCV].count > 0 & queue[A_RCV].slot[0].kind = M_FAULT
==>
var c : Cause;
begin
  c := queue[A_RCV].slot[0].cause;
  pop(A_RCV);
  if rv_state = RV_SAFE then
    -- already escalated
  elsif rv_state != RV_IDLE | c = C_REPLAY | rollbacks = BUDGET then
    assert faults >= 2 "a single fault reached safe state";
    rv_state  := RV_SAFE;
    halt_both := true;
  else
    rollbacks := rollbacks + 1;
    rv_state  := RV_HALT;
    halt_both := true;
    hold_conf := true;
    if apply = AP_HALT | apply = AP_ACCEPTED then apply := AP_PENDING; endif;
  endif;
end;

-- The flush is one pulse that every unit takes in the same cycle. Confirms
-- sent before it have been taken by then, although a merge may still run.
rule "recovery flushes and starts the restore"
  rv_state = RV_HALT & has_room(A_CKPT)
  & !queue_holds(A_CKPT, M_CONFIRM)
==>
begin
  sync_flush();
  store_fifo_flush();
  ckpt_flush();
  log_flush();
  send(A_CKPT, M_RESTORE, 0, C_MISMATCH, false, false);
  rv_state := RV_RESTORE;
end;

rule "recovery takes the end of the restore"
  queue[A_RCV].count > 0 & queue[A_RCV].slot[0].kind = M_RESTORE_DONE
  & has_room(A_SYNC)
==>
begin
  pop(A_RCV);
  if rv_state = RV_RESTORE then
    hold_conf := false;
    halt_both := false;
    send(A_SYNC, M_RELEASE, 0, C_MISMATCH, false, false);
    rv_state := RV_RECOVERY;
  else
    assert rv_state = RV_SAFE "restore end without a restore";
  endif;
end;

rule "recovery takes a confirm"
  queue[A_RCV].count > 0 & queue[A_RCV].slot[0].kind = M_CONFIRM
==>
begin
  pop(A_RCV);
  if rv_state = RV_RECOVERY then rv_state := RV_IDLE; endif;
end;

rule "recovery receives an unexpected message"
  queue[A_RCV].count > 0
  & queue[A_RCV].slot[0].kind != M_FAULT & queue[A_RCV].slot[0].kind != M_RESTORE_DONE
  & queue[A_RCV].slot[0].kind != M_CONFIRM
==>
begin
  error "recovery manager got an unexpected message";
end;

-- ============================================================================
-- Accepted end states
-- ============================================================================
rule "finished or in safe state"
  rv_state = RV_SAFE
  | (rv_state = RV_IDLE & pri_pos = PROG_LEN & pri_req = R_NONE & unconf_n = 0 & open_cnt = 0
     & sf_n = 0 & rd_n = 0 & !merging & apply != AP_HALT & sy_state = SY_RUN & !replay
     & forall a : Agent do queue[a].count = 0 end)
==>
begin
  if rv_state != RV_SAFE then
    assert released = PROG_LEN "confirmed store lost";
    assert log_n = 0 "log entry never freed";
    assert !replay "replay never finished";
  endif;
end;

-- ============================================================================
-- Invariants
-- ============================================================================
-- nothing moves in safe state, so its successors are not explored
assume "stop at safe state"
  rv_state != RV_SAFE;

-- ============================================================================
-- Reachability of the cases under test
-- ============================================================================
cover "replayed load waits for late device data"
  held = R_DEVLOAD & held_st = H_LOG_WAIT & !log[replay_ptr].done;

cover "second rollback during replay"
  replay & rv_state = RV_RESTORE & rollbacks = 2;

cover "replayed interrupt due"
  log_head_irq();

cover "apply pending during recovery"
  apply = AP_PENDING & rv_state = RV_RECOVERY;

cover "store waits for a slot"
  held = R_STORE & held_st = H_WAIT & sf_free() = 0;

cover "device load waits on an unconfirmed device store"
  held = R_DEVLOAD & held_st = H_WAIT & device_store_pending() & !sf[0].confirmed;

cover "three closed epochs"
  unconf_n = MAX_CLOSED;

cover "log full"
  log_n = LOG_DEPTH;

cover "device read dropped by a rollback"
  rd_n > 0 & rd[0].dropped;

cover "replay ended by a difference with entries discarded"
  !replay & rv_state = RV_RECOVERY & rd_n > 0 & rd[0].orphan;

cover "wake entry replayed at its WFI"
  replay & pri_sleep & log[replay_ptr].kind = L_WAKE;

cover "speculative read logged by a faulty run"
  log_n > 0 & log[0].kind = L_DEV & log[0].addr_bad;

cover "stale speculative read logged"
  log_n > 0 & log[0].kind = L_DEV & log[0].stale;

cover "device request held for an apply"
  apply = AP_ACCEPTED & held = R_DEVLOAD & held_st = H_WAIT & !replay;

cover "checked read waits for confirmation"
  held = R_DEVLOAD & held_st = H_WAIT & held_chk & !older_confirmed();

invariant "compare queue within the unconfirmed epochs"
  closed_n <= unconf_n;

invariant "checker never ahead of the primary"
  chk_idx <= pri_idx;

invariant "golden image behind the primary"
  gold_idx <= pri_idx;
