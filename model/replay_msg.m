-- Load replay as messages: wakeup, status, close, cancel, fill and kill,
-- taken in any order the senders allow. A message that its receiver does
-- not expect in its present state is an error.

const
  NU : 5;           -- micro-ops, in program order
  NS : 2;           -- shadow slots
  NQ : 3;           -- messages in flight from the LSU
  L1 : 0;           -- load
  MU : 1;           -- multiply, source L1
  AX : 2;           -- ALU, source L1
  DL : 3;           -- load, source L1
  LY : 4;           -- load, source AX
  NONE : NU;
  BROKEN : 0;       -- 0 is the design, 1 and 2 are the variants that must fail

type
  uop_t : 0..NU-1;
  uref_t : 0..NU;
  slot_t : 0..NS-1;
  mask_t : array [slot_t] of boolean;
  stat_t : enum { ST_HIT, ST_MISS, ST_BANK };
  ent_t : enum { E_NONE, E_WAIT, E_SEL, E_LSU, E_STATUS, E_MISSED };
  msg_k : enum { M_STATUS, M_FILL };

  uop_r : record
    ent : ent_t;               -- E_SEL between select and register read
    rdy : boolean;             -- the one source, where there is one
    msk : mask_t;
    smsk : mask_t;             -- mask carried by the selected micro-op
    woke : boolean;            -- load: speculative wakeup sent
    killed : boolean;
    done : 0..1;
  end;

  reg_r : record
    rdy : boolean;
    msk : mask_t;
    avail : boolean;
  end;

  slot_r : record
    open : boolean;
    owner : uop_t;
  end;

  msg_r : record
    v : boolean;
    kind : msg_k;
    id : uop_t;
    stat : stat_t;
  end;

var
  u : array [uop_t] of uop_r;
  rg : array [uop_t] of reg_r;
  sl : array [slot_t] of slot_r;
  q : array [0..NQ-1] of msg_r;
  dptr : uref_t;
  dend : uref_t;
  kill_seen : boolean;

function is_load(i : uop_t) : boolean;
begin
  return i = L1 | i = DL | i = LY;
end;

function producer(i : uop_t) : uref_t;
begin
  if i = MU | i = AX | i = DL then return L1; end;
  if i = LY then return AX; end;
  return NONE;
end;

function none_mask() : mask_t;
var r : mask_t;
begin
  for s : slot_t do r[s] := false; end;
  return r;
end;

function empty(a : mask_t) : boolean;
begin
  for s : slot_t do
    if a[s] then return false; end;
  end;
  return true;
end;

function entry_mask(i : uop_t) : mask_t;
begin
  if producer(i) != NONE & u[i].rdy then return u[i].msk; end;
  return none_mask();
end;

function entry_ready(i : uop_t) : boolean;
begin
  return producer(i) = NONE | u[i].rdy;
end;

function slot_held(s : slot_t) : boolean;
begin
  for i : uop_t do
    if !u[i].killed then
      if u[i].ent != E_NONE & producer(i) != NONE & u[i].rdy & u[i].msk[s] then
        return true;
      end;
      if u[i].ent = E_SEL & u[i].smsk[s] then return true; end;
      if rg[i].rdy & rg[i].msk[s] then return true; end;
    end;
  end;
  return false;
end;

function queue_free() : boolean;
begin
  for n := 0 to NQ-1 do
    if !q[n].v then return true; end;
  end;
  return false;
end;

procedure post(kind : msg_k; id : uop_t; stat : stat_t);
var placed : boolean;
begin
  placed := false;
  for n := 0 to NQ-1 do
    if !placed & !q[n].v then
      q[n].v := true;
      q[n].kind := kind;
      q[n].id := id;
      q[n].stat := stat;
      placed := true;
    end;
  end;
  assert placed "LSU message queue overflow";
end;

procedure finish(i : uop_t);
begin
  assert u[i].done = 0 "micro-op completes twice";
  u[i].done := 1;
end;

-- Tag broadcast, taken by every queue source and the ready table.
procedure wake(p : uop_t; m : mask_t);
begin
  for i : uop_t do
    if producer(i) = p & u[i].ent != E_NONE & u[i].ent != E_MISSED & !u[i].killed then
      if u[i].ent = E_WAIT then
        assert !u[i].rdy "wakeup for a source already ready";
      end;
      if !u[i].rdy then
        u[i].rdy := true;
        u[i].msk := m;
      end;
    end;
  end;
  assert !rg[p].rdy "wakeup for a register already ready";
  rg[p].rdy := true;
  rg[p].msk := m;
end;

procedure close(s : slot_t);
begin
  assert sl[s].open "close of a slot that is not open";
  for i : uop_t do
    u[i].msk[s] := false;
    u[i].smsk[s] := false;
    rg[i].msk[s] := false;
  end;
  sl[s].open := false;
  sl[s].owner := 0;
end;

procedure cancel(s : slot_t);
begin
  assert sl[s].open "cancel of a slot that is not open";
  for i : uop_t do
    if u[i].ent = E_SEL & u[i].smsk[s] then
      -- killed in select or register read, back to waiting
      u[i].ent := E_WAIT;
      u[i].smsk := none_mask();
    end;
    if u[i].msk[s] then
      assert u[i].ent = E_WAIT | u[i].ent = E_SEL | u[i].killed
        "cancel reaches a micro-op past replay";
      u[i].rdy := false;
      u[i].msk := none_mask();
    end;
    if rg[i].msk[s] & BROKEN != 2 then
      rg[i].rdy := false;
      rg[i].msk := none_mask();
    end;
  end;
  sl[s].open := false;
  sl[s].owner := 0;
end;

startstate
begin
  for i : uop_t do
    u[i].ent := E_NONE;
    u[i].rdy := false;
    u[i].msk := none_mask();
    u[i].smsk := none_mask();
    u[i].woke := false;
    u[i].killed := false;
    u[i].done := 0;
    rg[i].rdy := false;
    rg[i].msk := none_mask();
    rg[i].avail := false;
  end;
  u[L1].ent := E_WAIT;
  for s : slot_t do
    sl[s].open := false;
    sl[s].owner := 0;
  end;
  for n := 0 to NQ-1 do
    q[n].v := false;
    q[n].kind := M_STATUS;
    q[n].id := 0;
    q[n].stat := ST_HIT;
  end;
  dptr := 1;
  dend := NU;
  kill_seen := false;
end;

-- DISPATCH
rule "dispatch" dptr < dend ==>
var i : uop_t;
begin
  i := dptr;
  u[i].ent := E_WAIT;
  if producer(i) != NONE then
    u[i].rdy := rg[producer(i)].rdy;
    u[i].msk := rg[producer(i)].msk;
  end;
  dptr := dptr + 1;
end;

-- SELECT, speculative on any mask
ruleset i : uop_t do
rule "select" u[i].ent = E_WAIT & entry_ready(i) & !u[i].killed ==>
begin
  u[i].ent := E_SEL;
  u[i].smsk := entry_mask(i);
  -- ALU and multiply wake their dependents from select and the delay line
  if !is_load(i) then wake(i, entry_mask(i)); end;
end;
end;

-- REGISTER READ
-- The pipeline model shows that nothing leaves RR while its mask holds a
-- slot, so that is taken here as the rule that lets it go.
ruleset i : uop_t do
rule "leave register read"
  u[i].ent = E_SEL & empty(u[i].smsk) &
  (producer(i) = NONE | is_load(producer(i)) | rg[producer(i)].avail)
==>
begin
  if producer(i) != NONE then
    assert rg[producer(i)].avail "operand from a load that missed";
  end;
  if is_load(i) then
    u[i].ent := E_LSU;
    u[i].woke := false;
  else
    u[i].ent := E_NONE;
    rg[i].avail := true;
    finish(i);
  end;
end;
end;

-- SPECULATIVE WAKEUP AND SLOT
ruleset i : uop_t; s : slot_t do
rule "load wakeup" u[i].ent = E_LSU & !u[i].woke & !sl[s].open ==>
var m : mask_t;
begin
  assert !slot_held(s) "slot reused while a mask holds it";
  sl[s].open := true;
  sl[s].owner := i;
  u[i].woke := true;
  m := none_mask();
  m[s] := true;
  wake(i, m);
end;
end;

-- LSU STATUS
ruleset i : uop_t; st : stat_t do
rule "LSU status" u[i].ent = E_LSU & u[i].woke & queue_free() ==>
begin
  post(M_STATUS, i, st);
  u[i].ent := E_STATUS;
end;
end;

-- REPLAY CONTROLLER AND FILL
ruleset n : 0..NQ-1 do
rule "take LSU message" q[n].v ==>
var i : uop_t; found : boolean; s0 : slot_t;
begin
  i := q[n].id;
  q[n].v := false;
  if q[n].kind = M_STATUS then
    found := false;
    s0 := 0;
    for s : slot_t do
      if sl[s].open & sl[s].owner = i then found := true; s0 := s; end;
    end;
    assert found & u[i].ent = E_STATUS "status for a load with no open slot";
    u[i].woke := false;
    if q[n].stat = ST_HIT then
      close(s0);
      rg[i].avail := true;
      u[i].ent := E_NONE;
      finish(i);
    elsif q[n].stat = ST_MISS then
      cancel(s0);
      u[i].ent := E_MISSED;
      post(M_FILL, i, ST_MISS);
    else
      cancel(s0);
      u[i].ent := E_WAIT;
    end;
  else
    assert u[i].ent = E_MISSED & !u[i].woke "fill for a load that did not miss";
    u[i].ent := E_NONE;
    rg[i].avail := true;
    finish(i);
    wake(i, none_mask());
  end;
end;
end;

-- KILL
-- Everything younger than kp goes at once, with its slots and the LSU's
-- messages for it.
ruleset kp : 0..DL-1 do
rule "kill" !kill_seen ==>
begin
  kill_seen := true;
  for i : uop_t do
    if i > kp then
      u[i].killed := true;
      u[i].ent := E_NONE;
      u[i].rdy := false;
      u[i].msk := none_mask();
      u[i].smsk := none_mask();
      u[i].woke := false;
      rg[i].rdy := false;
      rg[i].msk := none_mask();
      for s : slot_t do
        if sl[s].open & sl[s].owner = i then
          sl[s].open := false;
          sl[s].owner := 0;
        end;
      end;
      for n := 0 to NQ-1 do
        if q[n].v & q[n].id = i & BROKEN != 1 then
          q[n].v := false;
          q[n].kind := M_STATUS;
          q[n].id := 0;
          q[n].stat := ST_HIT;
        end;
      end;
    end;
  end;
  if kp + 1 < dend then
    dend := kp + 1;
    if dptr > dend then dptr := dend; end;
  end;
end;
end;

rule "all done"
  forall i : uop_t do u[i].killed | u[i].done = 1 end & dptr = dend
==>
begin
end;

liveness "every live micro-op completes"
  forall i : uop_t do u[i].killed | u[i].done = 1 end & dptr = dend;

cover "dependent load selected on a speculative wakeup"
  u[DL].ent = E_SEL & !empty(u[DL].smsk);
cover "both slots open" sl[0].open & sl[1].open;
cover "status and fill in flight together"
  exists n : 0..NQ-1 do q[n].v & q[n].kind = M_FILL end &
  exists n : 0..NQ-1 do q[n].v & q[n].kind = M_STATUS end;
