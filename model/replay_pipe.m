-- Load replay, cycle by cycle: select, register read, load delay line,
-- shadow slots, dispatch ready reads and kill.

const
  NU : 5;           -- micro-ops, in program order
  NS : 3;           -- shadow slots of the one load port
  L1 : 0;           -- load
  MU : 1;           -- multiply, source L1
  AX : 2;           -- ALU, source L1
  DL : 3;           -- load, source L1
  LY : 4;           -- load, source AX
  NONE : NU;
  BROKEN : 0;       -- 0 is the design, 1 to 3 are the variants that must fail

type
  uop_t : 0..NU-1;
  uref_t : 0..NU;
  slot_t : 0..NS-1;
  mask_t : array [slot_t] of boolean;
  src_t : 0..1;
  stat_t : enum { ST_HIT, ST_MISS, ST_BANK };
  ent_t : enum { E_NONE, E_WAIT, E_ISSUED };

  uop_r : record
    ent : ent_t;               -- queue entry
    rdy : array [src_t] of boolean;
    msk : array [src_t] of mask_t;
    missed : boolean;          -- entry freed, fill to come
    killed : boolean;
    done : 0..1;               -- completions
  end;

  reg_r : record
    rdy : boolean;             -- ready table read by dispatch
    msk : mask_t;
    avail : boolean;           -- data on a bus or in the file
  end;

  ld_r : record
    v : boolean;
    id : uop_t;
    msk : mask_t;
    slot : slot_t;
    stat : stat_t;
  end;

  tok_r : record
    v : boolean;
    msk : mask_t;
  end;

var
  u : array [uop_t] of uop_r;
  rg : array [uop_t] of reg_r;
  ld : array [1..5] of ld_r;   -- S+1 (RR) to S+5
  mrr : tok_r;                 -- multiply in RR
  m2 : tok_r;                  -- multiply wakeup stage, S+2
  m3 : boolean;
  m4 : boolean;                -- multiply result on the bus, S+4
  arr : tok_r;                 -- ALU in RR
  a2 : boolean;                -- ALU result on the bus, S+2
  close_q : mask_t;
  cancel_q : mask_t;
  fill_wake : array [uop_t] of boolean;
  phase : slot_t;
  dptr : uref_t;
  dend : uref_t;               -- micro-ops past a kill are never dispatched
  kill_seen : boolean;
  -- cover flags, set in the cycle the case happens
  cv_ds_cancel : boolean;
  cv_close_capture : boolean;
  cv_reuse_s6 : boolean;
  cv_mul_drop : boolean;
  cv_sel_cancel : boolean;
  cv_dep_load_drop : boolean;
  cv_bank_retry : boolean;
  cv_kill_slot : boolean;

function is_load(i : uop_t) : boolean;
begin
  return i = L1 | i = DL | i = LY;
end;

function producer(i : uop_t; k : src_t) : uref_t;
begin
  if i = MU & k = 0 then return L1; end;
  if i = AX & k = 0 then return L1; end;
  if i = DL & k = 0 then return L1; end;
  if i = LY & k = 0 then return AX; end;
  return NONE;
end;

-- true when i depends on load j, directly or through others
function depends(i : uop_t; j : uop_t) : boolean;
begin
  if j = L1 then return i = MU | i = AX | i = DL | i = LY; end;
  return false;
end;

function hits(a : mask_t; b : mask_t) : boolean;
begin
  for s : slot_t do
    if a[s] & b[s] then return true; end;
  end;
  return false;
end;

function empty(a : mask_t) : boolean;
begin
  for s : slot_t do
    if a[s] then return false; end;
  end;
  return true;
end;

function minus(a : mask_t; b : mask_t) : mask_t;
var r : mask_t;
begin
  for s : slot_t do r[s] := a[s] & !b[s]; end;
  return r;
end;

function join(a : mask_t; b : mask_t) : mask_t;
var r : mask_t;
begin
  for s : slot_t do r[s] := a[s] | b[s]; end;
  return r;
end;

function none_mask() : mask_t;
var r : mask_t;
begin
  for s : slot_t do r[s] := false; end;
  return r;
end;

function entry_mask(i : uop_t) : mask_t;
var r : mask_t;
begin
  r := none_mask();
  for k : src_t do
    if producer(i, k) != NONE & u[i].rdy[k] then r := join(r, u[i].msk[k]); end;
  end;
  return r;
end;

function entry_ready(i : uop_t) : boolean;
begin
  for k : src_t do
    if producer(i, k) != NONE & !u[i].rdy[k] then return false; end;
  end;
  return true;
end;

function killed_by(kp : uref_t; i : uop_t) : boolean;
begin
  return kp != NONE & i > kp;
end;

-- true when some mask of a live micro-op or register holds slot s
function slot_held(s : slot_t) : boolean;
begin
  for i : uop_t do
    if !u[i].killed then
      if u[i].ent != E_NONE then
        for k : src_t do
          if producer(i, k) != NONE & u[i].rdy[k] & u[i].msk[k][s] then return true; end;
        end;
      end;
      if rg[i].rdy & rg[i].msk[s] then return true; end;
    end;
  end;
  for n := 1 to 2 do
    if ld[n].v & ld[n].msk[s] then return true; end;
  end;
  if mrr.v & mrr.msk[s] then return true; end;
  if m2.v & m2.msk[s] then return true; end;
  if arr.v & arr.msk[s] then return true; end;
  return false;
end;

procedure finish(i : uop_t);
begin
  assert u[i].done = 0 "micro-op completes twice";
  u[i].done := 1;
end;

startstate
begin
  for i : uop_t do
    u[i].ent := E_NONE;
    for k : src_t do
      u[i].rdy[k] := false;
      u[i].msk[k] := none_mask();
    end;
    u[i].missed := false;
    u[i].killed := false;
    u[i].done := 0;
    rg[i].rdy := false;
    rg[i].msk := none_mask();
    rg[i].avail := false;
    fill_wake[i] := false;
  end;
  u[L1].ent := E_WAIT;
  dptr := 1;
  dend := NU;
  for n := 1 to 5 do
    ld[n].v := false;
    ld[n].id := 0;
    ld[n].msk := none_mask();
    ld[n].slot := 0;
    ld[n].stat := ST_HIT;
  end;
  mrr.v := false; mrr.msk := none_mask();
  m2.v := false; m2.msk := none_mask();
  arr.v := false; arr.msk := none_mask();
  m3 := false;
  m4 := false;
  a2 := false;
  close_q := none_mask();
  cancel_q := none_mask();
  phase := 0;
  kill_seen := false;
  cv_ds_cancel := false;
  cv_close_capture := false;
  cv_reuse_s6 := false;
  cv_mul_drop := false;
  cv_sel_cancel := false;
  cv_dep_load_drop := false;
  cv_bank_retry := false;
  cv_kill_slot := false;
end;

ruleset dsp : boolean; st : stat_t; fl : uref_t; kp : uref_t do
rule "cycle"
  (!dsp | dptr < dend) &
  (st = ST_HIT | (ld[4].v & !killed_by(kp, ld[4].id))) &
  (fl = NONE | u[fl].missed) &
  (kp = NONE | (!kill_seen & kp < DL))
==>
var
  cl : mask_t;
  ca : mask_t;
  close_d : mask_t;
  cancel_d : mask_t;
  wk : array [uop_t] of boolean;
  wm : array [uop_t] of mask_t;
  raw_close : array [uop_t] of boolean;
  sel_ld : uref_t;
  sel_mu : boolean;
  sel_ax : boolean;
  sel_msk : mask_t;
  ld_n : array [1..5] of ld_r;
  mrr_n : tok_r;
  m2_n : tok_r;
  arr_n : tok_r;
  a2_n : boolean;
  pass : boolean;
  p : uref_t;
  i : uop_t;
  em : mask_t;
  rg_old : array [uop_t] of reg_r;
begin
  cl := close_q;
  ca := cancel_q;
  close_d := none_mask();
  cancel_d := none_mask();
  cv_ds_cancel := false;
  cv_close_capture := false;
  cv_reuse_s6 := false;
  cv_mul_drop := false;
  cv_sel_cancel := false;
  cv_dep_load_drop := false;
  cv_bank_retry := false;
  cv_kill_slot := false;
  if kp != NONE then kill_seen := true; end;

  -- RESULTS ON THE BUSES THIS CYCLE
  if ld[5].v & ld[5].stat = ST_HIT then rg[ld[5].id].avail := true; end;
  if m4 & !killed_by(kp, MU) then rg[MU].avail := true; end;
  if a2 & !killed_by(kp, AX) then rg[AX].avail := true; end;
  if fl != NONE then rg[fl].avail := true; end;

  -- WAKEUPS THIS CYCLE
  for j : uop_t do
    wk[j] := false;
    wm[j] := none_mask();
    raw_close[j] := false;
  end;
  if ld[3].v then
    -- the slot opens now
    assert !slot_held(ld[3].slot) "slot reused while a mask holds it";
    if !killed_by(kp, ld[3].id) & !hits(ld[3].msk, ca) then
      i := ld[3].id;
      wk[i] := true;
      raw_close[i] := hits(ld[3].msk, cl);
      wm[i] := (BROKEN = 3) ? ld[3].msk : minus(ld[3].msk, cl);
      wm[i][ld[3].slot] := true;
    end;
  end;
  if m2.v & !killed_by(kp, MU) & !hits(m2.msk, ca) then
    wk[MU] := true;
    raw_close[MU] := hits(m2.msk, cl);
    wm[MU] := (BROKEN = 3) ? m2.msk : minus(m2.msk, cl);
  end;
  for j : uop_t do
    if fill_wake[j] then
      if !killed_by(kp, j) then
        wk[j] := true;
        wm[j] := none_mask();
      end;
      fill_wake[j] := false;
    end;
  end;

  -- SELECT
  sel_ld := NONE;
  for j : uop_t do
    if sel_ld = NONE & is_load(j) & u[j].ent = E_WAIT & entry_ready(j) &
       !killed_by(kp, j) & !hits(entry_mask(j), ca) then
      sel_ld := j;
    end;
  end;
  sel_mu := u[MU].ent = E_WAIT & entry_ready(MU) & !killed_by(kp, MU) &
            !hits(entry_mask(MU), ca);
  sel_ax := u[AX].ent = E_WAIT & entry_ready(AX) & !killed_by(kp, AX) &
            !hits(entry_mask(AX), ca);
  if u[LY].ent = E_WAIT & entry_ready(LY) & !killed_by(kp, LY) &
     hits(entry_mask(LY), ca) then
    cv_sel_cancel := true;
  end;
  -- The ALU wakes its dependents in its own select cycle.
  if sel_ax then
    wk[AX] := true;
    raw_close[AX] := hits(entry_mask(AX), cl);
    wm[AX] := (BROKEN = 3) ? entry_mask(AX) : minus(entry_mask(AX), cl);
  end;

  -- REGISTER READ
  -- A micro-op that leaves RR must find its operands and carry no live slot.
  mrr_n.v := false; mrr_n.msk := none_mask();
  m2_n.v := false; m2_n.msk := none_mask();
  arr_n.v := false; arr_n.msk := none_mask();
  a2_n := false;
  for n := 1 to 5 do
    ld_n[n].v := false;
    ld_n[n].id := 0;
    ld_n[n].msk := none_mask();
    ld_n[n].slot := 0;
    ld_n[n].stat := ST_HIT;
  end;

  if ld[1].v & !killed_by(kp, ld[1].id) then
    i := ld[1].id;
    if hits(ld[1].msk, ca) then
      assert u[i].ent = E_ISSUED "cancelled load has no entry to return to";
      if i = DL then cv_dep_load_drop := true; end;
    else
      for k : src_t do
        p := producer(i, k);
        if p != NONE then assert rg[p].avail "load reads a missing operand"; end;
      end;
      assert empty(minus(ld[1].msk, cl)) "load leaves RR speculative";
      ld_n[2] := ld[1];
      ld_n[2].msk := none_mask();
    end;
  end;
  if mrr.v & !killed_by(kp, MU) then
    if hits(mrr.msk, ca) then
      assert u[MU].ent = E_ISSUED "cancelled multiply has no entry";
      cv_mul_drop := true;
      if BROKEN = 2 then
        m2_n.v := true;
        m2_n.msk := none_mask();
      end;
    else
      assert rg[L1].avail "multiply reads a missing operand";
      assert empty(minus(mrr.msk, cl)) "multiply leaves RR speculative";
      finish(MU);
      m2_n.v := true;
      m2_n.msk := minus(mrr.msk, cl);
    end;
  end;
  if arr.v & !killed_by(kp, AX) then
    if hits(arr.msk, ca) then
      assert u[AX].ent = E_ISSUED "cancelled ALU op has no entry";
    else
      assert rg[L1].avail "ALU op reads a missing operand";
      assert empty(minus(arr.msk, cl)) "ALU op leaves RR speculative";
      finish(AX);
      a2_n := true;
    end;
  end;

  -- LOAD DELAY LINE AND SLOTS
  if ld[2].v & !killed_by(kp, ld[2].id) & !hits(ld[2].msk, ca) then
    ld_n[3] := ld[2];
    ld_n[3].msk := minus(ld[2].msk, cl);
    ld_n[3].slot := phase;
    if cl[phase] then cv_reuse_s6 := true; end;
  end;
  if ld[3].v & !killed_by(kp, ld[3].id) & !hits(ld[3].msk, ca) then
    ld_n[4] := ld[3];
    ld_n[4].msk := none_mask();
  end;
  if ld[4].v then
    if killed_by(kp, ld[4].id) then
      cv_kill_slot := true;
    else
      ld_n[5] := ld[4];
      ld_n[5].stat := st;
      if st = ST_HIT then
        close_d[ld[4].slot] := true;
      else
        cancel_d[ld[4].slot] := true;
      end;
    end;
  end;
  if ld[5].v then
    -- status acted on at S+5, whatever the kill of this cycle
    i := ld[5].id;
    assert u[i].ent = E_ISSUED | u[i].killed "status for a load with no entry";
    if !killed_by(kp, i) then
      em := minus(entry_mask(i), cl);
      if ld[5].stat = ST_HIT then
        assert empty(em) "entry freed with a live slot";
        u[i].ent := E_NONE;
        finish(i);
      elsif ld[5].stat = ST_MISS then
        assert empty(em) "entry freed with a live slot";
        u[i].ent := E_NONE;
        u[i].missed := true;
      else
        u[i].ent := E_WAIT;
        cv_bank_retry := true;
      end;
    end;
  end;
  if sel_ld != NONE then
    ld_n[1].v := true;
    ld_n[1].id := sel_ld;
    ld_n[1].msk := minus(entry_mask(sel_ld), cl);
  end;

  -- MULTIPLY AND ALU PIPES
  m4 := m3 & !killed_by(kp, MU);
  m3 := m2.v & !killed_by(kp, MU);
  if sel_mu then
    mrr_n.v := true;
    mrr_n.msk := minus(entry_mask(MU), cl);
  end;
  if sel_ax then
    arr_n.v := true;
    arr_n.msk := minus(entry_mask(AX), cl);
  end;

  -- FILL
  if fl != NONE then
    u[fl].missed := false;
    finish(fl);
    fill_wake[fl] := true;
  end;

  -- QUEUE ENTRIES
  for j : uop_t do
    if u[j].ent != E_NONE then
      if hits(entry_mask(j), ca) then
        u[j].ent := E_WAIT;
        assert depends(j, ld[5].id) "replay outside the cancelled chain";
      end;
      for k : src_t do
        if hits(u[j].msk[k], ca) then
          u[j].rdy[k] := false;
          u[j].msk[k] := none_mask();
        else
          u[j].msk[k] := minus(u[j].msk[k], cl);
        end;
        p := producer(j, k);
        if p != NONE then
          if wk[p] then
            assert !u[j].rdy[k] "wakeup for a source already ready";
            u[j].rdy[k] := true;
            u[j].msk[k] := wm[p];
            if raw_close[p] then cv_close_capture := true; end;
          end;
        end;
      end;
    end;
  end;
  if sel_ld != NONE then u[sel_ld].ent := E_ISSUED; end;
  if sel_mu then u[MU].ent := E_ISSUED; end;
  if sel_ax then u[AX].ent := E_ISSUED; end;

  -- Non-loads leave the queue once no slot can reach them.
  for j : uop_t do
    if !is_load(j) & u[j].ent = E_ISSUED then
      if !(j = MU & sel_mu) & !(j = AX & sel_ax) & !hits(entry_mask(j), ca) &
         empty(minus(entry_mask(j), cl)) then
        u[j].ent := E_NONE;
      end;
    end;
  end;

  -- READY TABLE
  if dsp then
    for k : src_t do
      p := producer(dptr, k);
      if p != NONE then
        if rg[p].rdy & hits(rg[p].msk, ca) then cv_ds_cancel := true; end;
        if rg[p].rdy & hits(rg[p].msk, cl) then cv_close_capture := true; end;
      end;
    end;
  end;
  rg_old := rg;
  for j : uop_t do
    if hits(rg[j].msk, ca) then
      rg[j].rdy := false;
      rg[j].msk := none_mask();
    elsif BROKEN != 3 then
      rg[j].msk := minus(rg[j].msk, cl);
    end;
    if wk[j] then
      if raw_close[j] then cv_close_capture := true; end;
      assert !rg[j].rdy "wakeup for a register already ready";
      rg[j].rdy := true;
      rg[j].msk := wm[j];
    end;
  end;

  -- DISPATCH
  -- Ready reads see this cycle's close, cancel and wakeups.
  if dsp then
    i := dptr;
    if !killed_by(kp, i) then
      u[i].ent := E_WAIT;
      for k : src_t do
        p := producer(i, k);
        u[i].rdy[k] := false;
        u[i].msk[k] := none_mask();
        if p != NONE then
          if BROKEN = 1 then
            -- variant: the ready read misses this cycle's cancel
            if rg_old[p].rdy | wk[p] then
              u[i].rdy[k] := true;
              u[i].msk[k] := wk[p] ? wm[p] : minus(rg_old[p].msk, cl);
            end;
          elsif rg[p].rdy then
            u[i].rdy[k] := true;
            u[i].msk[k] := rg[p].msk;
          end;
        end;
      end;
    end;
    dptr := dptr + 1;
  end;

  -- KILL
  for j : uop_t do
    if killed_by(kp, j) then
      u[j].killed := true;
      u[j].ent := E_NONE;
      u[j].missed := false;
      fill_wake[j] := false;
      for k : src_t do
        u[j].rdy[k] := false;
        u[j].msk[k] := none_mask();
      end;
      rg[j].rdy := false;
      rg[j].msk := none_mask();
    end;
  end;
  if kp != NONE & kp + 1 < dend then
    dend := kp + 1;
    if dptr > dend then dptr := dend; end;
  end;

  -- REGISTERS
  ld := ld_n;
  mrr := mrr_n;
  m2 := m2_n;
  arr := arr_n;
  a2 := a2_n;
  close_q := close_d;
  cancel_q := cancel_d;
  phase := (phase = NS - 1) ? 0 : phase + 1;
end;
end;

-- PROPERTIES
invariant "a missed load holds no entry"
  forall i : uop_t do !u[i].missed | u[i].ent = E_NONE end;

liveness "every live micro-op completes"
  forall i : uop_t do u[i].killed | u[i].done = 1 end & dptr = dend;

cover "consumer in DS in the cancel cycle" cv_ds_cancel;
cover "hit close against a same-cycle capture" cv_close_capture;
cover "slot reused at S+6" cv_reuse_s6;
cover "multiply killed by a cancel, its wakeup dropped" cv_mul_drop;
cover "select of a dependent's dependent in the cancel cycle" cv_sel_cancel;
cover "dependent load dropped before its slot opens" cv_dep_load_drop;
cover "bank conflict back to ready" cv_bank_retry;
cover "kill drops an open slot" cv_kill_slot;
