-- Page protocol between the tracker, the metadata unit, the migration engine
-- and the allocator, at the smallest size at which requests collide: one page,
-- one frame, one far slot, two host requests to one line and one job slot.
-- Each rule is one atomic step of one unit. Messages between units are
-- variables with at most one message per channel in flight, so steps of
-- different units interleave freely.

const
  REQUESTS: 2;

type
  request_t: 0..REQUESTS-1;
  version_t: 0..REQUESTS;          -- 0 is the page's first contents (all zero)
  page_state_t: enum {P_ZERO, P_NEAR, P_FAR, P_QUARANTINED};
  job_kind_t: enum {J_NONE, J_PROMOTE_READ, J_PROMOTE_WRITE, J_SERVE, J_ZERO_FILL, J_DEMOTE,
                    J_PROMOTE_BG, J_OTHER_PAGE};
  job_step_t: enum {S_IDLE, S_ALLOC, S_FAR_READ, S_DECODED, S_FRAME_WRITE, S_FRAME_WRITTEN,
                    S_COMMIT, S_UNLOCK, S_DRAIN, S_COMPRESSED, S_FAR_WRITE, S_FAR_WRITTEN,
                    S_DEMOTE_COMMIT, S_FAILED};
  request_step_t: enum {R_IDLE, R_HAZARD, R_LOOKUP, R_ANSWERED, R_WAIT_UNLOCK, R_WAIT_FRAME,
                        R_WAIT_LOCK, R_WAIT_FORWARD, R_NEAR, R_NEAR_WRITE, R_DONE};
  answer_t: enum {A_NONE, A_NEAR, A_ZERO, A_QUARANTINED, A_JOB, A_LOCKED, A_NO_LOCK, A_NO_FRAME};
  owner_t: enum {O_FREE, O_PAGE, O_JOB, O_FREEING};
  outcome_t: enum {C_FAR, C_ZERO, C_INCOMPRESSIBLE};

var
  -- page metadata, as the metadata unit holds it
  page_state: page_state_t;
  page_incompressible: boolean;
  lock_kind: job_kind_t;
  lock_abort: boolean;

  -- the tiers
  frame_data: version_t;
  frame_owner: owner_t;
  slot_data: version_t;
  slot_owner: owner_t;
  frame_writes: 0..2;              -- writes to the frame still waiting for their B

  -- the one job
  job_step: job_step_t;
  job_requester: request_t;
  job_data: version_t;
  job_error: boolean;
  job_has_frame: boolean;
  job_has_slot: boolean;
  job_outcome: outcome_t;

  -- host requests
  step: array [request_t] of request_step_t;
  is_write: array [request_t] of boolean;
  accepted_order: array [request_t] of 0..REQUESTS;
  answer: array [request_t] of answer_t;
  woken_unlock: array [request_t] of boolean;
  woken_frame: array [request_t] of boolean;
  holds_translation: array [request_t] of boolean;
  result: array [request_t] of version_t;
  poisoned: array [request_t] of boolean;


  -- bandwidth cap: room for one background job, and the sweep's reservation
  rate: boolean;
  room: boolean;
  reserved: boolean;

  -- ghost state for the checks
  accepted: 0..REQUESTS;
  host_value: version_t;
  errors_left: 0..1;
  error_seen: boolean;

-- A wake-up reaches every request that has issued a lookup and not yet
-- been woken, including one whose answer is still on its way
function listening(request: request_t): boolean;
begin
  return step[request] = R_LOOKUP | step[request] = R_ANSWERED | step[request] = R_WAIT_UNLOCK
         | step[request] = R_WAIT_LOCK | step[request] = R_WAIT_FRAME;
end;

function older_open(request: request_t): boolean;
begin
  for other: request_t do
    if other != request & step[other] != R_IDLE & step[other] != R_DONE
       & accepted_order[other] < accepted_order[request] then
      return true;
    endif;
  endfor;
  return false;
end;

function host_write_outstanding(): boolean;
begin
  for request: request_t do
    if is_write[request] & step[request] != R_IDLE & step[request] != R_DONE then
      return true;
    endif;
  endfor;
  return false;
end;

function translation_outstanding(): boolean;
begin
  for request: request_t do
    if holds_translation[request] then return true; endif;
  endfor;
  return false;
end;

procedure unlock();
begin
  assert lock_kind != J_NONE "unlock without a lock";
  lock_kind := J_NONE;
  lock_abort := false;
  for request: request_t do
    if listening(request) then woken_unlock[request] := true; endif;
  endfor;
end;

procedure finish(request: request_t);
begin
  if step[request] = R_DONE then error "request finished twice"; endif;
  step[request] := R_DONE;
  holds_translation[request] := false;
end;

procedure check_read(request: request_t);
begin
  if poisoned[request] then
    assert error_seen "poison without an error";
  else
    assert result[request] = host_value "read returned stale data";
  endif;
end;

procedure free_frame_now();
begin
  frame_owner := O_FREE;
  for request: request_t do
    if listening(request) then woken_frame[request] := true; endif;
  endfor;
end;

-- ---------------------------------------------------------------------------
-- Host requests
-- ---------------------------------------------------------------------------
ruleset request: request_t do

  rule "host accepts a read"
    step[request] = R_IDLE & accepted < REQUESTS
  ==>
    is_write[request] := false;
    accepted_order[request] := accepted;
    accepted := accepted + 1;
    step[request] := R_HAZARD;
  endrule;

  rule "host accepts a write"
    step[request] = R_IDLE & accepted < REQUESTS
  ==>
    is_write[request] := true;
    accepted_order[request] := accepted;
    accepted := accepted + 1;
    step[request] := R_HAZARD;
  endrule;

  -- The lookup is issued only once no older transaction to the line is open
  rule "tracker issues the lookup"
    step[request] = R_HAZARD & !older_open(request)
  ==>
    woken_unlock[request] := false;
    woken_frame[request] := false;
    step[request] := R_LOOKUP;
  endrule;

  -- One pipeline operation of the metadata unit
  rule "metadata unit answers a lookup"
    step[request] = R_LOOKUP
  ==>
    if lock_kind = J_PROMOTE_READ | lock_kind = J_PROMOTE_WRITE | lock_kind = J_SERVE
       | lock_kind = J_ZERO_FILL | lock_kind = J_PROMOTE_BG then
      answer[request] := A_LOCKED;
    elsif page_state = P_QUARANTINED then
      answer[request] := A_QUARANTINED;
    elsif page_state = P_NEAR then
      answer[request] := A_NEAR;
      holds_translation[request] := true;
      if is_write[request] then
        page_incompressible := false;
        if lock_kind = J_DEMOTE then lock_abort := true; endif;
      endif;
    elsif page_state = P_ZERO & !is_write[request] then
      answer[request] := A_ZERO;
    elsif lock_kind = J_OTHER_PAGE then
      answer[request] := A_NO_LOCK;
    elsif is_write[request] & frame_owner != O_FREE then
      answer[request] := A_NO_FRAME;
    elsif page_state = P_ZERO then
      lock_kind := J_ZERO_FILL;
      job_step := S_ALLOC;
      job_requester := request;
      answer[request] := A_LOCKED;
    elsif is_write[request] then
      lock_kind := J_PROMOTE_WRITE;
      job_step := S_ALLOC;
      job_requester := request;
      answer[request] := A_LOCKED;
    else
      lock_kind := J_PROMOTE_READ;
      job_step := S_ALLOC;
      job_requester := request;
      answer[request] := A_JOB;
    endif;
    step[request] := R_ANSWERED;
  endrule;

  rule "tracker takes the answer"
    step[request] = R_ANSWERED
  ==>
    switch answer[request]
    case A_NEAR:
      if is_write[request] then step[request] := R_NEAR_WRITE; else step[request] := R_NEAR; endif;
    case A_ZERO:
      result[request] := 0;
      poisoned[request] := false;
      check_read(request);
      finish(request);
    case A_QUARANTINED:
      poisoned[request] := true;
      if !is_write[request] then check_read(request); endif;
      finish(request);
    case A_JOB:
      step[request] := R_WAIT_FORWARD;
    case A_LOCKED:
      step[request] := R_WAIT_UNLOCK;
    case A_NO_LOCK:
      step[request] := R_WAIT_LOCK;
    case A_NO_FRAME:
      step[request] := R_WAIT_FRAME;
    endswitch;
  endrule;

  -- Waiters re-issue on the wake-up that matches their reason, counted from
  -- the cycle they issued
  rule "tracker wakes on an unlock"
    (step[request] = R_WAIT_UNLOCK | step[request] = R_WAIT_LOCK)
    & woken_unlock[request]
  ==>
    woken_unlock[request] := false;
    woken_frame[request] := false;
    step[request] := R_LOOKUP;
  endrule;

  rule "tracker wakes on a freed frame"
    step[request] = R_WAIT_FRAME & woken_frame[request]
  ==>
    woken_unlock[request] := false;
    woken_frame[request] := false;
    step[request] := R_LOOKUP;
  endrule;

  rule "write-wait timeout"
    step[request] = R_WAIT_FRAME
  ==>
    poisoned[request] := true;
    finish(request);
  endrule;

  rule "near read of the frame"
    step[request] = R_NEAR
  ==>
    assert frame_owner = O_PAGE | frame_owner = O_FREEING "read through a stale translation";
    result[request] := frame_data;
    poisoned[request] := false;
    check_read(request);
    finish(request);
  endrule;

  rule "near write of the frame"
    step[request] = R_NEAR_WRITE
  ==>
    assert frame_owner = O_PAGE | frame_owner = O_FREEING "write through a stale translation";
    frame_data := request + 1;
    host_value := request + 1;
    finish(request);
  endrule;

  rule "forwarded line arrives"
    step[request] = R_WAIT_FORWARD & job_requester = request
    & (job_step = S_DECODED | job_step = S_FAILED)
  ==>
    if job_step = S_FAILED then
      poisoned[request] := true;
    else
      result[request] := job_data;
      poisoned[request] := false;
    endif;
    check_read(request);
    finish(request);
  endrule;

endruleset;

-- ---------------------------------------------------------------------------
-- Another page's job occupies the only lock entry
-- ---------------------------------------------------------------------------
rule "another page takes the lock entry"
  lock_kind = J_NONE & job_step = S_IDLE
==>
  lock_kind := J_OTHER_PAGE;
endrule;

rule "another page frees the lock entry"
  lock_kind = J_OTHER_PAGE
==>
  unlock();
endrule;

-- ---------------------------------------------------------------------------
-- Bandwidth cap. Software may write BW_BYTES to zero once and lower
-- BW_BURST at any time. A started job never looks at the bucket again, so a
-- job that waited for it with the rate at zero would show up as a deadlock.
-- ---------------------------------------------------------------------------
rule "bucket refills"
  rate & !room
==>
  room := true;
endrule;

rule "BW_BYTES written to zero"
  rate
==>
  rate := false;
endrule;

rule "BW_BURST lowered"
  room
==>
  room := false;
endrule;

rule "sweep reserves a job's bytes"
  room & !reserved
==>
  room := false;
  reserved := true;
endrule;

-- ---------------------------------------------------------------------------
-- Sweep: conditional locks, each behind a reservation
-- ---------------------------------------------------------------------------
rule "sweep locks a near page for demotion"
  reserved & lock_kind = J_NONE & job_step = S_IDLE & page_state = P_NEAR & !page_incompressible
==>
  reserved := false;
  lock_kind := J_DEMOTE;
  job_step := S_DRAIN;
endrule;

rule "sweep locks a far page for promotion"
  reserved & lock_kind = J_NONE & job_step = S_IDLE & page_state = P_FAR
==>
  reserved := false;
  lock_kind := J_PROMOTE_BG;
  job_step := S_ALLOC;
endrule;

rule "sweep's lock fails and the reservation is dropped"
  reserved
==>
  reserved := false;
endrule;

-- ---------------------------------------------------------------------------
-- Promotions, serve and zero fill
-- ---------------------------------------------------------------------------
rule "job pops a frame"
  job_step = S_ALLOC
==>
  if frame_owner = O_FREE then
    frame_owner := O_JOB;
    job_has_frame := true;
    if lock_kind = J_ZERO_FILL then
      job_data := 0;
      job_step := S_FRAME_WRITE;
    else
      job_step := S_FAR_READ;
    endif;
  elsif lock_kind = J_PROMOTE_READ then
    lock_kind := J_SERVE;
    job_step := S_FAR_READ;
  else
    -- no frame for a write promotion, a zero fill or a background promotion
    job_step := S_UNLOCK;
  endif;
endrule;

rule "far stream read and decoded"
  job_step = S_FAR_READ
==>
  assert slot_owner = O_PAGE "far read of a slot the page does not own";
  job_data := slot_data;
  job_error := false;
  job_step := S_DECODED;
endrule;

rule "far stream fails its checks"
  job_step = S_FAR_READ & errors_left > 0
==>
  errors_left := errors_left - 1;
  error_seen := true;
  job_error := true;
  job_step := S_FAILED;
endrule;

rule "job continues after the decode"
  job_step = S_DECODED
  & (lock_kind != J_PROMOTE_READ & lock_kind != J_SERVE
     | step[job_requester] = R_DONE)
==>
  if lock_kind = J_SERVE then
    job_step := S_UNLOCK;
  else
    job_step := S_FRAME_WRITE;
  endif;
endrule;

rule "job quarantines after a stream error"
  job_step = S_FAILED
  & (lock_kind != J_PROMOTE_READ & lock_kind != J_SERVE
     | step[job_requester] = R_DONE)
==>
  page_state := P_QUARANTINED;
  if job_has_frame then
    frame_owner := O_FREEING;
    job_has_frame := false;
  endif;
  job_step := S_UNLOCK;
endrule;

rule "frame write issued"
  job_step = S_FRAME_WRITE
==>
  assert frame_owner = O_JOB "job writes a frame it does not hold";
  frame_data := job_data;
  frame_writes := frame_writes + 1;
  job_step := S_FRAME_WRITTEN;
endrule;

rule "frame write answers OKAY"
  job_step = S_FRAME_WRITTEN & frame_writes > 0
==>
  frame_writes := frame_writes - 1;
  job_step := S_COMMIT;
endrule;

-- A near SLVERR fails the job before it commits and retires the frame
rule "frame write answers SLVERR"
  job_step = S_FRAME_WRITTEN & frame_writes > 0 & errors_left > 0
==>
  errors_left := errors_left - 1;
  frame_writes := frame_writes - 1;
  frame_owner := O_FREEING;  -- retired: the model lets it return, as a fresh frame would
  job_has_frame := false;
  job_step := S_UNLOCK;
endrule;

rule "promotion or zero fill commits NEAR"
  job_step = S_COMMIT
==>
  assert lock_kind != J_NONE & lock_kind != J_DEMOTE "commit without a lock";
  if page_state = P_FAR then
    slot_owner := O_FREEING;
  endif;
  page_state := P_NEAR;
  page_incompressible := false;
  frame_owner := O_PAGE;
  job_has_frame := false;
  job_step := S_UNLOCK;
endrule;

rule "job unlocks"
  job_step = S_UNLOCK
==>
  unlock();
  job_step := S_IDLE;
endrule;

-- ---------------------------------------------------------------------------
-- Demotion
-- ---------------------------------------------------------------------------
rule "demotion drains host writes and reads the frame"
  job_step = S_DRAIN & !host_write_outstanding()
==>
  assert frame_owner = O_PAGE "demotion reads a frame the page does not own";
  job_data := frame_data;
  if frame_data = 0 then
    job_outcome := C_ZERO;
    job_step := S_DEMOTE_COMMIT;
  else
    job_step := S_COMPRESSED;
  endif;
endrule;

rule "demotion gives up after an abort"
  job_step = S_DRAIN & lock_abort
==>
  job_step := S_UNLOCK;
endrule;

rule "page turns out incompressible"
  job_step = S_COMPRESSED
==>
  job_outcome := C_INCOMPRESSIBLE;
  job_step := S_DEMOTE_COMMIT;
endrule;

rule "demotion allocates a far slot"
  job_step = S_COMPRESSED
==>
  if slot_owner = O_FREE then
    slot_owner := O_JOB;
    job_has_slot := true;
    job_outcome := C_FAR;
    job_step := S_FAR_WRITE;
  else
    job_step := S_UNLOCK;  -- empty ring
  endif;
endrule;

rule "far write completes"
  job_step = S_FAR_WRITE
==>
  assert slot_owner = O_JOB "far write to a slot the job does not hold";
  slot_data := job_data;
  job_step := S_DEMOTE_COMMIT;
endrule;

rule "far write fails"
  job_step = S_FAR_WRITE & errors_left > 0
==>
  errors_left := errors_left - 1;
  slot_owner := O_FREEING;
  job_has_slot := false;
  job_step := S_UNLOCK;
endrule;

-- One conditional commit for every outcome
rule "demotion commits"
  job_step = S_DEMOTE_COMMIT
==>
  assert lock_kind = J_DEMOTE "demotion commit without its lock";
  if lock_abort then
    if job_has_slot then
      slot_owner := O_FREEING;
      job_has_slot := false;
    endif;
  else
    switch job_outcome
    case C_FAR:
      page_state := P_FAR;
      slot_owner := O_PAGE;
      job_has_slot := false;
      frame_owner := O_FREEING;
    case C_ZERO:
      page_state := P_ZERO;
      frame_owner := O_FREEING;
    case C_INCOMPRESSIBLE:
      page_incompressible := true;
    endswitch;
  endif;
  job_step := S_UNLOCK;
endrule;

-- ---------------------------------------------------------------------------
-- Delayed free path
-- ---------------------------------------------------------------------------
rule "frame returns to the allocator"
  frame_owner = O_FREEING & frame_writes = 0 & !translation_outstanding()
==>
  free_frame_now();
endrule;

rule "far slot returns to the allocator"
  slot_owner = O_FREEING
==>
  slot_owner := O_FREE;
endrule;

-- ---------------------------------------------------------------------------
-- Quiescence
-- ---------------------------------------------------------------------------
rule "quiescent"
  forall request: request_t do step[request] = R_DONE endforall
  & job_step = S_IDLE & lock_kind = J_NONE
  & frame_owner != O_FREEING & slot_owner != O_FREEING
==>
  -- nothing left to do
endrule;

-- ---------------------------------------------------------------------------
-- Start states: the page ZERO, NEAR or FAR
-- ---------------------------------------------------------------------------
ruleset initial: page_state_t; initial_rate: boolean do
  startstate "page starts in a state"
    page_state := initial;
    rate := initial_rate;
    room := false;
    reserved := false;
    page_incompressible := false;
    lock_kind := J_NONE;
    lock_abort := false;
    frame_data := 0;
    slot_data := 0;
    frame_writes := 0;
    if initial = P_NEAR then frame_owner := O_PAGE; else frame_owner := O_FREE; endif;
    if initial = P_FAR then slot_owner := O_PAGE; else slot_owner := O_FREE; endif;
    job_step := S_IDLE;
    job_requester := 0;
    job_data := 0;
    job_error := false;
    job_has_frame := false;
    job_has_slot := false;
    job_outcome := C_FAR;
    for request: request_t do
      step[request] := R_IDLE;
      is_write[request] := false;
      accepted_order[request] := 0;
      answer[request] := A_NONE;
      woken_unlock[request] := false;
      woken_frame[request] := false;
      holds_translation[request] := false;
      result[request] := 0;
      poisoned[request] := false;
    endfor;
    accepted := 0;
    host_value := 0;
    errors_left := 1;
    error_seen := (initial = P_QUARANTINED);
  endstartstate;
endruleset;

-- ---------------------------------------------------------------------------
-- Invariants
-- ---------------------------------------------------------------------------
invariant "a NEAR page owns the frame"
  page_state = P_NEAR -> frame_owner = O_PAGE;

invariant "a FAR page owns the far slot"
  page_state = P_FAR -> slot_owner = O_PAGE;

invariant "the frame has one owner"
  frame_owner = O_PAGE -> (page_state = P_NEAR | job_step = S_DRAIN | job_step = S_COMPRESSED
                           | job_step = S_FAR_WRITE | job_step = S_DEMOTE_COMMIT
                           | job_step = S_UNLOCK | lock_kind = J_DEMOTE);

invariant "a job and its lock go together"
  (job_step != S_IDLE) -> (lock_kind != J_NONE & lock_kind != J_OTHER_PAGE);

invariant "one job per page"
  job_has_frame -> frame_owner = O_JOB;
