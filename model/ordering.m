-- host and capture requests meeting on one burst address
--
-- Addresses 0 and 1 stand for one contested burst and one other burst. A line
-- has two halves. A partial write (AXI strobes, or the final half burst of a
-- capture) writes half 0 only. Every write gets a version number at insert,
-- so a line holds the version that last wrote each half.

const
  WQ_DEPTH: 2;
  RQ_DEPTH: 2;
  RET_DEPTH: 2;
  ADDRS: 2;
  TAG_WINDOW: 2;
  CAP_BURSTS: 3;
  AXI_WRITES: 2;
  HOST_READS: 2;
  ARMS: 1;
  REQUESTS: 4;
  WRITES: CAP_BURSTS + AXI_WRITES;

  -- review fixes; false restores the rule from before the fix
  FIX_TAG_WINDOW: true;
  FIX_ARM_GUARD: true;
  FIX_BLOCK_ONE: true;
  FIX_PIN_COUNT: true;
  FIX_SAME_CYCLE: true;

type
  wq_index: 0..WQ_DEPTH-1;
  rq_index: 0..RQ_DEPTH-1;
  slot_index: 0..RET_DEPTH-1;
  addr_t: 0..ADDRS-1;
  half_t: 0..1;
  version_t: 0..WRITES;
  tag_t: 0..TAG_WINDOW-1;
  cap_seq_t: 0..CAP_BURSTS-1;
  cap_count_t: 0..CAP_BURSTS;
  line_t: array [half_t] of version_t;

  wq_state_e: enum { WQ_FREE, WQ_QUEUED, WQ_HELD };

  wq_entry_t: record
    state: wq_state_e;
    addr: addr_t;
    full: boolean;
    capture: boolean;
    tag: tag_t;
    seq: cap_seq_t;
    data: version_t;
    pins: 0..RET_DEPTH;
  end;

  rq_entry_t: record
    valid: boolean;
    addr: addr_t;
    blocked: boolean;
    block_on: wq_index;
    urgent: boolean;
    slot: slot_index;
  end;

  ret_state_e: enum { RET_FREE, RET_WAIT, RET_COPY, RET_FULL };

  ret_slot_t: record
    state: ret_state_e;
    addr: addr_t;
    floor: line_t;
    copy_from: wq_index;
    data: line_t;
  end;

  lookup_t: record
    valid: boolean;
    addr: addr_t;
    slot: slot_index;
  end;

  done_t: record
    tag: tag_t;
    seq: cap_seq_t;
  end;

var
  wq: array [wq_index] of wq_entry_t;
  wq_older: array [wq_index] of array [wq_index] of boolean;
  rq: array [rq_index] of rq_entry_t;
  ret: array [slot_index] of ret_slot_t;
  ret_alloc: slot_index;
  ret_head: slot_index;
  lookup: lookup_t;
  mem: array [addr_t] of line_t;

  -- ghost view of every write, by version
  next_version: version_t;
  version_addr: array [version_t] of addr_t;
  version_full: array [version_t] of boolean;
  latest: array [addr_t] of line_t;

  -- capture sequence and committed pointer
  cap_handed: cap_count_t;
  cap_base: cap_count_t;
  epoch_handed: cap_count_t;
  epoch_commit: cap_count_t;
  bitmap: array [tag_t] of boolean;
  completed: array [cap_seq_t] of boolean;
  done_fifo: array [cap_seq_t] of done_t;
  done_count: cap_count_t;
  arms_left: 0..ARMS;

  axi_left: 0..AXI_WRITES;
  reads_left: 0..HOST_READS;
  requests_left: 0..REQUESTS;

function matches_queued(a: addr_t; e: wq_index): boolean;
begin
  return wq[e].state = WQ_QUEUED & wq[e].addr = a;
end;

-- an unissued write with no older unissued write to its address
function wq_pending(e: wq_index): boolean;
begin
  if wq[e].state != WQ_QUEUED then return false; endif;
  for k: wq_index do
    if k != e & matches_queued(wq[e].addr, k) & wq_older[e][k] then
      return false;
    endif;
  endfor;
  return true;
end;

-- youngest unissued write to an address, or -1
function youngest_match(a: addr_t): -1..WQ_DEPTH-1;
var found: -1..WQ_DEPTH-1;
begin
  found := -1;
  for k: wq_index do
    if matches_queued(a, k) then
      if found = -1 then
        found := k;
      elsif wq_older[k][found] then
        found := k;
      endif;
    endif;
  endfor;
  return found;
end;

function queued_to(a: addr_t): boolean;
begin
  for k: wq_index do
    if matches_queued(a, k) then return true; endif;
  endfor;
  return false;
end;

function urgent_read_waiting(): boolean;
begin
  for r: rq_index do
    if rq[r].valid & rq[r].urgent then return true; endif;
  endfor;
  return false;
end;

function rq_free_entry(): -1..RQ_DEPTH-1;
begin
  for r: rq_index do
    if !rq[r].valid then return r; endif;
  endfor;
  return -1;
end;

function wq_free_entry(): -1..WQ_DEPTH-1;
begin
  for k: wq_index do
    if wq[k].state = WQ_FREE then return k; endif;
  endfor;
  return -1;
end;

procedure free_entry(e: wq_index);
begin
  undefine wq[e];
  wq[e].state := WQ_FREE;
end;

procedure insert_write(a: addr_t; full: boolean; capture: boolean);
var e: wq_index;
begin
  assert wq_free_entry() != -1 "insert without a free entry";
  e := wq_free_entry();
  next_version := next_version + 1;
  version_addr[next_version] := a;
  version_full[next_version] := full;
  latest[a][0] := next_version;
  if full then latest[a][1] := next_version; endif;

  for k: wq_index do
    wq_older[e][k] := k != e & wq[k].state = WQ_QUEUED;
    wq_older[k][e] := false;
  endfor;

  undefine wq[e];
  wq[e].state := WQ_QUEUED;
  wq[e].addr := a;
  wq[e].full := full;
  wq[e].capture := capture;
  wq[e].data := next_version;
  wq[e].pins := 0;
  if capture then
    wq[e].tag := epoch_handed % TAG_WINDOW;
    wq[e].seq := cap_handed;
  endif;
end;

procedure unblock_on(e: wq_index);
begin
  for r: rq_index do
    if rq[r].valid & rq[r].blocked then
      if FIX_BLOCK_ONE then
        if rq[r].block_on = e then
          rq[r].blocked := false;
          undefine rq[r].block_on;
        endif;
      elsif !queued_to(rq[r].addr) then
        rq[r].blocked := false;
        undefine rq[r].block_on;
      endif;
    endif;
  endfor;
end;

-- WR on the DFI; data reaches the device in command order
procedure issue_write(e: wq_index; pin_now: boolean);
var a: addr_t;
begin
  assert wq_pending(e) "write issued ahead of an older write to its address";
  a := wq[e].addr;
  mem[a][0] := wq[e].data;
  if wq[e].full then mem[a][1] := wq[e].data; endif;

  if wq[e].capture then
    done_fifo[done_count].tag := wq[e].tag;
    done_fifo[done_count].seq := wq[e].seq;
    done_count := done_count + 1;
  endif;

  for k: wq_index do
    wq_older[k][e] := false;
    wq_older[e][k] := false;
  endfor;

  wq[e].state := WQ_HELD;
  unblock_on(e);
  if wq[e].pins = 0 & !pin_now then
    free_entry(e);
  endif;
end;

procedure pin(e: wq_index);
begin
  assert wq[e].state != WQ_FREE "pin of a free write queue entry";
  if FIX_PIN_COUNT then
    wq[e].pins := wq[e].pins + 1;
  else
    wq[e].pins := 1;
  endif;
end;

procedure unpin(e: wq_index);
begin
  assert wq[e].state != WQ_FREE "unpin of a free write queue entry";
  assert wq[e].pins > 0 "unpin of an entry that is not pinned";
  if FIX_PIN_COUNT then
    wq[e].pins := wq[e].pins - 1;
  else
    wq[e].pins := 0;
  endif;
  if wq[e].pins = 0 & wq[e].state = WQ_HELD then
    free_entry(e);
  endif;
end;

-- read chunk looked up against the write queue; match is the entry that the
-- lookup saw as the youngest unissued write
procedure resolve_lookup(match: -1..WQ_DEPTH-1; match_full: boolean; match_issued: boolean);
var r: -1..RQ_DEPTH-1;
    s: slot_index;
begin
  s := lookup.slot;
  if match != -1 & match_full then
    pin(match);
    ret[s].state := RET_COPY;
    ret[s].copy_from := match;
  else
    r := rq_free_entry();
    assert r != -1 "read queue insert without a free entry";
    rq[r].valid := true;
    rq[r].addr := lookup.addr;
    rq[r].slot := s;
    rq[r].urgent := false;
    if match != -1 & !(match_issued & FIX_SAME_CYCLE) then
      rq[r].blocked := true;
      rq[r].block_on := match;
    else
      rq[r].blocked := false;
    endif;
  endif;
  undefine lookup;
  lookup.valid := false;
end;

procedure commit_check(a: addr_t; data: line_t; floor: line_t);
begin
  for h: half_t do
    if data[h] != 0 then
      assert version_addr[data[h]] = a "read returned another address's data";
      assert h = 0 | version_full[data[h]] "read returned bytes a write did not write";
    endif;
    assert data[h] >= floor[h] "read returned data older than a write before its AR";
  endfor;
end;

startstate
begin
  for e: wq_index do
    undefine wq[e];
    wq[e].state := WQ_FREE;
    for k: wq_index do wq_older[e][k] := false; endfor;
  endfor;
  for r: rq_index do
    undefine rq[r];
    rq[r].valid := false;
  endfor;
  for s: slot_index do
    undefine ret[s];
    ret[s].state := RET_FREE;
  endfor;
  ret_alloc := 0;
  ret_head := 0;
  undefine lookup;
  lookup.valid := false;
  for a: addr_t do
    for h: half_t do
      mem[a][h] := 0;
      latest[a][h] := 0;
    endfor;
  endfor;
  next_version := 0;
  undefine version_addr;
  undefine version_full;

  cap_handed := 0;
  cap_base := 0;
  epoch_handed := 0;
  epoch_commit := 0;
  for t: tag_t do bitmap[t] := false; endfor;
  for q: cap_seq_t do completed[q] := false; endfor;
  undefine done_fifo;
  done_count := 0;
  arms_left := ARMS;
  axi_left := AXI_WRITES;
  reads_left := HOST_READS;
  requests_left := REQUESTS;
end;

-- capture hands a burst to the write queue
ruleset a: addr_t; full: boolean do
  rule "capture insert"
    cap_handed < CAP_BURSTS
    & requests_left > 0
    & wq_free_entry() != -1
    & (!FIX_TAG_WINDOW | epoch_handed - epoch_commit < TAG_WINDOW)
  ==>
  begin
    insert_write(a, full, true);
    cap_handed := cap_handed + 1;
    requests_left := requests_left - 1;
    epoch_handed := epoch_handed + 1;
  end;
endruleset;

-- AXI write chunk; B is sent once it is in the queue
ruleset a: addr_t; full: boolean do
  rule "axi write insert"
    axi_left > 0 & requests_left > 0 & wq_free_entry() != -1
  ==>
  begin
    insert_write(a, full, false);
    axi_left := axi_left - 1;
    requests_left := requests_left - 1;
  end;
endruleset;

-- AR accepted; the floor is every write already in the queue or in DRAM
ruleset a: addr_t do
  rule "axi read accept"
    reads_left > 0 & requests_left > 0 & !lookup.valid & ret[ret_alloc].state = RET_FREE
  ==>
  begin
    reads_left := reads_left - 1;
    requests_left := requests_left - 1;
    ret[ret_alloc].state := RET_WAIT;
    ret[ret_alloc].addr := a;
    ret[ret_alloc].floor := latest[a];
    undefine ret[ret_alloc].data;
    lookup.valid := true;
    lookup.addr := a;
    lookup.slot := ret_alloc;
    ret_alloc := (ret_alloc + 1) % RET_DEPTH;
  end;
endruleset;

function lookup_can_resolve(): boolean;
var match: -1..WQ_DEPTH-1;
begin
  if !lookup.valid then return false; endif;
  if rq_free_entry() != -1 then return true; endif;
  match := youngest_match(lookup.addr);
  if match = -1 then return false; endif;
  return wq[match].full;
end;

rule "read lookup"
  lookup_can_resolve()
==>
var match: -1..WQ_DEPTH-1;
begin
  match := youngest_match(lookup.addr);
  resolve_lookup(match, match != -1 & wq[match].full, false);
end;

-- the lookup and the WR of the entry it matches share one clock edge
ruleset e: wq_index do
  rule "read lookup meets write issue"
    lookup.valid
    & youngest_match(lookup.addr) = e
    & wq_pending(e)
    & !urgent_read_waiting()
    & (rq_free_entry() != -1 | wq[e].full)
  ==>
  var full_now: boolean;
  begin
    full_now := wq[e].full;
    issue_write(e, full_now & FIX_SAME_CYCLE);
    if full_now & wq[e].state = WQ_FREE then
      -- the pin arrives for an entry that the issue edge already freed
      error "pin lands on an entry freed in the same cycle";
    endif;
    resolve_lookup(e, full_now, true);
  end;
endruleset;

-- an urgent read forces read mode, and writes wait for it
ruleset e: wq_index do
  rule "write issue"
    wq_pending(e) & !urgent_read_waiting()
  ==>
  begin
    issue_write(e, false);
  end;
endruleset;

ruleset r: rq_index do
  rule "read ages past the cap"
    rq[r].valid & !rq[r].urgent & !(FIX_BLOCK_ONE & rq[r].blocked)
  ==>
  begin
    rq[r].urgent := true;
  end;
endruleset;

ruleset r: rq_index do
  rule "read issue"
    rq[r].valid & !rq[r].blocked
  ==>
  var s: slot_index;
  begin
    s := rq[r].slot;
    assert ret[s].state = RET_WAIT "read data for a slot that does not wait";
    ret[s].data := mem[rq[r].addr];
    ret[s].state := RET_FULL;
    undefine rq[r];
    rq[r].valid := false;
  end;
endruleset;

ruleset s: slot_index do
  rule "forward copy"
    ret[s].state = RET_COPY
  ==>
  var e: wq_index;
  begin
    e := ret[s].copy_from;
    assert wq[e].state != WQ_FREE "copy from a free write queue entry";
    ret[s].data[0] := wq[e].data;
    ret[s].data[1] := wq[e].data;
    ret[s].state := RET_FULL;
    undefine ret[s].copy_from;
    unpin(e);
  end;
endruleset;

-- R in AR order
rule "read return"
  ret[ret_head].state = RET_FULL
==>
begin
  commit_check(ret[ret_head].addr, ret[ret_head].data, ret[ret_head].floor);
  undefine ret[ret_head];
  ret[ret_head].state := RET_FREE;
  ret_head := (ret_head + 1) % RET_DEPTH;
end;

-- last data beat of the oldest issued capture write leaves the DFI
rule "capture write done"
  done_count > 0
==>
var d: done_t;
begin
  d := done_fifo[0];
  assert !bitmap[d.tag] "completion tag already set in the bitmap";
  bitmap[d.tag] := true;
  completed[d.seq] := true;
  for i: cap_seq_t do
    if i + 1 < done_count then
      done_fifo[i] := done_fifo[i + 1];
    endif;
  endfor;
  done_count := done_count - 1;
  undefine done_fifo[done_count];
end;

rule "commit advance"
  epoch_commit < epoch_handed & bitmap[epoch_commit % TAG_WINDOW]
==>
begin
  assert completed[cap_base + epoch_commit] "committed pointer passed a write still in flight";
  bitmap[epoch_commit % TAG_WINDOW] := false;
  epoch_commit := epoch_commit + 1;
end;

-- ARM of the next capture
rule "arm"
  arms_left > 0
  & (!FIX_ARM_GUARD
     | (done_count = 0 & epoch_commit = epoch_handed))
==>
begin
  arms_left := arms_left - 1;
  cap_base := cap_handed;
  epoch_handed := 0;
  epoch_commit := 0;
  for t: tag_t do bitmap[t] := false; endfor;
end;

invariant "tags in flight stay inside the window"
  !FIX_TAG_WINDOW | epoch_handed - epoch_commit <= TAG_WINDOW;

invariant "a blocked read waits on a queued write to its address"
  forall r: rq_index do
    (rq[r].valid & rq[r].blocked & FIX_BLOCK_ONE)
    -> (wq[rq[r].block_on].state = WQ_QUEUED & wq[rq[r].block_on].addr = rq[r].addr)
  endforall;

invariant "a pinned entry is never free"
  forall s: slot_index do
    ret[s].state = RET_COPY -> wq[ret[s].copy_from].state != WQ_FREE
  endforall;

liveness "every request completes"
  forall e: wq_index do wq[e].state = WQ_FREE endforall
  & forall r: rq_index do !rq[r].valid endforall
  & forall s: slot_index do ret[s].state = RET_FREE endforall
  & !lookup.valid
  & done_count = 0
  & epoch_commit = epoch_handed;
