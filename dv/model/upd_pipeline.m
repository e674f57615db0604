-- ============================================================================
-- upd_pipeline.m : swap, busy bits and settings store by clock
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
-- One DQ lane and the EDC lane of its byte group. WL is below RL, so the
-- earliest burst to reach a pin after a command is a write. The gate is the
-- smallest at which the position clock would fall after the last sampled
-- interval if the position were taken with the PI code.
const
  CMD_DLY       : 2;
  RL            : 2;
  WL            : 1;
  WCRC          : 1;
  GATE          : RL + 5;
  SETTLE        : 4;
  ACK_LAT       : 2;
  TRFC          : 15;
  CODES         : 2;
  FRAME_AGE     : CMD_DLY + GATE;       -- issue to frame, read and write CRC
  AGE_MAX       : FRAME_AGE - 3;        -- latest position clock, rule removed
  PIN_MIN       : CMD_DLY + WL;
  AFE_LAT       : 2;                    -- decision clock to AFE output
  HOLD          : AFE_LAT + SETTLE - PIN_MIN - 1;
  GAP_MARGIN    : AFE_LAT + SETTLE - PIN_MIN;

-- ----------------------------------------------------------------------------
-- Rules under test
-- ----------------------------------------------------------------------------
  BUSY_FROM_DFI : true;     -- busy set from the DFI command, not the DRAM port
  HOLD_FULL     : true;     -- request held for HOLD clocks after the swap
  GAP_DEADLINE  : true;     -- engines change codes only while GAP_MARGIN is left
  SETTLE_AT_AFE : true;     -- engines count settle from the AFE output change
  PIN_HOLD_END  : true;     -- pin busy ends two clocks before the last held clock
  POS_AFTER_PI  : true;     -- framing takes the position two clocks after the PI

-- ----------------------------------------------------------------------------
-- Types
-- ----------------------------------------------------------------------------
type
  Lane   : 0..1;
  Code   : 0..CODES-1;
  Age    : 1..AGE_MAX;
  Tail   : 0..FRAME_AGE;
  Hist   : 1..ACK_LAT;
  Cmd    : enum {C_NOP, C_RD, C_WR, C_REF};
  UState : enum {U_IDLE, U_REQ, U_WIN, U_HOLD, U_QUIET};
  Write  : enum {W_NONE, W_LANE0, W_LANE1};
  Engine : enum {N_NONE, N_PROBE0, N_PROBE1, N_RESTORE, N_ROLLBACK0,
                 N_ROLLBACK1, N_ROLLBACK_BOTH, N_RDTR};

var
  us        : UState;
  cnt       : 0..HOLD + ACK_LAT;

  live      : array [Lane] of Code;
  shadow    : array [Lane] of Code;
  prev      : array [Lane] of Code;
  probe     : array [Lane] of boolean;   -- probe value is the other code
  afe       : array [Lane] of Code;      -- PI and position, one register
  afe_age   : array [Lane] of 0..SETTLE;
  vpend     : boolean;

  flight    : array [Age] of Cmd;        -- command issued Age clocks ago
  rd_tail   : Tail;                      -- clocks to the youngest read frame
  crc_tail  : Tail;                      -- clocks to the youngest CRC frame
  hold      : array [Lane] of boolean;   -- pin busy of the clock before
  gap_left  : 0..TRFC;

  ack_prev  : boolean;
  req_hist  : array [Hist] of boolean;

  g_pre     : array [Lane] of Code;

-- ----------------------------------------------------------------------------
-- Lane timing
-- ----------------------------------------------------------------------------
function pin_age(c: Cmd; l: Lane): 0..AGE_MAX;
begin
  if c = C_RD then return CMD_DLY + RL; endif;
  if l = 0 then return CMD_DLY + WL; endif;
  return CMD_DLY + WL + WCRC;
end;

-- Last clock in which a burst uses its lane's codes: the write word with
-- its spill margin, or the late-skew pin interval and the position clock
-- of the frame, whichever is later
function use_age(c: Cmd; l: Lane; lead: 3..5): 0..AGE_MAX;
begin
  if c = C_WR & l = 0 then return CMD_DLY + WL + 2; endif;
  if FRAME_AGE - lead > pin_age(c, l) + 1 then return FRAME_AGE - lead; endif;
  return pin_age(c, l) + 1;
end;

-- Position clock as the alignment takes it
function pos_lead(): 3..5;
begin
  if POS_AFTER_PI then return 5; endif;
  return 3;
end;

function seen_age(): 1..AGE_MAX;
begin
  if BUSY_FROM_DFI then return 1; endif;
  return CMD_DLY + 1;
end;

-- Busy bit: up to the frame, and for a write word to its last word
function busy(l: Lane): boolean;
begin
  for k: Age do
    if k >= seen_age() & (flight[k] = C_RD | (flight[k] = C_WR & l = 1) |
       (flight[k] = C_WR & k <= CMD_DLY + WL)) then
      return true;
    endif;
  end;
  if rd_tail != 0 & rd_tail <= FRAME_AGE + 1 - seen_age() then return true; endif;
  if l = 1 & crc_tail != 0 & crc_tail <= FRAME_AGE + 1 - seen_age() then
    return true;
  endif;
  return false;
end;

-- Pin busy bit: up to two clocks before the last held clock, which the
-- design takes with the position clock at f - 5
function pin_busy(l: Lane): boolean;
var last: 0..AGE_MAX;
begin
  for k: Age do
    if flight[k] = C_RD | flight[k] = C_WR then
      if PIN_HOLD_END then
        last := use_age(flight[k], l, 5) - 2;
      else
        last := use_age(flight[k], l, 5) - 3;
      endif;
      if k >= seen_age() & k <= last then
        return true;
      endif;
    endif;
  end;
  return false;
end;

-- AFE register will change in the next clock
function pending(l: Lane): boolean;
begin
  if probe[l] then return afe[l] != CODES - 1 - live[l]; endif;
  return afe[l] != live[l];
end;

-- Last clock of a gap in which an engine may change a code
function last_change(): 1..GAP_MARGIN;
begin
  if GAP_DEADLINE then return GAP_MARGIN; endif;
  return 1;
end;

function any_busy(): boolean;
begin
  return busy(0) | busy(1);
end;

function any_pin_busy(): boolean;
begin
  return pin_busy(0) | pin_busy(1);
end;

function req_high(): boolean;
begin
  return us = U_REQ | us = U_WIN | us = U_HOLD;
end;

function ack_legal(a: boolean): boolean;
var hi: boolean; lo: boolean;
begin
  hi := false;
  lo := !req_high();
  for k: Hist do
    if req_hist[k] then hi := true; else lo := true; endif;
  end;
  if a & !hi then return false; endif;
  if ack_prev & !a & !lo then return false; endif;
  return true;
end;

-- A code change in clock t+1 corrupts every burst that still uses the
-- code then, or reaches its pin before the settle time has run out.
procedure check_change(l: Lane; cmd: Cmd);
begin
  for k: Age do
    if (flight[k] = C_RD | flight[k] = C_WR) & k < AGE_MAX then
      if k + 1 + SETTLE > pin_age(flight[k], l) &
         k + 1 <= use_age(flight[k], l, pos_lead()) then
        error "AFE code changed under a burst in flight";
      endif;
    endif;
  end;
  if (cmd = C_RD | cmd = C_WR) & 1 + SETTLE > pin_age(cmd, l) then
    error "AFE code changed under a burst in flight";
  endif;
end;

-- ----------------------------------------------------------------------------
-- One clock
-- ----------------------------------------------------------------------------
procedure clock(ack: boolean; cmd: Cmd; wr: Write; eng: Engine);
var
  req_now  : boolean;
  swap     : boolean;
  roll     : boolean;
  n_live   : array [Lane] of Code;
  n_shadow : array [Lane] of Code;
  n_prev   : array [Lane] of Code;
  n_probe  : array [Lane] of boolean;
  n_afe    : array [Lane] of Code;
  n_hold   : array [Lane] of boolean;
  issue    : Cmd;
begin
  req_now := req_high();
  n_live := live;
  n_shadow := shadow;
  n_prev := prev;
  n_probe := probe;
  issue := cmd;
  swap := false;
  roll := false;

  -- Gap engines
  switch eng
  case N_PROBE0:
    n_probe[0] := true;
  case N_PROBE1:
    n_probe[1] := true;
  case N_RESTORE:
    for l: Lane do
      n_probe[l] := false;
    end;
  case N_ROLLBACK0, N_ROLLBACK1, N_ROLLBACK_BOTH:
    roll := true;
    for l: Lane do
      if eng = N_ROLLBACK_BOTH | (eng = N_ROLLBACK0 & l = 0) |
         (eng = N_ROLLBACK1 & l = 1) then
        n_live[l] := prev[l];
        n_shadow[l] := prev[l];
        if prev[l] != g_pre[l] then
          error "rollback did not restore the code before the swap";
        endif;
      endif;
    end;
  case N_RDTR:
    issue := C_RD;
  else
  endswitch;

  -- Controller command while an AFE change is still on its way
  if (cmd = C_RD | cmd = C_WR) & (pending(0) | pending(1)) then
    error "controller command before the AFE code change";
  endif;

  -- Burst reaching a pin inside the settle time
  if issue = C_RD | issue = C_WR then
    for l: Lane do
      if afe_age[l] + pin_age(issue, l) < SETTLE then
        error "burst reaches its pin inside the AFE settle time";
      endif;
    end;
  endif;

  -- Update window
  switch us
  case U_IDLE:
    for l: Lane do
      if shadow[l] != live[l] & gap_left = 0 & !vpend & cmd != C_REF then
        us := U_REQ;
      endif;
    end;
  case U_REQ:
    if ack then
      us := U_WIN;
    endif;
  case U_WIN:
    if !ack then
      error "acknowledge fell inside the update window";
    endif;
    if !any_pin_busy() & cmd = C_NOP then
      swap := true;
      if !vpend then
        g_pre := live;
      endif;
      vpend := true;
      n_prev := live;
      n_live := shadow;
      if HOLD_FULL & HOLD > 0 then
        us := U_HOLD;
        cnt := 1;
      elsif !HOLD_FULL & HOLD > 1 then
        us := U_HOLD;
        cnt := 2;
      else
        us := U_QUIET;
        cnt := 0;
      endif;
    endif;
  case U_HOLD:
    if cnt = HOLD then
      us := U_QUIET;
      cnt := 0;
    else
      cnt := cnt + 1;
    endif;
  case U_QUIET:
    if ack then
      cnt := 0;
    elsif cnt + 1 = ACK_LAT then
      us := U_IDLE;
      undefine cnt;
    else
      cnt := cnt + 1;
    endif;
  endswitch;

  if roll then
    vpend := false;
    undefine g_pre;
  endif;

  -- Shadow write wins over the rollback copy in the same clock
  if wr = W_LANE0 then
    n_shadow[0] := CODES - 1 - shadow[0];
  elsif wr = W_LANE1 then
    n_shadow[1] := CODES - 1 - shadow[1];
  endif;

  -- Settings store and AFE register, held while the lane was pin busy in
  -- the clock before
  for l: Lane do
    n_hold[l] := pin_busy(l);
    if hold[l] then
      n_afe[l] := afe[l];
    elsif probe[l] then
      n_afe[l] := CODES - 1 - live[l];
    else
      n_afe[l] := live[l];
    endif;
    if n_afe[l] != afe[l] then
      check_change(l, issue);
      afe_age[l] := 0;
    elsif afe_age[l] < SETTLE then
      afe_age[l] := afe_age[l] + 1;
    endif;
  end;
  live := n_live;
  shadow := n_shadow;
  prev := n_prev;
  probe := n_probe;
  afe := n_afe;
  hold := n_hold;

  -- Bursts
  for k: Age do
    if k = 1 then
    else
      flight[AGE_MAX + 2 - k] := flight[AGE_MAX + 1 - k];
    endif;
  end;
  if issue = C_REF then
    flight[1] := C_NOP;
  else
    flight[1] := issue;
  endif;
  if issue = C_RD then
    rd_tail := FRAME_AGE;
  elsif rd_tail != 0 then
    rd_tail := rd_tail - 1;
  endif;
  if issue = C_WR then
    crc_tail := FRAME_AGE;
  elsif crc_tail != 0 then
    crc_tail := crc_tail - 1;
  endif;

  -- Refresh gap
  if gap_left != 0 then
    gap_left := gap_left - 1;
    if gap_left = 0 then
      for l: Lane do
        if probe[l] then
          error "probe still applied when the refresh gap ends";
        endif;
      end;
      vpend := false;
      undefine g_pre;
    endif;
  endif;
  if cmd = C_REF then
    gap_left := TRFC - 1;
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

startstate
begin
  us := U_IDLE;
  undefine cnt;
  for l: Lane do
    live[l] := 0;
    shadow[l] := 0;
    prev[l] := 0;
    probe[l] := false;
    afe[l] := 0;
    afe_age[l] := SETTLE;
    hold[l] := false;
  end;
  vpend := false;
  for k: Age do
    flight[k] := C_NOP;
  end;
  rd_tail := 0;
  crc_tail := 0;
  gap_left := 0;
  ack_prev := false;
  for k: Hist do
    req_hist[k] := false;
  end;
  undefine g_pre;
end;

-- ----------------------------------------------------------------------------
-- Engine permissions
-- ----------------------------------------------------------------------------
-- Engines act only inside a gap, on idle lanes and early enough for the
-- controller's first burst after tRFC. A probe is restored on every lane
-- in the last clock that allows a change.
function engine_legal(eng: Engine): boolean;
begin
  if eng = N_NONE then
    return !(gap_left = last_change() & (probe[0] | probe[1]));
  endif;
  if gap_left = 0 | gap_left < last_change() then return false; endif;
  switch eng
  case N_PROBE0:
    return !probe[0] & !busy(0) & gap_left > last_change();
  case N_PROBE1:
    return !probe[1] & !busy(1) & gap_left > last_change();
  case N_RESTORE:
    return (probe[0] | probe[1]) & !(probe[0] & busy(0)) &
           !(probe[1] & busy(1));
  case N_ROLLBACK0, N_ROLLBACK1, N_ROLLBACK_BOTH:
    return vpend & !any_busy() & !probe[0] & !probe[1];
  case N_RDTR:
    return gap_left > last_change() + FRAME_AGE &
           afe_age[0] + pin_age(C_RD, 0) >= SETTLE &
           afe_age[1] + pin_age(C_RD, 1) >= SETTLE &
           (!SETTLE_AT_AFE | (!pending(0) & !pending(1)));
  endswitch;
  return false;
end;

-- ----------------------------------------------------------------------------
-- Clock rule
-- ----------------------------------------------------------------------------
ruleset ack: boolean; cmd: Cmd; wr: Write; eng: Engine do
  rule "clock"
    ack_legal(ack) &
    (cmd = C_NOP | (!ack & gap_left = 0)) &
    (cmd != C_REF | !req_high()) &
    engine_legal(eng)
  ==>
  begin
    clock(ack, cmd, wr, eng);
  end;
end;
