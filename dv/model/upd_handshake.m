-- ============================================================================
-- upd_handshake.m : PHY-update handshake and refresh-gap model
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
-- Latencies are cut to the smallest values at which a late acknowledge, a
-- window drain, a refresh gap and a retrain can overlap.
const
  ACK_LAT         : 2;                      -- ACK_LATENCY
  RESP_TO         : 3;                      -- response timeout
  DEADLINE        : 4;                      -- window deadline
  HOLD            : 1;                      -- request held after the swap
  BACKOFF         : 2;
  TRFC            : 6;
  RD_BUSY         : 2;                      -- RD and RDTR, DQ and EDC lane
  WR_BUSY         : 1;                      -- WR, DQ lane
  WCRC_BUSY       : 3;                      -- WR, EDC lane until the CRC is compared
  BUSY_MAX        : 3;
  RT_MAX          : 4;                      -- longest retrain
  RT_LIMIT        : 2;                      -- retrains without recovery
  CLEAR_WIN       : 2;                      -- alarm-free window that clears the count
  CODES           : 2;
  RT_BOUND        : DEADLINE + HOLD + 2 * ACK_LAT + 1;
  REQ_MAX         : RESP_TO + TRFC + BUSY_MAX + RT_MAX + TRFC + 2;
  CNT_MAX         : 8;
  MC_BREAKS_RULE5 : true;                   -- controller may issue RD or WR inside a window

-- ----------------------------------------------------------------------------
-- Rules under test
-- ----------------------------------------------------------------------------
-- Every switch is true in the shipped model. Setting one false removes its
-- rule, and the model then ends in the counterexample that the update
-- protocol specification lists for it.
  QUIET_WITHDRAW    : true;  -- quiet interval after a withdrawal
  QUIET_EVERY_FALL  : true;  -- quiet interval after every falling request
  TAIL_IGNORED      : true;  -- release tail of a grant is not flagged
  VERIFY_FIRST      : true;  -- no tracking request while a verify is due
  SWAP_BYPASS       : true;  -- swap also sees the command of its own clock
  RETRAIN_DRAINS    : true;  -- retrain waits for idle lanes
  RETRAIN_WAITS_RFC : true;  -- request held for tRFC after a slice REF

-- ----------------------------------------------------------------------------
-- Types
-- ----------------------------------------------------------------------------
type
  Lane   : 0..1;             -- 0 DQ lane, 1 EDC lane of its byte group
  Code   : 0..CODES-1;
  Count  : 0..CNT_MAX;
  Hist   : 1..ACK_LAT;
  Pick   : 0..3;

  UState : enum {U_INIT, U_IDLE, U_REQ, U_WIN, U_HOLD, U_RT_WAIT, U_RT,
                 U_RT_END, U_QUIET, U_BACKOFF};
  UType  : enum {T_TRACK, T_RETRAIN};
  After  : enum {A_NONE, A_BACKOFF};
  Cmd    : enum {C_NOP, C_RD, C_WR, C_REF};
  Event  : enum {E_NONE, E_ALARM, E_CLEAR, E_WRITE0, E_WRITE1, E_INIT_REF,
                 E_INIT_DONE};
  GState : enum {G_OFF, G_DRAIN, G_ENGINE, G_IDLE};
  Intent : enum {I_VERIFY, I_PROBE};

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------
var
  -- update controller
  us        : UState;
  utype     : UType;
  cnt       : Count;
  after     : After;
  quiet_req : Count;
  tail      : boolean;        -- ack still high from a grant
  rt_need   : boolean;
  rt_count  : 0..RT_LIMIT;
  esc_stop  : boolean;
  clear_cnt : 0..CLEAR_WIN;
  alarm     : boolean;

  -- settings store
  live      : array [Lane] of Code;
  shadow    : array [Lane] of Code;
  prev      : array [Lane] of Code;
  vpend     : boolean;
  vchg      : array [Lane] of boolean;

  -- bus, lanes and refresh
  busy      : array [Lane] of 0..BUSY_MAX;
  rfc       : 0..TRFC;        -- tRFC left after any REF
  mc_rfc    : 0..TRFC;        -- tRFC left after a controller REF
  gs        : GState;
  intent    : Intent;
  ecnt      : 0..RD_BUSY;

  -- controller
  ack_prev  : boolean;
  req_hist  : array [Hist] of boolean;
  mc_broke  : boolean;

  -- observers
  g_pre     : array [Lane] of Code;
  g_rt_age  : 0..RT_BOUND;
  g_age     : 0..REQ_MAX;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
function req_high(s: UState): boolean;
begin
  return s = U_REQ | s = U_WIN | s = U_HOLD | s = U_RT_WAIT | s = U_RT |
         s = U_RT_END;
end;

function granted(s: UState): boolean;
begin
  return s = U_WIN | s = U_HOLD | s = U_RT_WAIT | s = U_RT | s = U_RT_END;
end;

function lanes_idle(): boolean;
begin
  for l: Lane do
    if busy[l] != 0 then return false; endif;
  end;
  return true;
end;

function track_need(): boolean;
begin
  for l: Lane do
    if shadow[l] != live[l] then return true; endif;
  end;
  return false;
end;

-- Controller side of the handshake. An acknowledge is high only while the
-- request was high in one of the last ACK_LAT clocks, and falls only after
-- the request was low in one of them.
function ack_legal(a: boolean): boolean;
var hi: boolean; lo: boolean;
begin
  hi := false;
  lo := false;
  for k: Hist do
    if req_hist[k] then hi := true; else lo := true; endif;
  end;
  if a & !hi then return false; endif;
  if ack_prev & !a & !lo then return false; endif;
  return true;
end;

procedure go_idle();
begin
  us := U_IDLE;
  undefine utype;
  undefine cnt;
  undefine after;
  undefine quiet_req;
  undefine g_age;
end;

procedure raise_req(t: UType);
begin
  us := U_REQ;
  utype := t;
  cnt := 0;
  undefine after;
  undefine quiet_req;
  g_age := 0;
  if t = T_RETRAIN then undefine g_rt_age; endif;
end;

-- Next request, or idle
procedure decide();
begin
  if rt_need then
    raise_req(T_RETRAIN);
  elsif track_need() & mc_rfc = 0 & !(VERIFY_FIRST & vpend) then
    raise_req(T_TRACK);
  else
    go_idle();
  endif;
end;

-- Request falls, quiet interval follows
procedure fall(a: After; from_grant: boolean);
begin
  us := U_QUIET;
  after := a;
  cnt := 0;
  undefine g_age;
  if from_grant & !QUIET_EVERY_FALL & a = A_NONE then
    go_idle();
  elsif !from_grant & !QUIET_WITHDRAW then
    quiet_req := 1;
  else
    quiet_req := ACK_LAT;
  endif;
end;

-- ----------------------------------------------------------------------------
-- One clock
-- ----------------------------------------------------------------------------
procedure clock(ack: boolean; cmd: Cmd; ev: Event; pick: Pick);
var
  req_now   : boolean;
  was_grant : boolean;
  old_us    : UState;
  old_live  : array [Lane] of Code;
  nbusy     : array [Lane] of 0..BUSY_MAX;
  eng_issue : boolean;
  load      : boolean;
  slice_ref : boolean;
  flag_ack  : boolean;
  swap_ok   : boolean;
  old_gs    : GState;
begin
  req_now := req_high(us);
  was_grant := granted(us);
  old_us := us;
  old_live := live;
  old_gs := gs;
  eng_issue := false;
  load := false;
  slice_ref := false;

  -- One owner of the command bus
  if cmd != C_NOP & rfc != 0 then
    error "controller command inside tRFC of a slice REF";
  endif;
  if cmd != C_NOP & ack then
    mc_broke := true;
  endif;

  -- Acknowledge while the request is low
  flag_ack := ack & !req_now & !(TAIL_IGNORED & tail & ack_prev);
  if flag_ack & tail & ack_prev then
    error "release of a granted window flagged as a stray acknowledge";
  endif;
  if !ack then
    tail := false;
  endif;

  -- Refresh gap engines
  if mc_rfc != 0 then
    switch gs
    case G_DRAIN:
      if mc_rfc < RD_BUSY + 1 then
        error "gap engine cannot finish inside the refresh gap";
      elsif intent = I_PROBE & (req_now | rt_need) then
        gs := G_IDLE;
      elsif lanes_idle() then
        eng_issue := true;
        gs := G_ENGINE;
        ecnt := RD_BUSY;
      endif;
    case G_ENGINE:
      ecnt := ecnt - 1;
      if ecnt = 0 then
        if intent = I_VERIFY then
          for l: Lane do
            if vchg[l] & (pick / (l + 1)) % 2 = 1 then
              live[l] := prev[l];
              shadow[l] := prev[l];
              if live[l] != g_pre[l] then
                error "rollback did not restore the code before the swap";
              endif;
            endif;
          end;
          vpend := false;
          undefine vchg;
          undefine g_pre;
        endif;
        gs := G_IDLE;
        undefine ecnt;
        undefine intent;
      endif;
    else
    endswitch;
  endif;

  -- Update controller
  switch us
  case U_INIT:
    if ev = E_INIT_REF then
      slice_ref := true;
    elsif ev = E_INIT_DONE then
      go_idle();
    endif;

  case U_IDLE:
    decide();

  case U_REQ:
    if ack then
      if utype = T_TRACK then
        us := U_WIN;
        cnt := 0;
        mc_broke := false;
      else
        us := U_RT_WAIT;
        rt_need := false;
        undefine cnt;
      endif;
    elsif cnt + 1 = RESP_TO then
      fall(A_BACKOFF, false);
    elsif utype = T_TRACK & rt_need then
      fall(A_NONE, false);
    else
      cnt := cnt + 1;
    endif;

  case U_WIN:
    if !ack then
      error "acknowledge fell inside the update window";
    endif;
    swap_ok := lanes_idle() & (!SWAP_BYPASS | (cmd = C_NOP & !eng_issue));
    if swap_ok then
      if !vpend & track_need() then
        vpend := true;
        for l: Lane do
          g_pre[l] := live[l];
          vchg[l] := live[l] != shadow[l];
        end;
      elsif vpend then
        for l: Lane do
          vchg[l] := vchg[l] | live[l] != shadow[l];
        end;
      endif;
      prev := live;
      live := shadow;
      us := U_HOLD;
      cnt := 0;
    elsif cnt + 1 = DEADLINE then
      if !mc_broke then
        error "window deadline reached with a legal controller";
      endif;
      fall(A_BACKOFF, true);
    else
      cnt := cnt + 1;
    endif;

  case U_HOLD:
    if !ack then
      error "acknowledge fell before the request";
    endif;
    if cnt + 1 = HOLD then
      fall(A_NONE, true);
    else
      cnt := cnt + 1;
    endif;

  case U_RT_WAIT:
    if !ack then
      error "acknowledge fell before the retrain started";
    endif;
    if old_gs != G_DRAIN & old_gs != G_ENGINE &
       (!RETRAIN_DRAINS | lanes_idle()) then
      us := U_RT;
      cnt := 0;
    endif;

  case U_RT:
    if !ack then
      error "acknowledge fell inside a retrain";
    endif;
    if !lanes_idle() then
      error "retrain engine started while a burst is in flight";
    endif;
    if pick % 2 = 1 then
      slice_ref := true;
    endif;
    if pick >= 2 | cnt + 1 = RT_MAX then
      load := true;
      us := U_RT_END;
      undefine cnt;
    else
      cnt := cnt + 1;
    endif;

  case U_RT_END:
    if !ack then
      error "acknowledge fell before the retrain request";
    endif;
    if !RETRAIN_WAITS_RFC | rfc = 0 then
      fall(A_NONE, true);
      alarm := false;
    endif;

  case U_QUIET:
    if ack then
      cnt := 0;
    elsif cnt + 1 >= quiet_req then
      if after = A_BACKOFF & !(rt_need & utype = T_TRACK) then
        us := U_BACKOFF;
        cnt := 0;
        undefine after;
        undefine quiet_req;
      else
        decide();
      endif;
    else
      cnt := cnt + 1;
    endif;

  case U_BACKOFF:
    if (rt_need & utype = T_TRACK) | cnt + 1 = BACKOFF then
      decide();
    else
      cnt := cnt + 1;
    endif;
  endswitch;

  if !was_grant & granted(us) then
    tail := true;
  endif;

  -- Training load
  if load then
    for l: Lane do
      live[l] := 0;
      shadow[l] := 0;
      prev[l] := 0;
    end;
    vpend := false;
    undefine vchg;
    undefine g_pre;
    if rt_count < RT_LIMIT then
      rt_count := rt_count + 1;
    endif;
    clear_cnt := 0;
  endif;

  -- Register and tracker shadow writes
  if ev = E_WRITE0 then
    shadow[0] := CODES - 1 - shadow[0];
  elsif ev = E_WRITE1 then
    shadow[1] := CODES - 1 - shadow[1];
  endif;

  -- Monitor alarm and escalation
  if ev = E_ALARM then
    alarm := true;
    if us = U_RT_WAIT | us = U_RT | us = U_RT_END then
    elsif rt_need then
    elsif esc_stop then
    elsif rt_count = RT_LIMIT then
      esc_stop := true;
    else
      rt_need := true;
      g_rt_age := 0;
    endif;
  elsif ev = E_CLEAR then
    alarm := false;
  endif;
  if rt_count != 0 | esc_stop then
    if alarm then
      clear_cnt := 0;
    elsif clear_cnt + 1 = CLEAR_WIN then
      rt_count := 0;
      esc_stop := false;
      undefine clear_cnt;
    else
      clear_cnt := clear_cnt + 1;
    endif;
  endif;

  -- Retrain request bound
  if !isundefined(g_rt_age) then
    if g_rt_age = RT_BOUND then
      error "retrain request later than its bound after the alarm";
    endif;
    g_rt_age := g_rt_age + 1;
  endif;

  -- Request lifetime
  if req_now & req_high(us) then
    if g_age = REQ_MAX then
      error "request held past its bound";
    endif;
    g_age := g_age + 1;
  endif;

  -- Lanes
  for l: Lane do
    if busy[l] = 0 then
      nbusy[l] := 0;
    else
      nbusy[l] := busy[l] - 1;
    endif;
  end;
  if cmd = C_RD | eng_issue then
    for l: Lane do
      if nbusy[l] < RD_BUSY then nbusy[l] := RD_BUSY; endif;
    end;
  elsif cmd = C_WR then
    if nbusy[0] < WR_BUSY then nbusy[0] := WR_BUSY; endif;
    if nbusy[1] < WCRC_BUSY then nbusy[1] := WCRC_BUSY; endif;
  endif;
  for l: Lane do
    if live[l] != old_live[l] & nbusy[l] != 0 then
      error "live setting changed while a burst of its lane is in flight";
    endif;
  end;
  busy := nbusy;

  -- Refresh
  if rfc != 0 then rfc := rfc - 1; endif;
  if mc_rfc != 0 then
    mc_rfc := mc_rfc - 1;
    if mc_rfc = 0 then
      if gs = G_ENGINE then
        error "engine burst still in flight when the refresh gap ends";
      endif;
      gs := G_OFF;
      undefine intent;
      undefine ecnt;
    endif;
  endif;
  if slice_ref then
    if rfc != 0 then
      error "slice REF inside tRFC";
    endif;
    rfc := TRFC - 1;
  endif;
  if cmd = C_REF then
    rfc := TRFC - 1;
    mc_rfc := TRFC - 1;
    gs := G_DRAIN;
    if vpend then
      intent := I_VERIFY;
    elsif req_now | rt_need then
      gs := G_IDLE;
    else
      intent := I_PROBE;
    endif;
  endif;

  -- Controller history
  for k: Hist do
    if k = ACK_LAT then
    else
      req_hist[ACK_LAT + 1 - k] := req_hist[ACK_LAT - k];
    endif;
  end;
  req_hist[1] := req_now;
  ack_prev := ack;
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------
startstate
begin
  us := U_INIT;
  undefine utype;
  undefine cnt;
  undefine after;
  undefine quiet_req;
  tail := false;
  rt_need := false;
  rt_count := 0;
  esc_stop := false;
  undefine clear_cnt;
  alarm := false;
  for l: Lane do
    live[l] := 0;
    shadow[l] := 0;
    prev[l] := 0;
    busy[l] := 0;
  end;
  vpend := false;
  undefine vchg;
  rfc := 0;
  mc_rfc := 0;
  gs := G_OFF;
  undefine intent;
  undefine ecnt;
  ack_prev := false;
  for k: Hist do
    req_hist[k] := false;
  end;
  mc_broke := false;
  undefine g_pre;
  undefine g_rt_age;
  undefine g_age;
end;

-- ----------------------------------------------------------------------------
-- Clock rule
-- ----------------------------------------------------------------------------
ruleset ack: boolean; cmd: Cmd; ev: Event; pick: Pick do
  rule "clock"
    ack_legal(ack) &

    -- controller commands
    (cmd = C_NOP |
      (us != U_INIT & mc_rfc = 0 &
        (!ack | (MC_BREAKS_RULE5 & (us = U_WIN | us = U_HOLD) &
                 cmd != C_REF)))) &

    -- events
    (ev != E_ALARM | (!alarm & us != U_INIT)) &
    (ev != E_CLEAR | alarm) &
    ((ev != E_WRITE0 & ev != E_WRITE1) | us != U_INIT) &
    (ev != E_INIT_REF | (us = U_INIT & rfc = 0)) &
    (ev != E_INIT_DONE | (us = U_INIT & rfc = 0)) &

    -- sequencer and verify outcomes
    (pick = 0 | us = U_RT |
      (gs = G_ENGINE & ecnt = 1 & intent = I_VERIFY & mc_rfc != 0)) &
    (us != U_RT | pick % 2 = 0 | rfc = 0)
  ==>
  begin
    clock(ack, cmd, ev, pick);
  end;
end;
