-- Maintenance slot of one channel with two CS, shared by the power manager, commit, training, MNT and probes.

const
  BUDGET: 3;           -- firmware and SoC requests between two quiet points
  DRAIN_YIELD: true;   -- false keeps a draining commit's hold through a sleep entry
  BLOCK_ELIG: true;    -- false lets a requester of a blocked CS win the slot
  CLOSE_DROP: true;    -- false leaves a waiting probe to the tracker's withdrawal alone
  GATE_WAIT: true;     -- false holds the channel without waiting for started write chunks
  FIRST_STOP: true;    -- false lets a first W beat through while the commit stops new chunks
  GATE_READS: true;    -- false holds reads as soon as new write chunks are stopped
  FAIL_LANDED: true;   -- false ends a failed ratio switch before its VALID clear has landed
  AR_OWED: true;       -- false closes AR on pm_close also while a write is owed W data

type
  Cs: 0..1;

  Phase: enum { PH_RUN, PH_DRAIN, PH_ENTER, PH_SLEEP, PH_EXIT };
  PmState: enum { ST_AWAKE, ST_UNKNOWN, ST_ENTER, ST_SLEEP, ST_WAKE_OP, ST_WAKE_TIME,
                  ST_APPLY, ST_VF_WAIT, ST_VF_RUN };
  Why: enum { WHY_EXIT, WHY_ENABLE, WHY_MNT, WHY_CHECK };
  Device: enum { DEV_AWAKE, DEV_ASLEEP, DEV_WAKING };

  -- one read at a time, accepted, held at the decoder, queued or on the PHY
  Traffic: enum { TF_NONE, TF_HELD, TF_QUEUED, TF_RUN };

  -- one write chunk at a time: AW taken, data started, data complete, queued, on the PHY
  Write: enum { WR_NONE, WR_AW, WR_DATA, WR_DONE, WR_QUEUED, WR_RUN };

  SlotState: enum { MA_IDLE, MA_OFFER, MA_RUN };
  Owner: enum { OWN_PM, OWN_TR, OWN_MT, OWN_DT };
  PortState: enum { PORT_IDLE, PORT_ISSUE, PORT_WAIT };
  OpKind: enum { OP_REG, OP_SLEEP, OP_WAKE, OP_PAT };  -- OP_SLEEP writes a sleep template

  CmState: enum { CM_IDLE, CM_WAIT, CM_GATE, CM_DRAIN, CM_WAKE, CM_SEND, CM_APPLY, CM_SWITCH,
                  CM_CHECK };
  Job: enum { JB_IDLE, JB_TRAIN, JB_VERIFY, JB_SWITCH };
  ReadState: enum { RD_NONE, RD_WANT, RD_SLOT };

var
  budget: 0..BUDGET;

  -- SOC HANDSHAKE
  req: boolean;              -- pwr_req after the synchronizer
  soc_drop: boolean;         -- the SoC dropped req and waits for pwr_ack to fall

  -- POWER MANAGER
  phase: Phase;
  pst: array [Cs] of PmState;
  why: array [Cs] of Why;
  pp: PortState;             -- op port of the channel
  pp_cs: Cs;

  -- DEVICES AND CONFIGURATION
  dev: array [Cs] of Device;
  en: array [Cs] of boolean;
  valid: array [Cs] of boolean;      -- live codes VALID
  valid_clr: array [Cs] of boolean;  -- a failed switch's VALID clear on its way
  fw_asleep: array [Cs] of boolean;  -- firmware sent a sleep template through MNT

  -- TRAFFIC
  tf: Traffic;
  tf_cs: Cs;
  wr: Write;
  wr_cs: Cs;
  wr_wait: boolean;          -- the master sends the rest of the chunk only after R data
  wr_early: boolean;         -- the chunk's data started before the present gate rose

  -- SLOT
  ma: SlotState;
  ma_own: Owner;
  ma_cs: Cs;
  ma_kind: OpKind;

  -- REGISTER BLOCK MAINTENANCE PORT AND MNT
  mp: PortState;
  mp_cm: boolean;            -- the op belongs to the commit
  mp_cs: Cs;
  mp_kind: OpKind;
  mn_wait: boolean;          -- written, not yet issued
  mn_cs: Cs;
  mn_kind: OpKind;

  -- COMMIT
  cm: CmState;
  cm_cs: Cs;
  cm_new_en: boolean;
  cm_send: boolean;
  cm_switch: boolean;
  cm_enable: boolean;

  -- TRAINING ENGINE
  pend: array [Cs] of boolean;
  job: Job;
  job_cs: Cs;
  rd: ReadState;

  -- TRACKER
  dt: ReadState;
  dt_cs: Cs;
  allow: boolean;            -- the probe allowance covers a probe's bound

-- DERIVED SIGNALS

function pm_close(): boolean;
begin
  return phase != PH_RUN;
end;

function pm_ack(): boolean;
begin
  return phase = PH_SLEEP | phase = PH_EXIT;
end;

function pm_hold(): boolean;
begin
  return phase = PH_ENTER | phase = PH_SLEEP | phase = PH_EXIT;
end;

function pm_block(c: Cs): boolean;
begin
  return pst[c] = ST_ENTER | pst[c] = ST_SLEEP | pst[c] = ST_WAKE_OP | pst[c] = ST_WAKE_TIME;
end;

function quiet(c: Cs): boolean;
begin
  return pst[c] = ST_AWAKE | pst[c] = ST_UNKNOWN;
end;

function ps_asleep(c: Cs): boolean;
begin
  return pst[c] = ST_UNKNOWN | pst[c] = ST_SLEEP;
end;

function ps_waking(c: Cs): boolean;
begin
  return pst[c] = ST_WAKE_OP | pst[c] = ST_WAKE_TIME | pst[c] = ST_APPLY
         | pst[c] = ST_VF_WAIT | pst[c] = ST_VF_RUN;
end;

function entering(): boolean;
begin
  return exists c: Cs do pst[c] = ST_ENTER end;
end;

function rg_hold(): boolean;
begin
  return cm = CM_DRAIN | cm = CM_WAKE | cm = CM_SEND | cm = CM_APPLY
         | cm = CM_SWITCH | cm = CM_CHECK;
end;

function rg_wr_hold(): boolean;
begin
  return cm != CM_IDLE & cm != CM_WAIT;
end;

function rd_hold(): boolean;
begin
  return rg_hold() | (!GATE_READS & cm = CM_GATE);
end;

-- sp_wr_open
function wr_open(): boolean;
begin
  return wr = WR_DATA | wr = WR_DONE;
end;

-- AR stays open during a close while a write is owed W data
function w_owed(): boolean;
begin
  return wr = WR_AW | wr = WR_DATA;
end;

function usable(c: Cs): boolean;
begin
  return en[c] & valid[c];
end;

function commit_on(c: Cs): boolean;
begin
  return cm != CM_IDLE & cm_cs = c;
end;

function tr_busy(c: Cs): boolean;
begin
  return pend[c] | pst[c] = ST_VF_RUN | (cm = CM_SWITCH & cm_cs = c)
         | (job != JB_IDLE & job_cs = c);
end;

function tr_hold(): boolean;
begin
  return job != JB_IDLE;
end;

function tr_block(c: Cs): boolean;
begin
  return cm = CM_SWITCH & cm_cs = c;
end;

function mn_busy(): boolean;
begin
  return mn_wait | (mp != PORT_IDLE & !mp_cm);
end;

function mt_idle(): boolean;
begin
  return mp = PORT_IDLE & !mn_wait;
end;

function mt_flight(): boolean;
begin
  return mp = PORT_WAIT & mp_kind = OP_WAKE;
end;

function burst_running(): boolean;
begin
  return tf = TF_RUN | wr = WR_RUN;
end;

function ch_idle(): boolean;
begin
  return ma != MA_RUN & tf != TF_QUEUED & tf != TF_RUN & wr != WR_QUEUED & wr != WR_RUN;
end;

function ports_idle(): boolean;
begin
  return tf = TF_NONE & wr = WR_NONE;
end;

function all_idle(): boolean;
begin
  return ports_idle() & ch_idle() & !mt_flight() & !rg_hold()
         & forall c: Cs do !tr_busy(c) & quiet(c) end;
end;

function pend_ready(c: Cs): boolean;
begin
  return pend[c] & (!en[c] | (!pm_block(c) & !pm_hold()));
end;

-- A requester whose CS is blocked keeps its request up and waits.
function held(c: Cs): boolean;
begin
  return BLOCK_ELIG & pm_block(c);
end;

function tr_elig(): boolean;
begin
  return job != JB_IDLE & rd = RD_WANT & !held(job_cs);
end;

function mt_elig(): boolean;
begin
  return mp = PORT_ISSUE & !held(mp_cs);
end;

-- A probe asks for the slot only while the allowance covers it, and the arbiter lets go of
-- it in the cycle pm_close rises, ahead of the tracker.
function dt_asks(): boolean;
begin
  return dt = RD_WANT & job = JB_IDLE & allow & !(CLOSE_DROP & pm_close());
end;

function dt_elig(): boolean;
begin
  return dt_asks() & !held(dt_cs);
end;

function owner_asks(): boolean;
begin
  switch ma_own
  case OWN_PM: return pp = PORT_ISSUE;
  case OWN_TR: return job != JB_IDLE & rd = RD_WANT;
  case OWN_MT: return mp = PORT_ISSUE;
  else return dt_asks();
  end;
end;

function offer_shown(): boolean;
begin
  return ma = MA_OFFER & owner_asks();
end;

function commit_apply_ok(): boolean;
begin
  if DRAIN_YIELD then
    return !tr_busy(cm_cs) & !pm_ack() & !entering();
  else
    return !tr_busy(cm_cs) & !pm_close() & !pm_ack();
  end;
end;

function need_check(): boolean;
begin
  return cm_enable & !cm_switch & valid[cm_cs];
end;

function burst_may_start(c: Cs): boolean;
begin
  return ma != MA_RUN & !offer_shown() & !burst_running()
         & !pm_hold() & !tr_hold() & !pm_block(c) & !tr_block(c);
end;

-- An op other than the power manager's own must find its device awake, and its CS not blocked
-- past the entry op's request.
procedure check_op(c: Cs; kind: OpKind; own: Owner);
begin
  if own = OWN_PM then
    if kind = OP_SLEEP & dev[c] != DEV_AWAKE then
      error "sleep template to a device that is not awake";
    end;
  else
    if pst[c] = ST_SLEEP | pst[c] = ST_WAKE_OP | pst[c] = ST_WAKE_TIME then
      error "op to a CS blocked by the power manager";
    end;
    if kind != OP_WAKE & dev[c] != DEV_AWAKE then
      error "op to a sleeping or waking device";
    end;
  end;
end;

-- A read at its enqueue and a write chunk at its first beat pass only on EN and VALID. Codes
-- of a failed switch must have lost VALID by then.
procedure check_codes(c: Cs);
begin
  if valid_clr[c] then
    error "traffic passes its VALID check on codes of a failed ratio switch";
  end;
end;

-- R data, or a read answered with SLVERR, lets a waiting master go on with its W data
procedure r_data();
begin
  if wr = WR_DATA then wr_wait := false; end;
end;

-- COMMIT STEPS

procedure commit_end();
begin
  cm := CM_IDLE;
  undefine cm_cs;
  undefine cm_new_en;
  undefine cm_send;
  undefine cm_switch;
  undefine cm_enable;
end;

procedure commit_after_wake();
begin
  if cm_send then cm := CM_SEND; else cm := CM_APPLY; end;
end;

-- POWER MANAGER STEPS

procedure cs_awake(c: Cs);
begin
  pst[c] := ST_AWAKE;
  undefine why[c];
end;

-- wake_done to a commit waiting for the wake of its enable
procedure wake_done(c: Cs);
begin
  if cm = CM_WAKE & cm_cs = c then
    commit_after_wake();
  elsif cm = CM_CHECK & cm_cs = c then
    commit_end();
  else
    error "wake_done with no commit waiting for it";
  end;
end;

-- op end from the slot to the power manager's port
procedure pm_op_done();
var c: Cs;
begin
  if pp != PORT_WAIT then
    error "power-manager op end with no op taken";
  end;
  c := pp_cs;
  pp := PORT_IDLE;
  undefine pp_cs;
  if pst[c] = ST_ENTER then
    dev[c] := DEV_ASLEEP;
    pst[c] := ST_SLEEP;
  elsif pst[c] = ST_WAKE_OP then
    if dev[c] = DEV_ASLEEP then dev[c] := DEV_WAKING; end;
    pst[c] := ST_WAKE_TIME;
  else
    error "power-manager op end in a state that sent no op";
  end;
end;

procedure mt_op_done();
var c: Cs;
begin
  if mp != PORT_WAIT then
    error "MNT op end with no op taken";
  end;
  c := mp_cs;
  if mp_cm then
    if cm != CM_SEND | cm_cs != c then
      error "template sent with no commit waiting for it";
    end;
    cm := CM_APPLY;
  else
    if mp_kind = OP_SLEEP then
      dev[c] := DEV_ASLEEP;
    elsif mp_kind = OP_WAKE then
      if dev[c] = DEV_ASLEEP then dev[c] := DEV_WAKING; end;
      if pst[c] = ST_AWAKE | pst[c] = ST_UNKNOWN
         | (pst[c] = ST_WAKE_TIME & why[c] = WHY_MNT) then
        pst[c] := ST_WAKE_TIME;
        why[c] := WHY_MNT;
      else
        error "MNT wake pulse ends in a power state that does not expect it";
      end;
    end;
  end;
  mp := PORT_IDLE;
  undefine mp_cm;
  undefine mp_cs;
  undefine mp_kind;
end;

-- The tracker withdraws a waiting probe of a CS that is disabled. The RTL does so a cycle
-- later, long before firmware can reach the disabled CS through MNT.
procedure drop_probe(c: Cs);
begin
  if dt = RD_WANT & dt_cs = c & !en[c] then
    dt := RD_NONE;
    undefine dt_cs;
  end;
end;

procedure job_end();
begin
  job := JB_IDLE;
  undefine job_cs;
  rd := RD_NONE;
end;

-- RULES: SOC

rule "SoC raises pwr_req"
  budget > 0 & !req & !soc_drop & phase = PH_RUN
==>
begin
  budget := budget - 1;
  req := true;
end;

rule "SoC drops pwr_req"
  req & phase != PH_RUN & phase != PH_EXIT
==>
begin
  req := false;
  soc_drop := true;
end;

rule "SoC raises pwr_req again before pwr_ack falls"
  budget > 0 & !req & soc_drop & phase = PH_EXIT
==>
begin
  budget := budget - 1;
  req := true;
  soc_drop := false;
end;

rule "SoC sees pwr_ack fall"
  soc_drop & phase = PH_RUN
==>
begin
  soc_drop := false;
end;

-- RULES: POWER MANAGER PHASES

rule "entry drain starts"
  phase = PH_RUN & req
==>
begin
  phase := PH_DRAIN;
end;

rule "entry ops start"
  phase = PH_DRAIN & all_idle()
==>
begin
  phase := PH_ENTER;
  for c: Cs do
    if en[c] & pst[c] = ST_AWAKE then
      pst[c] := ST_ENTER;
    end;
  end;
end;

rule "entry ends"
  phase = PH_ENTER & !entering()
==>
begin
  phase := PH_SLEEP;
end;

rule "exit starts"
  phase = PH_SLEEP & !req
==>
begin
  phase := PH_EXIT;
  for c: Cs do
    if pst[c] = ST_SLEEP then
      pst[c] := ST_WAKE_OP;
      why[c] := WHY_EXIT;
    end;
  end;
end;

rule "exit ends"
  phase = PH_EXIT & forall c: Cs do quiet(c) end
==>
begin
  if req then phase := PH_DRAIN; else phase := PH_RUN; end;
end;

-- RULES: POWER MANAGER PER CS

rule "power manager issues an op"
  pp = PORT_IDLE & exists c: Cs do pst[c] = ST_ENTER | pst[c] = ST_WAKE_OP end
==>
begin
  if pst[0] = ST_ENTER | pst[0] = ST_WAKE_OP then pp_cs := 0; else pp_cs := 1; end;
  pp := PORT_ISSUE;
end;

ruleset c: Cs do
  rule "device wake time ends"
    dev[c] = DEV_WAKING
  ==>
  begin
    dev[c] := DEV_AWAKE;
  end;

  -- The committed WAKE_TIME covers the device's own wake time.
  rule "wake timer ends"
    pst[c] = ST_WAKE_TIME & dev[c] != DEV_WAKING
  ==>
  begin
    if why[c] = WHY_EXIT | why[c] = WHY_CHECK then
      pst[c] := ST_APPLY;
    elsif why[c] = WHY_ENABLE then
      cs_awake(c);
      wake_done(c);
    else
      cs_awake(c);
    end;
  end;

  -- The apply wait ends on the tracker's answer or the 64-cycle limit.
  rule "offset applied"
    pst[c] = ST_APPLY
  ==>
  begin
    if en[c] | why[c] = WHY_CHECK then
      pst[c] := ST_VF_WAIT;
    else
      cs_awake(c);
    end;
  end;

  rule "verify turn granted"
    pst[c] = ST_VF_WAIT
    & !exists o: Cs do pst[o] = ST_VF_RUN end
    & (c = 0 | pst[0] != ST_VF_WAIT)
  ==>
  begin
    pst[c] := ST_VF_RUN;
  end;

  rule "enable wake taken"
    (cm = CM_WAKE | cm = CM_CHECK) & cm_cs = c & phase = PH_RUN & pst[c] = ST_UNKNOWN
  ==>
  begin
    pst[c] := ST_WAKE_OP;
    if cm = CM_CHECK then why[c] := WHY_CHECK; else why[c] := WHY_ENABLE; end;
  end;

  rule "enable of an awake CS answered"
    cm = CM_WAKE & cm_cs = c & pst[c] = ST_AWAKE
  ==>
  begin
    wake_done(c);
  end;

  rule "enable check taken"
    cm = CM_CHECK & cm_cs = c & phase = PH_RUN & pst[c] = ST_AWAKE
  ==>
  begin
    pst[c] := ST_APPLY;
    why[c] := WHY_CHECK;
  end;
end;

-- RULES: SLOT

rule "slot offered"
  ma = MA_IDLE & (pp = PORT_ISSUE | tr_elig() | mt_elig() | dt_elig())
==>
begin
  ma := MA_OFFER;
  if pp = PORT_ISSUE then
    ma_own := OWN_PM;
    ma_cs := pp_cs;
    if pst[pp_cs] = ST_ENTER then ma_kind := OP_SLEEP; else ma_kind := OP_WAKE; end;
  elsif tr_elig() then
    ma_own := OWN_TR;
    ma_cs := job_cs;
    ma_kind := OP_PAT;
  elsif mt_elig() then
    ma_own := OWN_MT;
    ma_cs := mp_cs;
    ma_kind := mp_kind;
  else
    ma_own := OWN_DT;
    ma_cs := dt_cs;
    ma_kind := OP_PAT;
  end;
end;

-- The scheduler takes the offer between bursts. The RTL withdraws an offer one cycle after its
-- CS is blocked, so a take may still follow the block here.
rule "slot op taken"
  ma = MA_OFFER & owner_asks() & !burst_running()
==>
begin
  check_op(ma_cs, ma_kind, ma_own);
  if ma_own = OWN_DT then
    if !allow then error "probe taken without the allowance"; end;
    if pm_close() then error "probe taken after pm_close"; end;
    allow := false;
  end;
  ma := MA_RUN;
  switch ma_own
  case OWN_PM: pp := PORT_WAIT;
  case OWN_TR: rd := RD_SLOT;
  case OWN_MT: mp := PORT_WAIT;
  else dt := RD_SLOT;
  end;
end;

rule "slot offer withdrawn"
  ma = MA_OFFER & (!owner_asks() | (ma_own != OWN_PM & held(ma_cs)))
==>
begin
  ma := MA_IDLE;
  undefine ma_own;
  undefine ma_cs;
  undefine ma_kind;
end;

rule "slot op ends"
  ma = MA_RUN
==>
begin
  switch ma_own
  case OWN_PM:
    pm_op_done();
  case OWN_TR:
    if rd != RD_SLOT then error "training result with no read taken"; end;
    rd := RD_NONE;
  case OWN_MT:
    mt_op_done();
  else
    if dt != RD_SLOT then error "probe result with no probe taken"; end;
    dt := RD_NONE;
    undefine dt_cs;
  end;
  ma := MA_IDLE;
  undefine ma_own;
  undefine ma_cs;
  undefine ma_kind;
end;

-- RULES: READS

ruleset c: Cs do
  rule "port accepts a read"
    tf = TF_NONE & en[c] & (!pm_close() | (AR_OWED & w_owed())) & !(commit_on(c) & !cm_new_en)
  ==>
  begin
    tf := TF_HELD;
    tf_cs := c;
  end;
end;

-- A read of a CS that is no longer usable is answered with SLVERR and reaches no queue
rule "decoder takes the read"
  tf = TF_HELD & !rd_hold()
==>
begin
  if usable(tf_cs) then
    check_codes(tf_cs);
    tf := TF_QUEUED;
  else
    r_data();
    tf := TF_NONE;
    undefine tf_cs;
  end;
end;

rule "scheduler starts a read burst"
  tf = TF_QUEUED & burst_may_start(tf_cs)
==>
begin
  if dev[tf_cs] != DEV_AWAKE then
    error "burst to a sleeping or waking device";
  end;
  tf := TF_RUN;
end;

rule "read burst completes"
  tf = TF_RUN
==>
begin
  r_data();
  tf := TF_NONE;
  undefine tf_cs;
end;

-- RULES: WRITES

-- Writes go to CS 0 only, and each costs one request of the budget
rule "port accepts a write"
  budget > 0 & wr = WR_NONE & en[0] & !pm_close() & !(commit_on(0) & !cm_new_en)
==>
begin
  budget := budget - 1;
  wr := WR_AW;
  wr_cs := 0;
end;

-- The master may keep the rest of the chunk until it has seen R data. A chunk of a CS that is
-- no longer usable is dropped with SLVERR and never counts as started.
ruleset hold_data: boolean do
  rule "first W beat taken"
    wr = WR_AW & !(FIRST_STOP & rg_wr_hold())
  ==>
  begin
    if usable(wr_cs) then
      check_codes(wr_cs);
      wr := WR_DATA;
      wr_wait := hold_data;
    else
      wr := WR_NONE;
      undefine wr_cs;
    end;
  end;
end;

rule "rest of the chunk's data taken"
  wr = WR_DATA & !wr_wait
==>
begin
  wr := WR_DONE;
end;

rule "decoder takes the write chunk"
  wr = WR_DONE & !rg_hold()
==>
begin
  if rg_wr_hold() & !wr_early then
    error "a chunk started after the gate enters its queue before the commit ends";
  end;
  wr := WR_QUEUED;
  wr_early := false;
end;

rule "scheduler starts a write burst"
  wr = WR_QUEUED & burst_may_start(wr_cs)
==>
begin
  if dev[wr_cs] != DEV_AWAKE then
    error "burst to a sleeping or waking device";
  end;
  wr := WR_RUN;
end;

rule "write burst completes"
  wr = WR_RUN
==>
begin
  wr := WR_NONE;
  undefine wr_cs;
end;

-- RULES: TRACKER PROBES

ruleset c: Cs do
  rule "tracker raises a probe"
    dt = RD_NONE & en[c] & pst[c] = ST_AWAKE & !pm_close()
  ==>
  begin
    dt := RD_WANT;
    dt_cs := c;
  end;
end;

rule "tracker drops its probe"
  dt = RD_WANT & (pm_close() | pm_block(dt_cs))
==>
begin
  dt := RD_NONE;
  undefine dt_cs;
end;

-- The allowance gains in every cycle and a taken probe spends it, so it covers the next probe
-- at some later time. Only whether it covers a probe matters here.
rule "allowance covers a probe"
  !allow
==>
begin
  allow := true;
end;

-- RULES: MNT

-- Firmware sends a register template only to a device it knows awake, and enables a CS it put
-- to sleep through MNT only after an MNT wake.
ruleset c: Cs; kind: OpKind do
  rule "firmware writes MNT"
    budget > 0 & kind != OP_PAT & !mn_busy() & !en[c] & !commit_on(c)
    & (kind = OP_WAKE
       | (!fw_asleep[c] & (pst[c] = ST_AWAKE | (pst[c] = ST_WAKE_TIME & why[c] = WHY_MNT))))
  ==>
  begin
    budget := budget - 1;
    mn_wait := true;
    mn_cs := c;
    mn_kind := kind;
    fw_asleep[c] := (kind = OP_SLEEP);
  end;
end;

rule "register block issues the commit's template"
  mp = PORT_IDLE & cm = CM_SEND
==>
begin
  mp := PORT_ISSUE;
  mp_cm := true;
  mp_cs := cm_cs;
  mp_kind := OP_REG;
end;

rule "register block issues an MNT op"
  mp = PORT_IDLE & cm != CM_SEND & mn_wait
==>
begin
  mp := PORT_ISSUE;
  mp_cm := false;
  mp_cs := mn_cs;
  mp_kind := mn_kind;
  mn_wait := false;
  undefine mn_cs;
  undefine mn_kind;
end;

-- RULES: COMMIT

ruleset c: Cs; new_en: boolean; send: boolean; ratio: boolean do
  rule "firmware writes COMMIT"
    budget > 0 & cm = CM_IDLE
    & (new_en | !ratio)
    & (new_en | !en[c] | ((tf = TF_NONE | tf_cs != c) & (wr = WR_NONE | wr_cs != c)))
    & !(new_en & !en[c] & fw_asleep[c])
    & (!send | new_en | (!fw_asleep[c] & pst[c] = ST_AWAKE))
  ==>
  begin
    budget := budget - 1;
    cm := CM_WAIT;
    cm_cs := c;
    cm_new_en := new_en;
    cm_send := send;
    cm_switch := ratio;
    cm_enable := new_en & !en[c];
  end;
end;

rule "commit stops new write chunks"
  cm = CM_WAIT & !tr_busy(cm_cs) & !pm_close() & !pm_ack()
  & (!cm_switch | (pst[cm_cs] != ST_ENTER & !ps_waking(cm_cs)))
==>
begin
  cm := CM_GATE;
  wr_early := wr_open();  -- the gate must let this chunk through
end;

-- Reads go on meanwhile, since the master may send the rest of a chunk only after R data
rule "commit holds the channel"
  cm = CM_GATE & !pm_close() & (!GATE_WAIT | !wr_open())
==>
begin
  cm := CM_DRAIN;
end;

rule "gated commit lets go for a sleep cycle"
  cm = CM_GATE & pm_close()
==>
begin
  cm := CM_WAIT;
end;

rule "draining commit lets go for a sleep cycle"
  DRAIN_YIELD & cm = CM_DRAIN & pm_close()
==>
begin
  cm := CM_WAIT;
end;

rule "commit drained"
  cm = CM_DRAIN & !(DRAIN_YIELD & pm_close()) & ch_idle() & mt_idle()
==>
begin
  if cm_enable & ps_asleep(cm_cs) then
    cm := CM_WAKE;
  else
    commit_after_wake();
  end;
end;

rule "commit lets go of a wake not started"
  DRAIN_YIELD & cm = CM_WAKE & pm_close() & ps_asleep(cm_cs)
==>
begin
  cm := CM_WAIT;
end;

rule "commit applies"
  cm = CM_APPLY & ch_idle() & commit_apply_ok()
==>
begin
  if wr_open() then
    error "a chunk whose data started before the gate is still outside the queue at the apply";
  end;
  en[cm_cs] := cm_new_en;
  drop_probe(cm_cs);
  if cm_switch then
    cm := CM_SWITCH;
  elsif need_check() then
    cm := CM_CHECK;
  else
    commit_end();
  end;
end;

rule "enable check skipped in a sleep cycle"
  cm = CM_CHECK & pm_close() & pst[cm_cs] = ST_AWAKE
==>
begin
  commit_end();
end;

-- RULES: TRAINING ENGINE

ruleset c: Cs do
  rule "firmware starts a training"
    budget > 0 & !pend[c]
  ==>
  begin
    budget := budget - 1;
    pend[c] := true;
  end;
end;

rule "training engine picks a job"
  job = JB_IDLE
  & ((exists c: Cs do pst[c] = ST_VF_RUN end) | cm = CM_SWITCH
     | (exists c: Cs do pend_ready(c) end))
==>
begin
  rd := RD_NONE;
  if exists c: Cs do pst[c] = ST_VF_RUN end then
    job := JB_VERIFY;
    if pst[0] = ST_VF_RUN then job_cs := 0; else job_cs := 1; end;
  elsif cm = CM_SWITCH then
    job := JB_SWITCH;
    job_cs := cm_cs;
  else
    job := JB_TRAIN;
    if pend_ready(0) then job_cs := 0; else job_cs := 1; end;
    pend[job_cs] := false;
  end;
end;

-- A training of a disabled CS ends at once with NOT_READY. A failed verify goes on with a
-- training, which only adds reads here.
rule "training engine asks for a read"
  job != JB_IDLE & rd = RD_NONE & !(job = JB_TRAIN & !en[job_cs])
==>
begin
  rd := RD_WANT;
end;

-- A switch of CS 0 may fail, which leaves its live codes without VALID. A training of an enabled
-- CS passes and sets VALID, and the one behind a failed verify only adds reads.
ruleset pass: boolean do
  rule "training engine ends its job"
    job != JB_IDLE & rd = RD_NONE & (pass | (job = JB_SWITCH & job_cs = 0))
  ==>
  begin
    switch job
    case JB_TRAIN:
      if en[job_cs] then valid[job_cs] := true; end;
    case JB_VERIFY:
      if pst[job_cs] != ST_VF_RUN then
        error "verify done with no verify requested";
      end;
      if why[job_cs] = WHY_CHECK then
        cs_awake(job_cs);
        wake_done(job_cs);
      else
        cs_awake(job_cs);
      end;
    case JB_SWITCH:
      if cm != CM_SWITCH | cm_cs != job_cs then
        error "switch done with no switch requested";
      end;
      if pass then
        valid[job_cs] := true;
      elsif FAIL_LANDED then
        valid[job_cs] := false;
      else
        valid_clr[job_cs] := true;
      end;
      commit_end();
    end;
    job_end();
  end;
end;

ruleset c: Cs do
  rule "VALID clear of a failed switch lands"
    valid_clr[c]
  ==>
  begin
    valid[c] := false;
    valid_clr[c] := false;
  end;
end;

-- RULES: QUIET POINT

rule "quiet point"
  budget < BUDGET & cm = CM_IDLE & phase = PH_RUN & !req & !soc_drop & wr = WR_NONE
  & job = JB_IDLE & !pend[0] & !pend[1] & ma = MA_IDLE & pp = PORT_IDLE
  & mp = PORT_IDLE & !mn_wait & (forall c: Cs do quiet(c) end)
==>
begin
  budget := BUDGET;
end;

-- START AND PROPERTIES

startstate
begin
  budget := BUDGET;
  req := false;
  soc_drop := false;
  phase := PH_RUN;
  for c: Cs do
    pst[c] := ST_UNKNOWN;
    undefine why[c];
    en[c] := false;
    valid[c] := true;
    valid_clr[c] := false;
    fw_asleep[c] := false;
    pend[c] := false;
    dev[c] := DEV_ASLEEP;
  end;
  tf := TF_NONE;
  undefine tf_cs;
  wr := WR_NONE;
  undefine wr_cs;
  wr_wait := false;
  wr_early := false;
  pp := PORT_IDLE;
  undefine pp_cs;
  ma := MA_IDLE;
  undefine ma_own;
  undefine ma_cs;
  undefine ma_kind;
  mp := PORT_IDLE;
  undefine mp_cm;
  undefine mp_cs;
  undefine mp_kind;
  mn_wait := false;
  undefine mn_cs;
  undefine mn_kind;
  commit_end();
  job_end();
  dt := RD_NONE;
  undefine dt_cs;
  allow := false;
end;

invariant "one op on the PHY at a time"
  !(ma = MA_RUN & burst_running());

invariant "traffic only to an enabled CS"
  (tf != TF_NONE -> en[tf_cs]) & (wr != WR_NONE -> en[wr_cs]);

invariant "no transaction outstanding while pwr_ack is high"
  pm_ack() -> ports_idle();

invariant "no commit holds the channel while a CS enters sleep"
  entering() -> !rg_hold();

invariant "training and verify read only an enabled CS"
  (job != JB_IDLE & rd != RD_NONE) -> en[job_cs];

invariant "MNT ops reach only a disabled CS"
  (mp != PORT_IDLE & !mp_cm) -> !en[mp_cs];

liveness "every commit finishes"
  cm = CM_IDLE;

liveness "every sleep cycle finishes"
  phase = PH_RUN;

-- COLLISIONS THE RUN MUST REACH

cover "a draining commit meets pwr_req"
  cm = CM_DRAIN & pm_close();

cover "a commit waits out a sleep cycle"
  cm = CM_WAIT & pm_ack();

cover "a commit past its drain meets the entry drain"
  phase = PH_DRAIN & (cm = CM_SEND | cm = CM_APPLY | cm = CM_SWITCH | cm = CM_CHECK);

cover "a ratio switch runs in the entry drain"
  phase = PH_DRAIN & job = JB_SWITCH & rd != RD_NONE;

cover "traffic waits behind a commit in the entry drain"
  phase = PH_DRAIN & tf = TF_HELD & rg_hold();

cover "an enable wake runs in the entry drain"
  phase = PH_DRAIN & cm = CM_WAKE & pm_block(cm_cs);

cover "an enable verify runs in the entry drain"
  phase = PH_DRAIN & cm = CM_CHECK & pst[cm_cs] = ST_VF_RUN;

cover "an enable check is skipped"
  cm = CM_CHECK & pm_close() & pst[cm_cs] = ST_AWAKE;

cover "a training reads while a commit holds the channel"
  job = JB_TRAIN & rd = RD_SLOT & rg_hold();

cover "an MNT op waits behind a power-manager op"
  ma = MA_RUN & ma_own = OWN_PM & mp = PORT_ISSUE;

cover "a probe offer meets a block"
  ma = MA_OFFER & ma_own = OWN_DT & pm_block(ma_cs);

cover "a training waits for a wake"
  exists c: Cs do pend[c] & en[c] & pm_block(c) end;

cover "an MNT wake time runs in a sleep cycle"
  pm_ack() & exists c: Cs do pst[c] = ST_WAKE_TIME & why[c] = WHY_MNT end;

cover "both CS wait for their verify after a wake"
  exists c: Cs do pst[c] = ST_VF_RUN & pst[1 - c] = ST_VF_WAIT end;

cover "pwr_req falls before pwr_ack rises"
  soc_drop & (phase = PH_DRAIN | phase = PH_ENTER);

cover "pwr_req rises again before pwr_ack falls"
  req & phase = PH_EXIT;

cover "a started chunk keeps the gate open"
  cm = CM_GATE & wr = WR_DONE;

cover "a started chunk waits for R data behind the gate"
  cm = CM_GATE & wr = WR_DATA & wr_wait & tf = TF_RUN;

cover "a chunk waits for its first beat behind the commit"
  rg_hold() & wr = WR_AW;

cover "a gated commit meets pwr_req with a chunk started"
  cm = CM_GATE & pm_close() & wr_open();

cover "a master waits for R data in the entry drain"
  phase = PH_DRAIN & wr = WR_DATA & wr_wait & tf != TF_NONE;

cover "a chunk waits behind a failed ratio switch"
  wr = WR_AW & cm = CM_IDLE & en[wr_cs] & !valid[wr_cs];
