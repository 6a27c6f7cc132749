-- ============================================================================
-- bya_loadpath.m : store FIFO forwarding and drain, cycle by cycle
-- ============================================================================

-- ============================================================================
-- Sizes and switches
-- ============================================================================
const
  SF_DEPTH    : 2;
  LANES       : 2;
  MAX_STORES  : 3;
  MAX_LOADS   : 2;
  MAX_FLUSHES : 1;
  READS_OUT   : 2;

  -- Design rules under test; the shipped settings are all true.
  -- Each false setting has a counterexample in the model notes.
  PUSH_AT_COMMIT  : true;
  SEARCH_UNTIL_B  : true;
  SUPERSEDE_UNDO  : true;
  DEVLOAD_WAITS_B : true;
  ACT_IS_DEVICE   : true;
  PICK_KEEPS_FREED: true;

type
  Slot    : 0..SF_DEPTH-1;
  Count   : 0..SF_DEPTH;
  Lane    : 0..LANES-1;
  Value   : 0..MAX_STORES;
  Addr    : enum { AD_NORMAL, AD_DEVICE, AD_ACTUATOR };
  Strobe  : 1..3;
  Action  : enum { ACT_IDLE, ACT_STORE, ACT_LOAD };
  -- 0 idle, 1..9 store (address, strobe), 10..12 load (address)
  Choice  : 0..12;
  Word    : array [Lane] of Value;
  Lanes   : array [Lane] of boolean;

  Entry : record
    addr       : Addr;
    strb       : Lanes;
    data       : Value;
    confirmed  : boolean;
    issued     : boolean;
    superseded : Lanes;
  end;

  Read : record
    data    : Word;
    dropped : boolean;
  end;

  LoadState : enum { LD_IDLE, LD_HELD, LD_PICK, LD_WAIT };

var
  -- store FIFO, circular with stable slots
  head      : Slot;
  count     : Count;
  entry     : array [Slot] of Entry;
  pushed    : boolean;
  push_reg  : Entry;

  -- load pipeline
  ld_state  : LoadState;
  ld_addr   : Addr;
  ld_match  : array [Slot] of Lanes;
  ld_fwd    : Word;
  ld_fmask  : Lanes;
  ld_picked : boolean;
  ld_rdata  : Word;
  ld_rvalid : boolean;
  ld_expect : Word;

  -- AXI reads in flight and the memory behind them
  rd_n      : 0..READS_OUT;
  rd        : array [0..READS_OUT-1] of Read;
  memory    : array [Addr] of Word;

  -- ghost: memory as the program sees it in order
  arch      : array [Addr] of Word;
  stores    : 0..MAX_STORES;
  loads     : 0..MAX_LOADS;
  flushes   : 0..MAX_FLUSHES;

-- ============================================================================
-- Helpers
-- ============================================================================
function slot_of(age : Count) : Slot;
begin
  return (head + age) % SF_DEPTH;
end;

function strobe_lanes(s : Strobe) : Lanes;
var l : Lanes;
begin
  l[0] := (s = 1 | s = 3);
  l[1] := (s = 2 | s = 3);
  return l;
end;

function device_class(a : Addr) : boolean;
begin
  return a = AD_DEVICE | (ACT_IS_DEVICE & a = AD_ACTUATOR);
end;

-- an older store to any device-class address is still without its B
function device_store_pending() : boolean;
begin
  for age : 0..SF_DEPTH-1 do
    if age < count then
      if entry[slot_of(age)].addr != AD_NORMAL then return true; endif;
    endif;
  endfor;
  return false;
end;

function slot_valid(s : Slot) : boolean;
begin
  return ((s + SF_DEPTH - head) % SF_DEPTH) < count;
end;

function searchable(s : Slot) : boolean;
begin
  return SEARCH_UNTIL_B | !entry[s].issued;
end;

-- per-lane age order is decided at push time, so at most one entry matches
procedure recompute_superseded();
begin
  for a : 0..SF_DEPTH-1 do
    if a < count then
      for l : Lane do
        entry[slot_of(a)].superseded[l] := false;
        for b : 0..SF_DEPTH-1 do
          if b > a & b < count then
            if entry[slot_of(b)].addr = entry[slot_of(a)].addr & entry[slot_of(b)].strb[l] then
              entry[slot_of(a)].superseded[l] := true;
            endif;
          endif;
        endfor;
      endfor;
    endif;
  endfor;
end;

procedure push(e : Entry);
var s : Slot;
begin
  assert count < SF_DEPTH "store FIFO overflow";
  for a : 0..SF_DEPTH-1 do
    if a < count then
      if entry[slot_of(a)].addr = e.addr then
        for l : Lane do
          if e.strb[l] then entry[slot_of(a)].superseded[l] := true; endif;
        endfor;
      endif;
    endif;
  endfor;
  s := slot_of(count);
  entry[s] := e;
  count := count + 1;
end;

-- memory with every store still held in the FIFO applied in order
procedure rebuild_arch();
begin
  for a : Addr do arch[a] := memory[a]; endfor;
  for age : 0..SF_DEPTH-1 do
    if age < count then
      for l : Lane do
        if entry[slot_of(age)].strb[l] then
          arch[entry[slot_of(age)].addr][l] := entry[slot_of(age)].data;
        endif;
      endfor;
    endif;
  endfor;
end;

function oldest_unissued() : Count;
begin
  for age : 0..SF_DEPTH-1 do
    if age < count then
      if !entry[slot_of(age)].issued then return age; endif;
    endif;
  endfor;
  return SF_DEPTH;
end;

function oldest_unconfirmed() : Count;
begin
  for age : 0..SF_DEPTH-1 do
    if age < count then
      if !entry[slot_of(age)].confirmed then return age; endif;
    endif;
  endfor;
  return SF_DEPTH;
end;

function can_drain() : boolean;
var age : Count;
begin
  age := oldest_unissued();
  if age = SF_DEPTH then return false; endif;
  return entry[slot_of(age)].confirmed;
end;

function read_live() : boolean;
begin
  for i : 0..READS_OUT-1 do
    if i < rd_n then
      if !rd[i].dropped then return true; endif;
    endif;
  endfor;
  return false;
end;

procedure issue_read(a : Addr);
begin
  assert rd_n < READS_OUT "read queue overflow";
  -- the device sees its reads and writes in program order
  if a != AD_NORMAL then
    assert !device_store_pending() "device read overtakes an older device-class store";
  endif;
  rd[rd_n].data    := memory[a];
  rd[rd_n].dropped := false;
  rd_n := rd_n + 1;
end;

procedure clear_load();
begin
  ld_state  := LD_IDLE;
  undefine ld_addr;
  undefine ld_match;
  undefine ld_fwd;
  undefine ld_fmask;
  ld_picked := false;
  undefine ld_rdata;
  ld_rvalid := false;
  undefine ld_expect;
end;

function choice_action(c : Choice) : Action;
begin
  if c = 0 then return ACT_IDLE; endif;
  if c <= 9 then return ACT_STORE; endif;
  return ACT_LOAD;
end;

function choice_addr(c : Choice) : Addr;
var n : 0..2;
begin
  if c = 0 then return AD_NORMAL; endif;
  if c <= 9 then n := (c - 1) / 3; else n := c - 10; endif;
  switch n
  case 0: return AD_NORMAL;
  case 1: return AD_DEVICE;
  else    return AD_ACTUATOR;
  endswitch;
end;

function choice_strobe(c : Choice) : Strobe;
begin
  if c >= 1 & c <= 9 then return ((c - 1) % 3) + 1; endif;
  return 3;
end;

-- ============================================================================
-- Start state
-- ============================================================================
startstate "reset"
  head  := 0;
  count := 0;
  undefine entry;
  pushed := false;
  undefine push_reg;
  clear_load();
  rd_n := 0;
  undefine rd;
  for a : Addr do
    for l : Lane do
      memory[a][l] := 0;
      arch[a][l]   := 0;
    endfor;
  endfor;
  stores  := 0;
  loads   := 0;
  flushes := 0;
endstartstate;

-- ============================================================================
-- One clock cycle
-- ============================================================================
-- Every choice below is an input of this cycle. Right-hand sides read the
-- values of the cycle; the updates are the flops at its closing edge.
ruleset choice : Choice;
        bvalid : boolean; rvalid : boolean; drain : boolean;
        confirm : boolean; flush : boolean do
alias act : choice_action(choice); addr : choice_addr(choice); strobe : choice_strobe(choice) do
rule "cycle"
  (act != ACT_STORE | (stores < MAX_STORES & ld_state = LD_IDLE & !pushed
                         & count < SF_DEPTH))
  & (act != ACT_LOAD | (loads < MAX_LOADS & ld_state = LD_IDLE & !read_live()))
  & (!bvalid | (count > 0 & entry[head].issued))
  & (!rvalid | rd_n > 0)
  & (!drain | can_drain())
  & (!confirm | oldest_unconfirmed() < SF_DEPTH)
  & (!flush | (flushes < MAX_FLUSHES & act = ACT_IDLE & !confirm))
==>
var s         : Slot;
    e         : Entry;
    r         : Read;
    age       : Count;
    hits      : 0..SF_DEPTH;
    new_match : array [Slot] of Lanes;
    new_fwd   : Word;
    new_fmask : Lanes;
    deliver   : boolean;
    merged    : Word;
    keep      : boolean;
begin
  -- pick stage: youngest matching byte per lane
  if ld_state = LD_PICK then
    for l : Lane do
      hits := 0;
      new_fmask[l] := false;
      for t : Slot do
        if ld_match[t][l] & (PICK_KEEPS_FREED | slot_valid(t)) then
          hits := hits + 1;
          new_fmask[l] := true;
          new_fwd[l] := entry[t].data;
        endif;
      endfor;
      assert hits <= 1 "two entries forward the same lane";
    endfor;
  endif;

  -- compare stage of a load presented in this cycle
  if act = ACT_LOAD & !device_class(addr) then
    for t : Slot do
      for l : Lane do
        new_match[t][l] := false;
      endfor;
    endfor;
    for a : 0..SF_DEPTH-1 do
      if a < count then
        s := slot_of(a);
        if entry[s].addr = addr & searchable(s) then
          for l : Lane do
            new_match[s][l] := entry[s].strb[l] & !entry[s].superseded[l];
          endfor;
        endif;
      endif;
    endfor;
  endif;

  -- read data of this cycle
  if rvalid then
    r := rd[0];
    for i : 0..READS_OUT-2 do rd[i] := rd[i+1]; endfor;
    undefine rd[READS_OUT-1];
    rd_n := rd_n - 1;
  endif;

  -- ---------------------------------------------------------------------------
  -- Closing edge
  -- ---------------------------------------------------------------------------

  -- load pipeline
  deliver := false;
  if ld_state = LD_PICK then
    ld_fwd    := new_fwd;
    ld_fmask  := new_fmask;
    ld_picked := true;
    undefine ld_match;
    ld_state  := LD_WAIT;
  endif;
  if rvalid then
    if !r.dropped then
      assert ld_state = LD_WAIT | ld_state = LD_PICK "read data without a load";
      ld_rdata  := r.data;
      ld_rvalid := true;
    endif;
  endif;
  if ld_state = LD_WAIT & ld_picked & ld_rvalid then
    deliver := true;
  endif;

  if ld_state = LD_HELD & (!DEVLOAD_WAITS_B | !device_store_pending()) then
    issue_read(ld_addr);
    for l : Lane do ld_fmask[l] := false; endfor;
    ld_picked := true;
    ld_state  := LD_WAIT;
  endif;

  if act = ACT_LOAD then
    loads     := loads + 1;
    ld_addr   := addr;
    ld_expect := arch[addr];
    if device_class(addr) then
      ld_state := LD_HELD;
      if !DEVLOAD_WAITS_B | !device_store_pending() then
        issue_read(addr);
        for l : Lane do ld_fmask[l] := false; endfor;
        ld_picked := true;
        ld_state  := LD_WAIT;
      endif;
    else
      issue_read(addr);
      ld_match := new_match;
      ld_state := LD_PICK;
    endif;
  endif;

  if deliver then
    for l : Lane do
      if ld_fmask[l] then merged[l] := ld_fwd[l]; else merged[l] := ld_rdata[l]; endif;
    endfor;
    for l : Lane do
      assert merged[l] = ld_expect[l] "load data differs from in-order memory";
    endfor;
    clear_load();
  endif;

  -- write response: the write is performed at the latest legal time
  if bvalid then
    for l : Lane do
      if entry[head].strb[l] then
        memory[entry[head].addr][l] := entry[head].data;
      endif;
    endfor;
    -- a pick in flight still reads the freed slot, which no push can reuse
    -- while the load is outstanding
    keep := false;
    if ld_state = LD_PICK then
      for l : Lane do
        if ld_match[head][l] then keep := true; endif;
      endfor;
    endif;
    if !keep then undefine entry[head]; endif;
    head  := (head + 1) % SF_DEPTH;
    count := count - 1;
  endif;

  -- drain of the oldest confirmed store
  if drain then
    age := oldest_unissued();
    entry[slot_of(age)].issued := true;
  endif;

  if confirm then
    age := oldest_unconfirmed();
    entry[slot_of(age)].confirmed := true;
  endif;

  -- store commit
  if pushed then
    push(push_reg);
    undefine push_reg;
    pushed := false;
  endif;
  if act = ACT_STORE then
    stores := stores + 1;
    e.addr       := addr;
    e.strb       := strobe_lanes(strobe);
    e.data       := stores;
    e.confirmed  := false;
    e.issued     := false;
    for l : Lane do e.superseded[l] := false; endfor;
    for l : Lane do
      if e.strb[l] then arch[addr][l] := stores; endif;
    endfor;
    if PUSH_AT_COMMIT then
      push(e);
    else
      push_reg := e;
      pushed   := true;
    endif;
  endif;

  -- rollback
  if flush then
    flushes := flushes + 1;
    while count > 0 & !entry[slot_of(count - 1)].confirmed do
      undefine entry[slot_of(count - 1)];
      count := count - 1;
    endwhile;
    if SUPERSEDE_UNDO then recompute_superseded(); endif;
    for i : 0..READS_OUT-1 do
      if i < rd_n then rd[i].dropped := true; endif;
    endfor;
    clear_load();
    rebuild_arch();
  endif;
end;
endalias;
endruleset;

-- ============================================================================
-- Invariants
-- ============================================================================
invariant "confirmed stores older than unconfirmed ones"
  forall a : 0..SF_DEPTH-1 do
    forall b : 0..SF_DEPTH-1 do
      (a < b & b < count) -> (entry[slot_of(b)].confirmed -> entry[slot_of(a)].confirmed)
    end
  end;

invariant "issued stores older than unissued ones"
  forall a : 0..SF_DEPTH-1 do
    forall b : 0..SF_DEPTH-1 do
      (a < b & b < count) -> (entry[slot_of(b)].issued -> entry[slot_of(a)].issued)
    end
  end;

invariant "no unconfirmed store on the write channel"
  forall a : 0..SF_DEPTH-1 do
    a < count -> (entry[slot_of(a)].issued -> entry[slot_of(a)].confirmed)
  end;

cover "store at T and dependent load at T+1"
  ld_state = LD_PICK & count > 0;

cover "load forwarded over a store that drains"
  ld_state = LD_WAIT & ld_picked & count > 0 & entry[head].issued;

cover "device load held by a device store"
  ld_state = LD_HELD;

cover "rollback with a confirmed store kept"
  flushes = 1 & count > 0;
