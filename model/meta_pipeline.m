-- The metadata pipeline cycle by cycle: one set of one way, two pages that map
-- to it, two MSHRs, a two-entry victim buffer, one lock-table entry and two
-- requesters. One rule is one clock cycle. The near memory answers fills and
-- write-backs in any order and can fail one write-back. Every entry version is
-- a count of updates, so a stale fill or a late write-back shows up as a
-- smaller version than the ghost copy.

const
  PAGES: 2;
  MSHRS: 2;
  VICTIMS: 2;
  REQUESTERS: 2;
  VERSIONS: 5;

type
  page_t: 0..PAGES-1;
  mshr_t: 0..MSHRS-1;
  victim_t: 0..VICTIMS-1;
  requester_t: 0..REQUESTERS-1;
  version_t: 0..VERSIONS-1;
  wait_t: enum {W_IDLE, W_ISSUE, W_PIPE, W_FILL, W_MSHR, W_SET, W_UNLOCK, W_DONE};
  answer_t: enum {A_HIT, A_MISS, A_MSHR_FULL, A_SET_BUSY, A_PINNED, A_LOCKED};

  request_stage_t: record
    valid: boolean;
    who: requester_t;
    page: page_t;
    locks: boolean;
  end;

var
  -- cache: one set of one way
  way_valid: boolean;
  way_page: page_t;
  way_version: version_t;
  way_dirty: boolean;

  -- lock table
  lock_valid: boolean;
  lock_page: page_t;

  -- misses
  mshr_valid: array [mshr_t] of boolean;
  mshr_page: array [mshr_t] of page_t;
  mshr_owner: array [mshr_t] of requester_t;
  mshr_issued: array [mshr_t] of boolean;
  mshr_data_valid: array [mshr_t] of boolean;
  mshr_data: array [mshr_t] of version_t;

  -- victim buffer
  victim_valid: array [victim_t] of boolean;
  victim_page: array [victim_t] of page_t;
  victim_version: array [victim_t] of version_t;
  victim_in_flight: array [victim_t] of boolean;
  victim_age: array [victim_t] of 0..1;    -- 0 is older when two hold one page

  -- near memory
  table_version: array [page_t] of version_t;
  failures_left: 0..1;

  -- pipeline: the request stage, then the answer on its way back
  stage: request_stage_t;
  answer_valid: boolean;
  answer_who: requester_t;
  answer_kind: answer_t;

  -- requesters
  waiting: array [requester_t] of wait_t;
  target: array [requester_t] of page_t;
  wants_lock: array [requester_t] of boolean;
  woken: array [requester_t] of boolean;
  updates_left: array [requester_t] of 0..2;

  -- ghost copy of every entry
  latest: array [page_t] of version_t;
  finished: boolean;

function listening(who: requester_t): boolean;
begin
  return waiting[who] = W_PIPE | waiting[who] = W_FILL | waiting[who] = W_MSHR
         | waiting[who] = W_SET | waiting[who] = W_UNLOCK;
end;

procedure wake_all();
begin
  for who: requester_t do
    if listening(who) then woken[who] := true; endif;
  endfor;
end;

function write_back_pending(page: page_t): boolean;
begin
  for slot: victim_t do
    if victim_valid[slot] & victim_page[slot] = page & victim_in_flight[slot] then return true; endif;
  endfor;
  return false;
end;

function newest_victim(page: page_t): 0..VICTIMS;
var found: 0..VICTIMS;
begin
  found := VICTIMS;
  for slot: victim_t do
    if victim_valid[slot] & victim_page[slot] = page then
      if found = VICTIMS then
        found := slot;
      elsif victim_age[slot] > victim_age[found] then
        found := slot;
      endif;
    endif;
  endfor;
  return found;
end;

function free_victim(): 0..VICTIMS;
begin
  for slot: victim_t do
    if !victim_valid[slot] then return slot; endif;
  endfor;
  return VICTIMS;
end;

function free_mshr(): 0..MSHRS;
begin
  for slot: mshr_t do
    if !mshr_valid[slot] then return slot; endif;
  endfor;
  return MSHRS;
end;

function mshr_for(page: page_t): boolean;
begin
  for slot: mshr_t do
    if mshr_valid[slot] & mshr_page[slot] = page then return true; endif;
  endfor;
  return false;
end;

-- Evict the resident entry into the victim buffer, if it is dirty
procedure evict();
var slot: 0..VICTIMS;
begin
  if way_valid & way_dirty then
    slot := free_victim();
    assert slot != VICTIMS "eviction without a victim slot";
    -- a newer victim of a page waits behind the older one's write-back
    if newest_victim(way_page) != VICTIMS then
      victim_age[slot] := 1;
    else
      victim_age[slot] := 0;
    endif;
    victim_valid[slot] := true;
    victim_page[slot] := way_page;
    victim_version[slot] := way_version;
    victim_in_flight[slot] := false;
  endif;
  way_valid := false;
end;

procedure install(page: page_t; version: version_t);
begin
  assert version = latest[page] "a fill installed a stale entry";
  evict();
  way_valid := true;
  way_page := page;
  way_version := version;
  way_dirty := false;
end;

-- The answer a request gets in the pipeline
function classify(page: page_t; locks: boolean): answer_t;
begin
  if way_valid & way_page = page then
    if locks & lock_valid then return A_LOCKED; endif;
    return A_HIT;
  endif;
  if mshr_for(page) then return A_MISS; endif;
  if lock_valid & way_valid & way_page = lock_page then return A_PINNED; endif;
  if free_mshr() = MSHRS then return A_MSHR_FULL; endif;
  if way_valid & way_dirty & free_victim() = VICTIMS then return A_SET_BUSY; endif;
  return A_MISS;
end;

-- One clock cycle. Inputs: which requester issues, and which memory response arrives
ruleset issuer: 0..REQUESTERS; response: 0..MSHRS + 2 * VICTIMS do
  rule "clock"
    true
  ==>
  var answer: answer_t;
      slot: 0..MSHRS;
      victim: 0..VICTIMS;
      who: requester_t;
  begin
    -- memory answers a fill or a write-back
    if response < MSHRS then
      if mshr_valid[response] & mshr_issued[response] & !mshr_data_valid[response] then
        mshr_data_valid[response] := true;
        mshr_data[response] := table_version[mshr_page[response]];
      endif;
    elsif response < MSHRS + VICTIMS then
      victim := response - MSHRS;
      if victim_valid[victim] & victim_in_flight[victim] then
        table_version[victim_page[victim]] := victim_version[victim];
        victim_valid[victim] := false;
        victim_in_flight[victim] := false;
        for other: victim_t do
          if victim_valid[other] & victim_page[other] = victim_page[victim] then
            victim_age[other] := 0;
          endif;
        endfor;
        wake_all();
      endif;
    elsif response < MSHRS + 2 * VICTIMS then
      -- a write-back answers SLVERR and is sent again later
      victim := response - MSHRS - VICTIMS;
      if victim_valid[victim] & victim_in_flight[victim] & failures_left > 0 then
        failures_left := failures_left - 1;
        victim_in_flight[victim] := false;
      endif;
    endif;

    -- the answer computed last cycle reaches its requester, which re-issues
    -- at once when a wake-up passed while the answer was on its way
    if answer_valid then
      who := answer_who;
      switch answer_kind
      case A_HIT:
        waiting[who] := W_DONE;
      case A_MISS:
        if waiting[who] = W_PIPE then waiting[who] := W_FILL; endif;
      case A_MSHR_FULL:
        waiting[who] := W_MSHR;
      case A_SET_BUSY:
        waiting[who] := W_SET;
      case A_PINNED:
        waiting[who] := W_UNLOCK;
      case A_LOCKED:
        waiting[who] := W_UNLOCK;
      endswitch;
      if waiting[who] != W_DONE & waiting[who] != W_ISSUE & woken[who] then
        waiting[who] := W_ISSUE;
      endif;
      answer_valid := false;
    endif;

    -- pipeline stage 2: decide on the request that entered last cycle
    if stage.valid then
      who := stage.who;
      answer := classify(stage.page, stage.locks);
      answer_valid := true;
      answer_who := who;
      answer_kind := answer;
      if answer = A_HIT then
        if stage.locks then
          lock_valid := true;
          lock_page := stage.page;
        else
          -- an update (reference bit, commit) dirties the entry
          if latest[stage.page] < VERSIONS - 1 then
            latest[stage.page] := latest[stage.page] + 1;
          endif;
          way_version := latest[stage.page];
          way_dirty := true;
          updates_left[who] := updates_left[who] - 1;
        endif;
      elsif answer = A_MISS & !mshr_for(stage.page) then
        victim := newest_victim(stage.page);
        if victim != VICTIMS then
          -- served from the victim buffer: the fill never overtakes the write-back
          install(stage.page, victim_version[victim]);
          way_dirty := true;
          wake_all();
        else
          slot := free_mshr();
          mshr_valid[slot] := true;
          mshr_page[slot] := stage.page;
          mshr_owner[slot] := who;
          mshr_issued[slot] := false;
          mshr_data_valid[slot] := false;
        endif;
      endif;
      stage.valid := false;
    endif;

    -- fills install through the pipeline slot when the set can take them
    for fill: mshr_t do
      if mshr_valid[fill] & mshr_data_valid[fill] then
        if !(lock_valid & way_valid & way_page = lock_page)
           & !(way_valid & way_dirty & free_victim() = VICTIMS) then
          if newest_victim(mshr_page[fill]) = VICTIMS then
            install(mshr_page[fill], mshr_data[fill]);
          endif;
          mshr_valid[fill] := false;
          wake_all();
        endif;
      endif;
    endfor;

    -- issue fills and write-backs; one write-back per entry at a time
    for fill: mshr_t do
      if mshr_valid[fill] & !mshr_issued[fill] & !write_back_pending(mshr_page[fill]) then
        mshr_issued[fill] := true;
      endif;
    endfor;
    for slot2: victim_t do
      if victim_valid[slot2] & !victim_in_flight[slot2] & victim_age[slot2] = 0
         & !write_back_pending(victim_page[slot2]) then
        victim_in_flight[slot2] := true;
      endif;
    endfor;

    -- a requester issues into the pipeline
    if issuer < REQUESTERS then
      if waiting[issuer] = W_ISSUE & !stage.valid then
        stage.valid := true;
        stage.who := issuer;
        stage.page := target[issuer];
        stage.locks := wants_lock[issuer];
        woken[issuer] := false;
        waiting[issuer] := W_PIPE;
      endif;
    endif;

    -- woken waiters go back to issue
    for waiter: requester_t do
      if (waiting[waiter] = W_FILL | waiting[waiter] = W_MSHR | waiting[waiter] = W_SET
          | waiting[waiter] = W_UNLOCK) & woken[waiter] then
        waiting[waiter] := W_ISSUE;
      endif;
    endfor;

    -- requesters start their next update, and the lock holder unlocks when done
    for starter: requester_t do
      if waiting[starter] = W_DONE & !wants_lock[starter] & updates_left[starter] > 0 then
        waiting[starter] := W_ISSUE;
      endif;
      if waiting[starter] = W_DONE & wants_lock[starter] & lock_valid then
        lock_valid := false;
        wake_all();
        wants_lock[starter] := false;
        updates_left[starter] := 0;
      endif;
    endfor;
  endrule;
endruleset;

-- Quiescence toggles a ghost bit, so that a finished run is not taken for a
-- deadlock while a stuck run, whose every rule leads back to itself, is
rule "quiescent"
  forall who: requester_t do waiting[who] = W_DONE & updates_left[who] = 0 endforall
  & forall slot: victim_t do !victim_valid[slot] endforall
==>
  finished := !finished;
endrule;

-- Requester 0 updates both pages in turn, requester 1 locks page 1 or updates
ruleset first_page: page_t; second_page: page_t; locker: boolean do
  startstate "requests"
    way_valid := false;
    way_page := 0;
    way_version := 0;
    way_dirty := false;
    lock_valid := false;
    lock_page := 0;
    for slot: mshr_t do
      mshr_valid[slot] := false;
      mshr_page[slot] := 0;
      mshr_owner[slot] := 0;
      mshr_issued[slot] := false;
      mshr_data_valid[slot] := false;
      mshr_data[slot] := 0;
    endfor;
    for slot: victim_t do
      victim_valid[slot] := false;
      victim_page[slot] := 0;
      victim_version[slot] := 0;
      victim_in_flight[slot] := false;
      victim_age[slot] := 0;
    endfor;
    for page: page_t do
      table_version[page] := 0;
      latest[page] := 0;
    endfor;
    failures_left := 1;
    finished := false;
    stage.valid := false;
    answer_valid := false;
    answer_who := 0;
    answer_kind := A_HIT;
    stage.who := 0;
    stage.page := 0;
    stage.locks := false;
    waiting[0] := W_ISSUE;
    target[0] := first_page;
    wants_lock[0] := false;
    woken[0] := false;
    updates_left[0] := 2;
    waiting[1] := W_ISSUE;
    target[1] := second_page;
    wants_lock[1] := locker;
    woken[1] := false;
    if locker then updates_left[1] := 0; else updates_left[1] := 2; endif;
  endstartstate;
endruleset;

invariant "a resident entry is the newest copy"
  way_valid -> way_version = latest[way_page];

invariant "one write-back per entry in flight"
  forall first: victim_t do forall second: victim_t do
    (first != second & victim_valid[first] & victim_valid[second]
     & victim_in_flight[first] & victim_in_flight[second])
    -> victim_page[first] != victim_page[second]
  endforall endforall;

invariant "the table never goes backwards"
  forall page: page_t do table_version[page] <= latest[page] endforall;

invariant "a quiet entry is in the table"
  forall page: page_t do
    (!(way_valid & way_page = page) & newest_victim(page) = VICTIMS) -> table_version[page] = latest[page]
  endforall;
