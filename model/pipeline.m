-- scheduler with the write, prep and read mode machine, one rule firing per
-- controller cycle
--
-- Both banks sit in one bank index, each in its own bank group, so every
-- refresh is a REFsb of capture's own index. Capture writes go to the capture
-- row of alternate banks. Timers count cycles until a command is legal.

const
  WRITES: 4;
  READS: 2;

  T_RCD: 2;
  T_RP: 2;
  T_RAS: 2;
  T_RTP: 1;
  T_WR: 3;
  T_CCD: 2;
  T_WTR: 3;
  T_RTW: 1;
  T_RFC: 3;
  T_DATA: 2;
  T_MAX: 3;

  WM_LOW: 3;
  WM_HIGH: 4;
  BATCH_TIME: 2;
  BATCH_COUNT: 2;
  AGE_CAP: 4;
  PREP_LIMIT: 4;
  IDLE_LIMIT: 3;

  CAPTURE_GAP: 3;
  PRESSURE: 2;
  HEADROOM: 4;
  READ_HEADROOM: 4;
  CREDIT_LEVEL: 1;
  REFRESH_PHASES: 3;
  REFRESH_LIMIT: 2;
  -- forced lead before the tick that would pass the limit: an update's stop that starts just
  -- before it (5) and one REFsb (8)
  FORCE_LEAD: 13;
  OWN_AGE: BATCH_TIME;
  -- the highest write count at which own_safe holds: the REFsb's 4 bursts and a W4 phase
  -- after it must fit the queue and the FIFO headroom, as 59 + 46 + 7 bursts do in the design
  OWN_SAFE_LEVEL: 2;
  UPDATE_CYCLES: 2;

  -- a phase of n reads stops capture writes for max(STOP_TURN + T_CCD n, floor)
  -- cycles; the floor is set by the deepest chain, in a capture bank or not
  RESERVE: 0;
  STOP_TURN: T_WTR - 1;
  CHAIN_LINK: T_RTP + T_RP + T_RCD;
  FLOOR_CAPTURE: T_WR + T_RP + T_RCD + 1;
  FLOOR_OTHER: T_WTR + 1;
  BATCH_MIN: 1;
  REFSB_COST: 4;

  -- update grant limit: drain, the update's read phase and the quiesce; the
  -- drain is the larger of two starts, a phase under way or a REFsb of
  -- capture's index forced in the Drain with a phase during it, and then
  -- the write queue from WM_HIGH to the level that admits a full read
  -- queue's phase, at one burst every 6 cycles
  UPDATE_PHASE_CYCLES: PREP_LIMIT + FLOOR_CAPTURE + CHAIN_LINK;
  QUIESCE_CYCLES: T_DATA;
  DRAIN_CYCLES: FORCE_LEAD + UPDATE_PHASE_CYCLES + 6 * WM_HIGH;
  UPDATE_LIMIT: DRAIN_CYCLES + UPDATE_PHASE_CYCLES + QUIESCE_CYCLES;
  UPDATE_FORCE: UPDATE_LIMIT - UPDATE_PHASE_CYCLES - QUIESCE_CYCLES;

  BATCH_BOUND: 48;
  URGENT_BOUND: 12;

  -- the two runs: PHY updates without urgency, and urgency without PHY updates
  UPDATES: false;
  URGENCY: true;

  -- levels of the rules before their fixes
  WM_READ: 2;
  WM_LOW_BEFORE: 1;

  -- rule fixes; false restores the rule from before the fix
  FIX_SWITCH_OK: true;
  FIX_ONE_OWNER: true;
  FIX_PREP_WRITE_HITS: true;
  FIX_ADMIT_ROOM: true;
  FIX_SHORT_PHASE: true;
  FIX_BATCH_MIN: true;
  FIX_CUT_FIRST: true;
  FIX_REFSB_HOLD: true;
  FIX_OWN_REFSB: true;
  FIX_STOP_FLOOR: true;
  FIX_FLOOR_PENDING: true;
  FIX_UPDATE_DRAIN: true;
  FIX_OWN_WINDOW: true;
  FIX_OWN_BUSY: true;
  FIX_UPDATE_OWN: true;
  FIX_OWN_SAFE_EDGE: true;

type
  write_index: 0..WRITES-1;
  read_index: 0..READS-1;
  bank_t: scalarset(2);
  row_e: enum { CAPTURE_ROW, OTHER_ROW };
  mode_e: enum { WRITE, PREP, READ };
  exit_e: enum { NO_EXIT, P1, W3, W4, P2, P3, R2, R3, U };
  refresh_e: enum { REF_IDLE, REF_REQUESTED, REF_URGENT };
  update_e: enum { UPD_IDLE, UPD_PREPARE, UPD_STOP, UPD_ACK, UPD_OVER };
  step_e: enum { STEP_DRAIN, STEP_PHASE, STEP_DONE };
  timer_t: 0..T_MAX;
  recovery_e: enum { SETTLED, AFTER_WINDOW, AFTER_FORCED };

  write_t: record
    valid: boolean;
    bank: bank_t;
    age: 0..AGE_CAP;
  end;

  read_t: record
    valid: boolean;
    bank: bank_t;
    row: row_e;
    age: 0..AGE_CAP;
    batch: boolean;
    cut: boolean;
  end;

  owner_t: record
    valid: boolean;
    read: boolean;
    bank: bank_t;
    row: row_e;
  end;

  -- a request: a write or a read and its queue position
  request_t: record
    valid: boolean;
    read: boolean;
    index: 0..WRITES-1;
  end;

var
  writes: array [write_index] of write_t;
  reads: array [read_index] of read_t;
  write_older: array [write_index] of array [read_index] of boolean;
  owner: owner_t;

  held: 0..HEADROOM;
  capture_wait: 0..CAPTURE_GAP-1;
  capture_bank: bank_t;
  read_credit: boolean;

  mode: mode_e;
  column_seen: boolean;
  switch_cycles: 0..IDLE_LIMIT;
  idle_cycles: 0..IDLE_LIMIT;
  prep_cycles: 0..PREP_LIMIT;
  urgent_batch: boolean;

  open: array [bank_t] of boolean;
  open_row: array [bank_t] of row_e;
  t_act: array [bank_t] of timer_t;
  t_col: array [bank_t] of timer_t;
  t_pre: array [bank_t] of timer_t;
  t_rd: timer_t;
  t_wr: timer_t;
  data_busy: 0..T_DATA;

  debt: 0..REFRESH_LIMIT;
  refresh_wait: 0..REFRESH_PHASES;
  refresh: refresh_e;
  tick_wait: 0..FORCE_LEAD;

  update: update_e;
  update_wait: 0..UPDATE_LIMIT;
  update_hold: 0..UPDATE_CYCLES;
  update_step: step_e;
  update_open: boolean;

  -- checks
  urgent_wait: 0..URGENT_BOUND;
  -- a REFsb of capture's index from Window or Forced was requested and capture's backlog
  -- has not drained since; the model's batch bound does not hold there, and a forced one
  -- is outside the loss budget too
  recovery: recovery_e;
  batch_wait: 0..BATCH_BOUND;

-- queue summaries

function write_count(): 0..WRITES;
var n: 0..WRITES;
begin
  n := 0;
  for w: write_index do
    if writes[w].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function read_count(): 0..READS;
var n: 0..READS;
begin
  n := 0;
  for r: read_index do
    if reads[r].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function batch_left(): boolean;
begin
  return exists r: read_index do reads[r].valid & reads[r].batch endexists;
end;

function pressure(): boolean;
begin
  return held >= PRESSURE;
end;

function capture_safe(): boolean;
begin
  return write_count() <= WM_READ & !pressure();
end;

function capture_critical(): boolean;
begin
  return write_count() >= WM_HIGH | pressure();
end;

function preparing(): boolean;
begin
  return update = UPD_PREPARE;
end;

function batch_pending(): boolean;
begin
  return exists r: read_index do reads[r].valid & (reads[r].batch | reads[r].cut) endexists;
end;

function oldest_pending(): -1..READS-1;
begin
  for r: read_index do
    if reads[r].valid & (reads[r].batch | reads[r].cut) then return r; endif;
  endfor;
  return -1;
end;

function cut_waits(): boolean;
begin
  return FIX_CUT_FIRST
       & exists r: read_index do reads[r].valid & reads[r].cut & !reads[r].batch endexists;
end;

function read_due(): boolean;
begin
  if read_count() = 0 then return false; endif;
  return reads[0].age >= BATCH_TIME | read_count() >= BATCH_COUNT | cut_waits()
       | (preparing() & update_step = STEP_DRAIN);
end;

function mode_write(m: mode_e): boolean;
begin
  return m != READ;
end;

-- requests as a uniform view

function bank_of(q: request_t): bank_t;
begin
  if q.read then return reads[q.index].bank; endif;
  return writes[q.index].bank;
end;

function row_of(q: request_t): row_e;
begin
  if q.read then return reads[q.index].row; endif;
  return CAPTURE_ROW;
end;

function is_batch(q: request_t): boolean;
begin
  return q.read & reads[q.index].batch;
end;

function of_mode(q: request_t): boolean;
begin
  return q.read = !mode_write(mode);
end;

function hits(q: request_t): boolean;
begin
  return open[bank_of(q)] & open_row[bank_of(q)] = row_of(q);
end;

-- a is older than b
function older(a: request_t; b: request_t): boolean;
begin
  if a.read = b.read then return a.index < b.index; endif;
  if a.read then return !write_older[b.index][a.index]; endif;
  return write_older[a.index][b.index];
end;

function is_owner(q: request_t): boolean;
begin
  return owner.valid & owner.read = q.read & owner.bank = bank_of(q) & owner.row = row_of(q);
end;

-- bank ownership

function mode_hit_on(b: bank_t): boolean;
begin
  if mode_write(mode) then
    return exists w: write_index do
      writes[w].valid & writes[w].bank = b & open[b] & open_row[b] = CAPTURE_ROW
    endexists;
  endif;
  return exists r: read_index do
    reads[r].valid & reads[r].bank = b & open[b] & open_row[b] = reads[r].row
  endexists;
end;

function write_hit_on(b: bank_t): boolean;
begin
  return exists w: write_index do
    writes[w].valid & writes[w].bank = b & open[b] & open_row[b] = CAPTURE_ROW
  endexists;
end;

function write_uses(b: bank_t): boolean;
begin
  return exists w: write_index do writes[w].valid & writes[w].bank = b endexists;
end;

function mode_uses(b: bank_t): boolean;
begin
  if mode_write(mode) then
    return exists w: write_index do writes[w].valid & writes[w].bank = b endexists;
  endif;
  return exists r: read_index do reads[r].valid & reads[r].bank = b endexists;
end;

function urgent_owns(b: bank_t): boolean;
begin
  return owner.valid & owner.bank = b;
end;

function batch_owns(b: bank_t): boolean;
begin
  if mode = WRITE | urgent_owns(b) then return false; endif;
  if !(exists r: read_index do reads[r].valid & reads[r].batch & reads[r].bank = b endexists) then
    return false;
  endif;
  if FIX_PREP_WRITE_HITS & mode = PREP & write_hit_on(b) then return false; endif;
  return true;
end;

function batch_hit_on(b: bank_t): boolean;
begin
  return exists r: read_index do
    reads[r].valid & reads[r].batch & reads[r].bank = b & open[b] & open_row[b] = reads[r].row
  endexists;
end;

function oldest_batch_read(b: bank_t): -1..READS-1;
begin
  for r: read_index do
    if reads[r].valid & reads[r].batch & reads[r].bank = b then return r; endif;
  endfor;
  return -1;
end;

-- the owner lets a column command to its open row go on
function column_allowed(b: bank_t): boolean;
begin
  if urgent_owns(b) then return open_row[b] = owner.row; endif;
  if batch_owns(b) then return batch_hit_on(b); endif;
  return true;
end;

function row_allowed(q: request_t): boolean;
var b: bank_t;
begin
  b := bank_of(q);
  if urgent_owns(b) then return is_owner(q); endif;
  if batch_owns(b) then
    if !is_batch(q) | oldest_batch_read(b) != q.index then return false; endif;
    return !open[b] | !batch_hit_on(b);
  endif;
  if !of_mode(q) & mode_uses(b) then return false; endif;
  return !open[b] | !mode_hit_on(b);
end;

-- read admission

function due(r: read_index): boolean;
begin
  return reads[r].valid & (reads[r].age >= BATCH_TIME | (FIX_CUT_FIRST & reads[r].cut));
end;

function due_waits(): boolean;
begin
  return exists r: read_index do due(r) endexists;
end;

-- older reads to other rows of the read's bank
function chain_position(r: read_index): 0..READS-1;
var n: 0..READS-1;
begin
  n := 0;
  for s: read_index do
    if s < r & reads[s].valid & reads[s].bank = reads[r].bank & reads[s].row != reads[r].row then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- a read joins a batch after its first cycle, outside deep chains, and while
-- its index has no REFsb requested below the limit
function eligible(r: read_index): boolean;
begin
  if !reads[r].valid | reads[r].age = 0 | chain_position(r) >= 3 then return false; endif;
  return !FIX_REFSB_HOLD | refresh != REF_REQUESTED;
end;

function eligible_count(): 0..READS;
var n: 0..READS;
begin
  n := 0;
  for r: read_index do
    if eligible(r) then n := n + 1; endif;
  endfor;
  return n;
end;

-- the stop's floor from the deepest chain among eligible reads
function stop_floor(): 0..31;
var f: 0..31;
    b: bank_t;
begin
  f := 0;
  if !FIX_STOP_FLOOR then return 0; endif;
  for r: read_index do
    if eligible(r) then
      b := reads[r].bank;
      if write_hit_on(b) | (FIX_FLOOR_PENDING & write_uses(b)) then
        if FLOOR_CAPTURE + CHAIN_LINK * chain_position(r) > f then
          f := FLOOR_CAPTURE + CHAIN_LINK * chain_position(r);
        endif;
      elsif FLOOR_OTHER + CHAIN_LINK * chain_position(r) > f then
        f := FLOOR_OTHER + CHAIN_LINK * chain_position(r);
      endif;
    endif;
  endfor;
  return f;
end;

-- bursts capture adds while a phase of n reads stops its writes
function cost(n: 0..READS): 0..15;
var stop: 0..31;
begin
  stop := STOP_TURN + T_CCD * n;
  if stop_floor() > stop then stop := stop_floor(); endif;
  return (stop + CAPTURE_GAP - 1) / CAPTURE_GAP;
end;

function room(): 0..WM_HIGH;
begin
  if write_count() + RESERVE >= WM_HIGH then return 0; endif;
  return WM_HIGH - RESERVE - write_count();
end;

function low_room(): 0..WM_LOW;
begin
  if write_count() >= WM_LOW then return 0; endif;
  return WM_LOW - write_count();
end;

function fit(space: 0..WRITES): 0..READS;
var n: 0..READS;
begin
  n := 0;
  for k: read_index do
    if cost(k + 1) <= space then n := k + 1; endif;
  endfor;
  return n;
end;

function headroom_ok(): boolean;
begin
  return !pressure() & held + READ_HEADROOM <= HEADROOM;
end;

function update_forced(): boolean;
begin
  return update_wait >= UPDATE_FORCE;
end;

-- the REFsb of capture's index is requested
function own_busy(): boolean;
begin
  return FIX_OWN_BUSY & refresh != REF_IDLE;
end;

-- a cycle in which the REFsb of capture's index costs capture no more than its own stop
function own_safe(): boolean;
begin
  if mode != WRITE | write_count() > OWN_SAFE_LEVEL | !headroom_ok() | due_waits() then
    return false;
  endif;
  if exists r: read_index do reads[r].valid & reads[r].age >= OWN_AGE endexists then
    return false;
  endif;
  if update = UPD_IDLE | update = UPD_OVER then return true; endif;
  return debt = REFRESH_LIMIT & preparing() & update_step = STEP_DRAIN & update_open;
end;

-- reads a P1 would take, 0 if no phase is admitted
function admitted(): 0..READS;
var n: 0..READS;
    f: 0..READS;
begin
  if !read_due() then return 0; endif;
  n := eligible_count();
  if n = 0 then return 0; endif;
  if !FIX_ADMIT_ROOM then
    if capture_safe() then return n; endif;
    return 0;
  endif;
  if FIX_REFSB_HOLD & refresh != REF_IDLE & due_waits() then return 0; endif;
  if !headroom_ok() then return 0; endif;
  if FIX_UPDATE_DRAIN & preparing() then
    if (cost(n) <= low_room() & !own_busy()) | update_forced() then return n; endif;
    return 0;
  endif;
  if own_busy() then return 0; endif;
  f := fit(room());
  if f = 0 | (FIX_BATCH_MIN & f < BATCH_MIN) then return 0; endif;
  if FIX_SHORT_PHASE & f < n then return f; endif;
  return n;
end;

-- timers and readiness

-- a ready hit for the mode machine, timers not counted
function ready_hit(q: request_t): boolean;
begin
  return hits(q) & refresh = REF_IDLE & column_allowed(bank_of(q));
end;

function column_ready(q: request_t): boolean;
var b: bank_t;
begin
  b := bank_of(q);
  if !ready_hit(q) | t_col[b] > 0 then return false; endif;
  if q.read then return t_rd = 0; endif;
  return t_wr = 0;
end;

function present(read: boolean; i: write_index): boolean;
begin
  if read then return i < READS & reads[i].valid; endif;
  return writes[i].valid;
end;

function queue_ready_hit(read: boolean): boolean;
var q: request_t;
begin
  q.valid := true;
  q.read := read;
  for i: write_index do
    q.index := i;
    if present(read, i) & ready_hit(q) then return true; endif;
  endfor;
  return false;
end;

-- the urgent owner is a ready hit
function owner_hit(): boolean;
var q: request_t;
begin
  if !owner.valid then return false; endif;
  q.valid := true;
  q.read := owner.read;
  for i: write_index do
    q.index := i;
    if present(owner.read, i) & is_owner(q) & ready_hit(q) then return true; endif;
  endfor;
  return false;
end;

function batch_rows_open(): boolean;
begin
  return forall b: bank_t do
    !batch_owns(b) | batch_hit_on(b)
  endforall;
end;

-- the current queue is empty
function queue_empty(): boolean;
var q: request_t;
begin
  q.valid := true;
  q.read := !mode_write(mode);
  for i: write_index do
    q.index := i;
    if present(q.read, i) then return false; endif;
  endfor;
  return true;
end;

function switch_ok(): boolean;
begin
  return !FIX_SWITCH_OK | column_seen | switch_cycles = IDLE_LIMIT | queue_empty();
end;

-- no new read phase once the update's own has run
function phase_allowed(): boolean;
begin
  return !(preparing() & update_step = STEP_DONE);
end;

-- mode transitions, first match in table order
function mode_exit(): exit_e;
var urgent_other: boolean;
    urgent_own: boolean;
begin
  if update = UPD_STOP | update = UPD_ACK then return NO_EXIT; endif;
  urgent_other := owner_hit() & owner.read = mode_write(mode);
  urgent_own := owner_hit() & owner.read != mode_write(mode);
  if urgent_own then return NO_EXIT; endif;

  if mode = WRITE then
    if admitted() > 0 & phase_allowed() then return P1; endif;
    if switch_ok() & phase_allowed() & write_count() = 0 & queue_ready_hit(true) then return W3; endif;
    if switch_ok() & phase_allowed() & idle_cycles = IDLE_LIMIT & queue_ready_hit(true) then return W4; endif;
  elsif mode = PREP then
    if switch_ok() & batch_left() &
       (batch_rows_open() | prep_cycles >= PREP_LIMIT | write_count() = 0) then
      return P2;
    endif;
    if capture_critical() | !batch_left() then return P3; endif;
  else
    if switch_ok() & !batch_left() & queue_ready_hit(false) then return R2; endif;
    if switch_ok() & !urgent_batch & capture_critical() & queue_ready_hit(false) then return R3; endif;
  endif;
  if urgent_other & switch_ok() then return U; endif;
  return NO_EXIT;
end;

-- command selection

function clear_request(): request_t;
var q: request_t;
begin
  undefine q;
  q.valid := false;
  return q;
end;

-- urgent owner first, then the oldest
function better(a: request_t; b: request_t): boolean;
begin
  if !b.valid then return true; endif;
  if is_owner(a) != is_owner(b) then return is_owner(a); endif;
  return older(a, b);
end;

function row_legal(q: request_t): boolean;
var b: bank_t;
begin
  b := bank_of(q);
  if open[b] then
    return open_row[b] != row_of(q) & t_pre[b] = 0;
  endif;
  return t_act[b] = 0 & refresh = REF_IDLE;
end;

function pick_column(): request_t;
var best: request_t;
    q: request_t;
begin
  best := clear_request();
  q.valid := true;
  q.read := !mode_write(mode);
  for i: write_index do
    q.index := i;
    if present(q.read, i) & column_ready(q) & better(q, best) then best := q; endif;
  endfor;
  return best;
end;

function pick_row(): request_t;
var best: request_t;
    q: request_t;
begin
  best := clear_request();
  q.valid := true;
  for read: boolean do
    q.read := read;
    for i: write_index do
      q.index := i;
      if present(read, i) & row_legal(q) & row_allowed(q) & better(q, best) then best := q; endif;
    endfor;
  endfor;
  return best;
end;

-- queue upkeep

procedure remove_write(w: write_index);
begin
  for k: write_index do
    if k >= w & k < WRITES - 1 then
      writes[k] := writes[k + 1];
      for r: read_index do write_older[k][r] := write_older[k + 1][r]; endfor;
    endif;
  endfor;
  undefine writes[WRITES - 1];
  writes[WRITES - 1].valid := false;
  for r: read_index do write_older[WRITES - 1][r] := false; endfor;
end;

procedure remove_read(r: read_index);
begin
  for k: read_index do
    if k >= r & k < READS - 1 then
      reads[k] := reads[k + 1];
      for w: write_index do write_older[w][k] := write_older[w][k + 1]; endfor;
    endif;
  endfor;
  undefine reads[READS - 1];
  reads[READS - 1].valid := false;
  for w: write_index do write_older[w][READS - 1] := false; endfor;
end;

procedure insert_write(b: bank_t);
var done: boolean;
begin
  done := false;
  for w: write_index do
    if !done & !writes[w].valid then
      writes[w].valid := true;
      writes[w].bank := b;
      writes[w].age := 0;
      for r: read_index do write_older[w][r] := false; endfor;
      done := true;
    endif;
  endfor;
end;

procedure insert_read(b: bank_t; row: row_e);
var done: boolean;
begin
  done := false;
  for r: read_index do
    if !done & !reads[r].valid then
      reads[r].valid := true;
      reads[r].bank := b;
      reads[r].row := row;
      reads[r].age := 0;
      reads[r].batch := false;
      reads[r].cut := false;
      for w: write_index do write_older[w][r] := writes[w].valid; endfor;
      done := true;
    endif;
  endfor;
end;

-- the oldest eligible reads, or every read
procedure form_batch(size: 0..READS; every: boolean);
var n: 0..READS;
begin
  n := 0;
  for r: read_index do
    if reads[r].valid & (every | (eligible(r) & n < size)) then
      reads[r].batch := true;
      if n < READS then n := n + 1; endif;
    endif;
  endfor;
end;

procedure drop_batch(cut: boolean);
begin
  for r: read_index do
    if reads[r].valid & reads[r].batch then
      reads[r].batch := false;
      if cut then reads[r].cut := true; endif;
    endif;
  endfor;
end;

procedure bump(var t: timer_t; v: timer_t);
begin
  if v > t then t := v; endif;
end;

procedure count_down(var t: timer_t);
begin
  if t > 0 then t := t - 1; endif;
end;

-- the oldest urgent request of both queues, a read on a tie
procedure find_owner();
var read_urgent: boolean;
    write_urgent: boolean;
begin
  read_urgent := reads[0].valid & reads[0].age >= AGE_CAP;
  write_urgent := writes[0].valid & writes[0].age >= AGE_CAP;
  undefine owner;
  owner.valid := false;
  if read_urgent & (!write_urgent | !write_older[0][0] | !FIX_ONE_OWNER) then
    owner.valid := true;
    owner.read := true;
    owner.bank := reads[0].bank;
    owner.row := reads[0].row;
  elsif write_urgent then
    owner.valid := true;
    owner.read := false;
    owner.bank := writes[0].bank;
    owner.row := CAPTURE_ROW;
  endif;
end;

-- device model: checks each command against bank state and timers

procedure device_act(b: bank_t; row: row_e);
begin
  assert !open[b] "ACT to an open bank";
  assert t_act[b] = 0 "ACT before tRP or tRFC";
  assert refresh = REF_IDLE "ACT to a bank whose refresh was requested";
  open[b] := true;
  open_row[b] := row;
  bump(t_col[b], T_RCD);
  bump(t_pre[b], T_RAS);
end;

procedure device_pre(b: bank_t);
begin
  assert open[b] "PRE to a closed bank";
  assert t_pre[b] = 0 "PRE before tRAS, tRTP or write recovery";
  open[b] := false;
  undefine open_row[b];
  bump(t_act[b], T_RP);
end;

procedure device_column(b: bank_t; row: row_e; read: boolean);
begin
  assert open[b] & open_row[b] = row "column command to a closed bank or another row";
  assert t_col[b] = 0 "column command before tRCD";
  assert (read & t_rd = 0) | (!read & t_wr = 0) "column command before tCCD or turnaround";
  bump(t_rd, T_CCD);
  bump(t_wr, T_CCD);
  if read then
    bump(t_wr, T_RTW);
    bump(t_pre[b], T_RTP);
  else
    bump(t_rd, T_WTR);
    bump(t_pre[b], T_WR);
  endif;
  data_busy := T_DATA;
end;

procedure device_refresh();
begin
  for b: bank_t do
    assert !open[b] "REFsb with a bank open";
    assert t_act[b] = 0 "REFsb before tRP";
    bump(t_act[b], T_RFC);
  endfor;
end;

-- one owner per bank: a row command serves the bank's owner only
procedure check_owner(q: request_t);
var b: bank_t;
begin
  b := bank_of(q);
  if urgent_owns(b) then
    assert is_owner(q) "row command to a bank for a request other than its urgent owner";
  elsif batch_owns(b) then
    assert is_batch(q) "row command to a bank the batch owns for a request outside it";
  endif;
  if open[b] & urgent_owns(b) then
    assert open_row[b] != owner.row "PRE of the urgent owner's row";
  endif;
end;

-- capture's backlog has drained since the last stall
function settled(): boolean;
begin
  return mode = WRITE & write_count() <= CREDIT_LEVEL & held = 0 & refresh = REF_IDLE;
end;

-- an admitted phase fits its room, and takes the oldest eligible reads
procedure check_admission(size: 0..READS);
begin
  assert headroom_ok() "read phase admitted without FIFO headroom";
  assert !own_busy() | (preparing() & update_forced())
    "read phase admitted beside a REFsb of capture's index";
  if FIX_UPDATE_DRAIN & preparing() & update_step = STEP_DRAIN then
    assert cost(size) <= low_room() | update_forced() "update read phase admitted past the drain target";
  else
    assert cost(size) <= room() "read phase admitted without room";
    assert fit(room()) >= BATCH_MIN "read phase admitted below the minimum read count";
  endif;
end;

procedure check_batch_order();
begin
  for r: read_index do
    for s: read_index do
      if s < r & reads[r].valid & reads[r].batch then
        assert reads[s].batch | !eligible(s) "batch read younger than an eligible read outside it";
      endif;
    endfor;
  endfor;
end;

procedure cycle(capture_in: boolean; read_in: boolean; read_bank: bank_t; read_row: row_e;
                update_in: boolean; lead_in: boolean);
var exit: exit_e;
    size: 0..READS;
    own_room: boolean;
    was_write: boolean;
    empty_before: boolean;
    limit_before: boolean;
    held_before: boolean;
    stopped: boolean;
    refresh_held: boolean;
    row_pick: request_t;
    col_pick: request_t;
    refreshed: boolean;
    wrote: boolean;
    column_bank: bank_t;
    closing_bank: bank_t;
    closing: boolean;
    served_owner: boolean;
    next_bank: bank_t;
    drained: boolean;
    drain_done: boolean;
    watched: -1..READS-1;
    served_watched: boolean;
    refresh_barred: boolean;
    room_idle: boolean;
    safe: boolean;
    busy_before: boolean;
    update_takes: boolean;
begin
  -- decisions from the state at the start of the cycle
  exit := mode_exit();
  watched := oldest_pending();
  served_watched := false;
  size := 0;
  if exit = P1 then
    size := admitted();
    check_admission(size);
  endif;
  own_room := room() >= REFSB_COST;
  refresh_barred := batch_left() | due_waits();
  room_idle := mode = WRITE & read_count() = 0 & own_room;
  safe := own_safe();
  busy_before := own_busy();
  update_takes := !own_busy() & cost(eligible_count()) <= low_room();
  drained := false;
  if preparing() then
    drained := (mode = WRITE | (mode = READ & read_count() = 0))
               & update_step = STEP_DONE & write_count() <= WM_LOW;
  endif;
  drain_done := read_count() = 0 & write_count() <= WM_LOW;
  was_write := mode_write(mode);
  empty_before := queue_empty();
  limit_before := switch_cycles = IDLE_LIMIT;
  stopped := update = UPD_STOP | update = UPD_ACK;
  held_before := stopped | (owner_hit() & owner.read != mode_write(mode));

  -- before its fix a requested REFsb waits while its index holds batch reads
  refresh_held := !FIX_REFSB_HOLD & refresh = REF_REQUESTED & batch_left();
  if refresh_held then
    assert !exists r: read_index do
      reads[r].valid & reads[r].batch & !(open[reads[r].bank] & open_row[reads[r].bank] = reads[r].row)
    endexists "a batch read waits for an ACT that its own REFsb bars, and the REFsb for the read";
  endif;

  row_pick := clear_request();
  col_pick := clear_request();
  closing := false;
  refreshed := false;
  if !stopped then
    if refresh != REF_IDLE & !refresh_held then
      for b: bank_t do
        if !closing & open[b] & t_pre[b] = 0 then
          closing := true;
          closing_bank := b;
        endif;
      endfor;
      refreshed := !closing & forall b: bank_t do !open[b] & t_act[b] = 0 endforall;
    endif;
    if !closing & !refreshed then row_pick := pick_row(); endif;
    col_pick := pick_column();
    if col_pick.valid & closing then
      if bank_of(col_pick) = closing_bank then col_pick := clear_request(); endif;
    endif;
    if col_pick.valid & row_pick.valid then
      if bank_of(col_pick) = bank_of(row_pick) then col_pick := clear_request(); endif;
    endif;
  endif;

  -- issue
  served_owner := false;
  if closing then
    device_pre(closing_bank);
  elsif refreshed then
    device_refresh();
    debt := debt - 1;
    refresh := REF_IDLE;
  elsif row_pick.valid then
    check_owner(row_pick);
    if open[bank_of(row_pick)] then
      device_pre(bank_of(row_pick));
    else
      device_act(bank_of(row_pick), row_of(row_pick));
    endif;
  endif;

  wrote := false;
  if col_pick.valid then
    column_bank := bank_of(col_pick);
    assert column_allowed(column_bank) "column command to an owned bank off its owner's row";
    device_column(column_bank, row_of(col_pick), col_pick.read);
    column_seen := true;
    wrote := !col_pick.read;
    served_owner := col_pick.index = 0 & owner.valid & col_pick.read = owner.read;
    served_watched := col_pick.read & watched = col_pick.index;
    if col_pick.read then remove_read(col_pick.index); else remove_write(col_pick.index); endif;
  endif;

  -- batch formed or dropped
  if exit = P1 then
    form_batch(size, false);
    check_batch_order();
  elsif exit = W3 | exit = W4 | (exit = U & mode_write(mode)) then
    form_batch(READS, !FIX_REFSB_HOLD);
  endif;
  if exit = P1 | exit = W3 | exit = W4 | (exit = U & mode_write(mode)) then
    urgent_batch := exit = U;
  endif;
  -- a W3 or W4 batch of the drain is the update's only on the update's room, with capture's
  -- REFsb done
  if preparing() & update_step = STEP_DRAIN & (exit = P1 | exit = W3 | exit = W4) then
    if exit = P1 | !FIX_UPDATE_OWN | update_takes then update_step := STEP_PHASE; endif;
    update_open := false;
  endif;
  if exit = P3 | (exit = U & mode = READ) then drop_batch(FIX_CUT_FIRST); endif;
  if exit = R3 & FIX_CUT_FIRST then drop_batch(true); endif;

  -- the oldest read of a formed batch is served within the bound, across a cut by R3,
  -- not counting cycles in which an update is prepared or holds the bus; the bound
  -- restarts after a refresh at the limit and its recovery, which the budgets leave out
  if !batch_pending() | exit = P3 | exit = U | served_watched | refresh = REF_URGENT
     | recovery != SETTLED then
    undefine batch_wait;
  elsif isundefined(batch_wait) then
    batch_wait := 0;
  elsif !stopped & !preparing() then
    assert batch_wait < BATCH_BOUND "read batch not served within its bound";
    batch_wait := batch_wait + 1;
  endif;

  if exit = P1 then
    mode := PREP;
    prep_cycles := 0;
    if refresh_wait > 0 & debt < REFRESH_LIMIT then refresh_wait := refresh_wait - 1; endif;
  elsif exit = P2 | exit = W3 | exit = W4 | (exit = U & mode_write(mode)) then
    mode := READ;
  elsif exit != NO_EXIT then
    mode := WRITE;
    idle_cycles := 0;
    if preparing() & update_step = STEP_PHASE then update_step := STEP_DONE; endif;
  endif;
  if mode != PREP then undefine prep_cycles; endif;
  if mode = PREP & exit != P1 then
    assert held_before | prep_cycles < PREP_LIMIT "Prep not left within its bound";
    if prep_cycles < PREP_LIMIT & !stopped then prep_cycles := prep_cycles + 1; endif;
  endif;
  if mode = READ then urgent_batch := urgent_batch & batch_left(); else urgent_batch := false; endif;
  if mode = WRITE & exit = NO_EXIT then
    if wrote then
      idle_cycles := 0;
    elsif idle_cycles < IDLE_LIMIT & !stopped then
      idle_cycles := idle_cycles + 1;
    endif;
  endif;
  if mode != WRITE then idle_cycles := 0; endif;

  -- no two column mode switches within IDLE_LIMIT unheld cycles without a column command between
  if mode_write(mode) != was_write then
    assert column_seen | empty_before | limit_before
      "column mode switched twice without a column command";
    column_seen := false;
    switch_cycles := 0;
  elsif switch_cycles < IDLE_LIMIT & !stopped then
    switch_cycles := switch_cycles + 1;
  endif;

  -- REFsb of capture's index: early never while an update is prepared or held, from
  -- REFRESH_LIMIT - 1 also at a safe cycle, and forced FORCE_LEAD cycles before the tick that
  -- would pass the limit; the refresh unit sees the batch, due reads and own_safe as
  -- registered at the start of the cycle
  if refresh = REF_IDLE & debt > 0 then
    if update = UPD_IDLE | update = UPD_OVER then
      if FIX_OWN_REFSB then
        if !refresh_barred & room_idle then
          refresh := REF_REQUESTED;
        endif;
      elsif write_count() <= WM_LOW_BEFORE & (exit = P1 | read_count() = 0) then
        refresh := REF_REQUESTED;
      endif;
    endif;
    -- own_safe is registered, so it is taken only while the mode stays in Write
    if FIX_OWN_WINDOW & debt >= REFRESH_LIMIT - 1 & safe & refresh = REF_IDLE
       & (!FIX_OWN_SAFE_EDGE | exit = NO_EXIT) then
      refresh := REF_REQUESTED;
      if !room_idle then recovery := AFTER_WINDOW; endif;
    endif;
  endif;

  -- ticks come every few P1s below the limit; at the limit the lead to the next tick starts
  -- in any cycle, and the REFsb must be placed before it ends
  if debt < REFRESH_LIMIT then undefine tick_wait; endif;
  if refresh_wait = 0 then
    debt := debt + 1;
    refresh_wait := REFRESH_PHASES;
  elsif debt = REFRESH_LIMIT & !isundefined(tick_wait) then
    assert tick_wait > 0 "refresh debt above the limit";
    tick_wait := tick_wait - 1;
  endif;
  if debt = REFRESH_LIMIT & lead_in then tick_wait := FORCE_LEAD; endif;
  if debt = REFRESH_LIMIT then
    if !FIX_OWN_WINDOW | (refresh = REF_IDLE & lead_in) then
      recovery := AFTER_FORCED;
      refresh := REF_URGENT;
    endif;
  endif;
  if FIX_REFSB_HOLD & refresh = REF_REQUESTED then drop_batch(FIX_CUT_FIRST); endif;

  -- update: drain, its read phase, then stop and acknowledge once the data bus is quiet
  if update = UPD_PREPARE then
    if FIX_UPDATE_DRAIN then
      if update_step = STEP_DRAIN & drain_done & !busy_before then update_step := STEP_DONE; endif;
      if update_step = STEP_PHASE & !batch_left() then update_step := STEP_DONE; endif;
      if drained | update_wait >= UPDATE_LIMIT - QUIESCE_CYCLES then
        update := UPD_STOP;
        undefine update_step;
      endif;
    else
      if update_step = STEP_PHASE & mode != PREP & read_count() = 0 then
        update_step := STEP_DONE;
      endif;
      if update_step = STEP_DRAIN & read_count() = 0 then update_step := STEP_DONE; endif;
      if ((mode = WRITE | (mode = READ & read_count() = 0)) & update_step = STEP_DONE
          & write_count() <= WM_LOW_BEFORE) | update_wait >= UPDATE_LIMIT / 2 then
        update := UPD_STOP;
        undefine update_step;
      endif;
    endif;
  elsif update = UPD_STOP then
    if data_busy = 0 then
      update := UPD_ACK;
      update_hold := 0;
    endif;
  elsif update = UPD_ACK then
    if update_hold = UPDATE_CYCLES then
      update := UPD_OVER;
      undefine update_hold;
      undefine update_wait;
    else
      update_hold := update_hold + 1;
    endif;
  endif;
  if update = UPD_PREPARE | update = UPD_STOP then
    assert update_wait < UPDATE_LIMIT "update not acknowledged within phyupd_limit";
    update_wait := update_wait + 1;
  endif;
  if update_in then
    update := UPD_PREPARE;
    update_wait := 0;
    if FIX_UPDATE_DRAIN then
      update_step := STEP_DRAIN;
      update_open := true;
    elsif mode != WRITE then
      update_step := STEP_PHASE;
    elsif read_count() > 0 then
      update_step := STEP_DRAIN;
    else
      update_step := STEP_DONE;
    endif;
  endif;

  if !(update = UPD_PREPARE & update_step = STEP_DRAIN) then undefine update_open; endif;

  -- urgent owner service
  if served_owner then
    undefine urgent_wait;
  endif;

  -- ages, timers and arrivals
  for w: write_index do
    if URGENCY & writes[w].valid & writes[w].age < AGE_CAP then writes[w].age := writes[w].age + 1; endif;
  endfor;
  for r: read_index do
    if reads[r].valid & reads[r].age < AGE_CAP & (URGENCY | reads[r].age < BATCH_TIME) then
      reads[r].age := reads[r].age + 1;
    endif;
  endfor;
  for b: bank_t do
    count_down(t_act[b]);
    count_down(t_col[b]);
    count_down(t_pre[b]);
  endfor;
  count_down(t_rd);
  count_down(t_wr);
  if data_busy > 0 then data_busy := data_busy - 1; endif;

  -- host reads come no faster than write phases drain capture's backlog
  if read_in then insert_read(read_bank, read_row); endif;
  if exit = P1 | exit = W3 | exit = W4 | exit = U then read_credit := false; endif;
  if mode = WRITE & write_count() <= CREDIT_LEVEL & held = 0 then read_credit := true; endif;
  -- the recovery after a forced REFsb beside an update lasts until the update ends
  if settled() & !(recovery = AFTER_FORCED & update != UPD_IDLE & update != UPD_OVER) then
    recovery := SETTLED;
  endif;

  if capture_in then
    -- a record lost after a forced REFsb is outside the loss budget
    if held < HEADROOM | recovery != AFTER_FORCED then
      assert held < HEADROOM "capture record lost";
      held := held + 1;
    endif;
    capture_wait := CAPTURE_GAP - 1;
  elsif capture_wait > 0 then
    capture_wait := capture_wait - 1;
  endif;
  if held > 0 & write_count() < WRITES then
    insert_write(capture_bank);
    held := held - 1;
    next_bank := capture_bank;
    for b: bank_t do
      if b != capture_bank then next_bank := b; endif;
    endfor;
    capture_bank := next_bank;
  endif;

  -- the urgent bound stops while an update or a refresh holds the bus, and restarts after
  -- a refresh at the limit
  find_owner();
  if owner.valid then
    if isundefined(urgent_wait) | refresh = REF_URGENT then
      urgent_wait := 0;
    elsif !stopped & refresh = REF_IDLE then
      assert urgent_wait < URGENT_BOUND "urgent owner not served within the bound";
      urgent_wait := urgent_wait + 1;
    endif;
  else
    undefine urgent_wait;
  endif;
end;

ruleset first: bank_t do
startstate
begin
  for w: write_index do
    undefine writes[w];
    writes[w].valid := false;
    for r: read_index do write_older[w][r] := false; endfor;
  endfor;
  for r: read_index do
    undefine reads[r];
    reads[r].valid := false;
  endfor;
  undefine owner;
  owner.valid := false;
  held := 0;
  capture_wait := 0;
  capture_bank := first;
  read_credit := true;
  mode := WRITE;
  column_seen := false;
  switch_cycles := 0;
  idle_cycles := 0;
  undefine prep_cycles;
  urgent_batch := false;
  for b: bank_t do
    open[b] := false;
    undefine open_row[b];
    t_act[b] := 0;
    t_col[b] := 0;
    t_pre[b] := 0;
  endfor;
  t_rd := 0;
  t_wr := 0;
  data_busy := 0;
  debt := 0;
  refresh_wait := REFRESH_PHASES;
  refresh := REF_IDLE;
  undefine tick_wait;
  update := UPD_IDLE;
  undefine update_wait;
  undefine update_hold;
  undefine update_step;
  undefine update_open;
  undefine urgent_wait;
  undefine batch_wait;
  recovery := SETTLED;
end;
endruleset;

-- the lead before the tick that would pass the limit starts once in any cycle at the limit,
-- in the update run only beside an update, to keep the run within its time
function lead_allowed(lead_in: boolean): boolean;
begin
  if !lead_in then return true; endif;
  if UPDATES & (update = UPD_IDLE | update = UPD_OVER) then return false; endif;
  return debt = REFRESH_LIMIT & isundefined(tick_wait);
end;

-- the search ends once a forced REFsb is placed outside an update, because the budgets
-- leave the recovery after it out, and once capture has settled after the update
function running(): boolean;
begin
  if update = UPD_OVER & settled() then return false; endif;
  return !(recovery = AFTER_FORCED & refresh = REF_IDLE & (update = UPD_IDLE | update = UPD_OVER));
end;

-- an update arrives only in Write and from Window on, where the own-index rules meet it,
-- to keep the update run within its time
function update_allowed(update_in: boolean): boolean;
begin
  return !update_in | (UPDATES & update = UPD_IDLE & debt >= REFRESH_LIMIT - 1 & mode = WRITE);
end;

ruleset capture_in: boolean; update_in: boolean; lead_in: boolean do
  rule "cycle"
    (!capture_in | capture_wait = 0) & update_allowed(update_in)
    & lead_allowed(lead_in) & running()
  ==>
  begin
    cycle(capture_in, false, capture_bank, CAPTURE_ROW, update_in, lead_in);
  end;
endruleset;

ruleset capture_in: boolean; update_in: boolean; lead_in: boolean; b: bank_t; row: row_e do
  rule "cycle with a host read"
    (!capture_in | capture_wait = 0) & update_allowed(update_in)
    & read_credit & read_count() < READS & lead_allowed(lead_in) & running()
  ==>
  begin
    cycle(capture_in, true, b, row, update_in, lead_in);
  end;
endruleset;

invariant "a closed bank has no open row"
  forall b: bank_t do open[b] | isundefined(open_row[b]) endforall;
