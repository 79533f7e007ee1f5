-- Elmshorn-TSN ordering protocol, message level

const
  NUM_PORTS : 2;
  TIME_MAX : 3;
  NUM_FRAMES : 3;
  FIFO_DEPTH : 2;
  QUEUE_DEPTH : 2;

  -- Protocol switches, each a decision the specification records
  ACTIVATING_OFFERS : true;
  RX_RESET_CLEARS_STEP : true;
  RESET_DISABLES_RX : true;
  JAM_TO_MASTER : true;

  -- Scenario selection, one run each
  WITH_STEP : true;
  WITH_RX_RESET : true;
  WITH_CORE_RESET : true;

type
  port_t : 0 .. NUM_PORTS - 1;
  time_t : 0 .. TIME_MAX;
  epoch_t : 0 .. 1;
  offset_t : -1 .. 1;
  frame_t : 0 .. NUM_FRAMES - 1;
  frame_count_t : 0 .. NUM_FRAMES;
  fifo_count_t : 0 .. FIFO_DEPTH;
  queue_count_t : 0 .. QUEUE_DEPTH;
  fifo_idx_t : 0 .. FIFO_DEPTH - 1;
  queue_idx_t : 0 .. QUEUE_DEPTH - 1;

  state_t : enum { DOWN, ACTIVATING, UP, DRAINING };

  key_t : record
    epoch : epoch_t;
    ts : time_t;
  end;

  -- Start FIFO entry: start token or watermark tick
  start_t : record
    tick : boolean;
    key : key_t;
    frame : frame_t;
  end;

  -- Record queue entry
  rec_t : record
    key : key_t;
    frame : frame_t;
    ended : boolean;
    disc : boolean;
  end;

  -- Receive domain of one port
  rx_t : record
    enabled : boolean;
    accept : key_t;
    epoch : epoch_t;
    offset : offset_t;
    step_pending : boolean;
    in_frame : boolean;
    frame : frame_t;
    last_written : key_t;
    wrote_any : boolean;
    start_fifo : array [fifo_idx_t] of start_t;
    start_count : fifo_count_t;
    end_fifo : array [fifo_idx_t] of frame_t;
    end_count : fifo_count_t;
  end;

  -- Port queue in the core
  queue_t : record
    state : state_t;
    watermark : key_t;
    recs : array [queue_idx_t] of rec_t;
    count : queue_count_t;
    disc_pending : boolean;
    config_sent : boolean;
  end;

  frame_state_t : enum { UNUSED, LIVE, EMITTED, LOST, LOST_FLAGGED };

var
  master_time : time_t;
  master_epoch : epoch_t;
  step_done : boolean;
  step_record_due : boolean;
  host_enable : array [port_t] of boolean;

  rx : array [port_t] of rx_t;
  queue : array [port_t] of queue_t;

  frames_used : frame_count_t;
  frame_port : array [frame_t] of port_t;
  frame_state : array [frame_t] of frame_state_t;
  last_out : key_t;
  out_any : boolean;
  rx_reset_done : boolean;
  core_reset_done : boolean;

-- Key order, epoch first

function key_less(a : key_t; b : key_t) : boolean;
begin
  if a.epoch != b.epoch then
    return a.epoch < b.epoch;
  endif;
  return a.ts < b.ts;
end;

function slave_time_ok(p : port_t) : boolean;
begin
  return master_time + rx[p].offset >= 0 & master_time + rx[p].offset <= TIME_MAX;
end;

function slave_key(p : port_t) : key_t;
var
  k : key_t;
begin
  k.epoch := rx[p].epoch;
  k.ts := master_time + rx[p].offset;
  return k;
end;

-- Mark every frame of a port as lost and owed a discontinuity flag

procedure lose_frame(f : frame_t);
begin
  assert frame_state[f] = LIVE "lost frame not live";
  frame_state[f] := LOST;
end;

procedure clear_rx(p : port_t);
begin
  for i : fifo_idx_t do
    if i < rx[p].start_count & !rx[p].start_fifo[i].tick then
      lose_frame(rx[p].start_fifo[i].frame);
    endif;
  endfor;
  rx[p].in_frame := false;
  undefine rx[p].frame;
  undefine rx[p].start_fifo;
  rx[p].start_count := 0;
  undefine rx[p].end_fifo;
  rx[p].end_count := 0;
  undefine rx[p].last_written;
  rx[p].wrote_any := false;
  if RESET_DISABLES_RX then
    rx[p].enabled := false;
    undefine rx[p].accept;
  endif;
end;

procedure queue_remove_head(p : port_t);
begin
  for i : queue_idx_t do
    if i + 1 < queue[p].count then
      queue[p].recs[i] := queue[p].recs[i + 1];
    else
      undefine queue[p].recs[i];
    endif;
  endfor;
  queue[p].count := queue[p].count - 1;
end;

-- Offer of one port to the merge

function offers(p : port_t) : boolean;
begin
  switch queue[p].state
  case UP:
    return true;
  case ACTIVATING:
    return ACTIVATING_OFFERS;
  case DRAINING:
    return queue[p].count > 0;
  else
    return false;
  endswitch;
end;

function offer(p : port_t) : key_t;
begin
  if queue[p].count > 0 then
    return queue[p].recs[0].key;
  endif;
  return queue[p].watermark;
end;

function offer_epoch(p : port_t) : epoch_t;
var
  k : key_t;
begin
  k := offer(p);
  return k.epoch;
end;

-- Step record key sorts after every key of the old epoch
function step_blocks(k : key_t) : boolean;
begin
  return step_record_due & k.epoch = master_epoch;
end;

function may_emit(p : port_t) : boolean;
var
  k : key_t;
begin
  if !offers(p) | queue[p].count = 0 then
    return false;
  endif;
  if !queue[p].recs[0].ended then
    return false;
  endif;
  k := queue[p].recs[0].key;
  if step_blocks(k) then
    return false;
  endif;
  for o : port_t do
    if o != p & offers(o) then
      if key_less(offer(o), k) then
        return false;
      endif;
      if o < p & !key_less(k, offer(o)) & queue[o].count > 0 then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

procedure check_out(k : key_t);
begin
  if out_any then
    assert !key_less(k, last_out) "records leave out of order";
  endif;
  last_out := k;
  out_any := true;
end;

------------------------------------------------------------------------
-- Time and host

rule "time advances"
  master_time < TIME_MAX
==>
  master_time := master_time + 1;
end;

ruleset d : offset_t do
  rule "master steps"
    WITH_STEP & !step_done & d != 0 & master_time + d >= 0 & master_time + d <= TIME_MAX
    & forall p : port_t do
        !(queue[p].state = UP | queue[p].state = ACTIVATING)
        | queue[p].watermark.epoch = master_epoch
      endforall
  ==>
    master_time := master_time + d;
    master_epoch := 1;
    step_done := true;
    step_record_due := true;
    for p : port_t do
      rx[p].offset := rx[p].offset - d;
      rx[p].step_pending := true;
    endfor;
  end;
endruleset;

ruleset p : port_t do

  rule "host enables port"
    !host_enable[p]
  ==>
    host_enable[p] := true;
  end;

  -- Activation: down, activating, up
  rule "queue activates"
    host_enable[p] & queue[p].state = DOWN & queue[p].count = 0
  ==>
    queue[p].state := ACTIVATING;
    queue[p].watermark.epoch := master_epoch;
    queue[p].watermark.ts := master_time;
    queue[p].config_sent := true;
  end;

  -- Configuration arrives in rx: accept-from time and a jam of the slave
  rule "rx takes configuration"
    queue[p].config_sent & queue[p].state = ACTIVATING & !rx[p].enabled
  ==>
    rx[p].enabled := true;
    rx[p].accept := queue[p].watermark;
    if JAM_TO_MASTER then
      rx[p].epoch := master_epoch;
      rx[p].step_pending := false;
    else
      rx[p].epoch := queue[p].watermark.epoch;
    endif;
    rx[p].offset := 0;
  end;

  rule "queue sees acknowledge"
    queue[p].state = ACTIVATING & rx[p].enabled
  ==>
    queue[p].state := UP;
    queue[p].config_sent := false;
  end;

  ----------------------------------------------------------------------
  -- Receive domain

  rule "slave applies step"
    rx[p].step_pending
  ==>
    rx[p].step_pending := false;
    rx[p].epoch := 1;
    rx[p].offset := 0;
  end;

  rule "frame starts"
    rx[p].enabled & !rx[p].in_frame & frames_used < NUM_FRAMES
    & rx[p].start_count < FIFO_DEPTH & rx[p].end_count < FIFO_DEPTH
    & slave_time_ok(p)
    & !key_less(slave_key(p), rx[p].accept)
  ==>
    rx[p].in_frame := true;
    rx[p].frame := frames_used;
    frame_port[frames_used] := p;
    frame_state[frames_used] := LIVE;
    rx[p].start_fifo[rx[p].start_count].tick := false;
    rx[p].start_fifo[rx[p].start_count].key := slave_key(p);
    rx[p].start_fifo[rx[p].start_count].frame := frames_used;
    rx[p].start_count := rx[p].start_count + 1;
    if rx[p].wrote_any then
      assert !key_less(slave_key(p), rx[p].last_written) "start FIFO out of order";
    endif;
    rx[p].last_written := slave_key(p);
    rx[p].wrote_any := true;
    frames_used := frames_used + 1;
  end;

  rule "frame ends"
    rx[p].in_frame & rx[p].end_count < FIFO_DEPTH
  ==>
    rx[p].end_fifo[rx[p].end_count] := rx[p].frame;
    rx[p].end_count := rx[p].end_count + 1;
    rx[p].in_frame := false;
    undefine rx[p].frame;
  end;

  rule "idle tick"
    rx[p].enabled & !rx[p].in_frame & rx[p].start_count < FIFO_DEPTH
    & slave_time_ok(p)
    & !key_less(slave_key(p), rx[p].accept)
    & (!rx[p].wrote_any | key_less(rx[p].last_written, slave_key(p)))
  ==>
    rx[p].start_fifo[rx[p].start_count].tick := true;
    rx[p].start_fifo[rx[p].start_count].key := slave_key(p);
    undefine rx[p].start_fifo[rx[p].start_count].frame;
    rx[p].start_count := rx[p].start_count + 1;
    rx[p].last_written := slave_key(p);
    rx[p].wrote_any := true;
  end;

  ----------------------------------------------------------------------
  -- Port queue

  rule "queue pops start entry"
    rx[p].start_count > 0
    & (rx[p].start_fifo[0].tick | queue[p].count < QUEUE_DEPTH)
  ==>
    assert queue[p].state = UP | queue[p].state = ACTIVATING
      "start entry reaches a port that is not active";
    assert !key_less(rx[p].start_fifo[0].key, queue[p].watermark)
      "start entry below the watermark";
    if !rx[p].start_fifo[0].tick then
      queue[p].recs[queue[p].count].key := rx[p].start_fifo[0].key;
      queue[p].recs[queue[p].count].frame := rx[p].start_fifo[0].frame;
      queue[p].recs[queue[p].count].ended := false;
      queue[p].recs[queue[p].count].disc := queue[p].disc_pending;
      queue[p].disc_pending := false;
      queue[p].count := queue[p].count + 1;
    endif;
    queue[p].watermark := rx[p].start_fifo[0].key;
    for i : fifo_idx_t do
      if i + 1 < rx[p].start_count then
        rx[p].start_fifo[i] := rx[p].start_fifo[i + 1];
      else
        undefine rx[p].start_fifo[i];
      endif;
    endfor;
    rx[p].start_count := rx[p].start_count - 1;
  end;

  rule "queue pops end descriptor"
    rx[p].end_count > 0
    & exists i : queue_idx_t do
        i < queue[p].count & !queue[p].recs[i].ended
      endexists
  ==>
  var
    paired : boolean;
  begin
    assert queue[p].state = UP | queue[p].state = ACTIVATING
      "end descriptor reaches a port that is not active";
    paired := false;
    assert exists i : queue_idx_t do
        i < queue[p].count & !queue[p].recs[i].ended
      endexists "end descriptor without a started record";
    for i : queue_idx_t do
      if !paired & i < queue[p].count & !queue[p].recs[i].ended then
        paired := true;
        assert queue[p].recs[i].frame = rx[p].end_fifo[0] "end descriptor pairs with the wrong frame";
        queue[p].recs[i].ended := true;
      endif;
    endfor;
    for i : fifo_idx_t do
      if i + 1 < rx[p].end_count then
        rx[p].end_fifo[i] := rx[p].end_fifo[i + 1];
      else
        undefine rx[p].end_fifo[i];
      endif;
    endfor;
    rx[p].end_count := rx[p].end_count - 1;
  end;

  rule "drained port goes down"
    queue[p].state = DRAINING & queue[p].count = 0
  ==>
    queue[p].state := DOWN;
    undefine queue[p].watermark;
  end;

  ----------------------------------------------------------------------
  -- Merge

  rule "merge emits record"
    may_emit(p)
  ==>
    check_out(queue[p].recs[0].key);
    alias f : queue[p].recs[0].frame do
      assert frame_state[f] = LIVE "record emitted twice";
      frame_state[f] := EMITTED;
      for g : frame_t do
        if g < frames_used & frame_port[g] = p & g < f then
          if frame_state[g] = LOST then
            assert queue[p].recs[0].disc "lost frame without a discontinuity flag";
            frame_state[g] := LOST_FLAGGED;
          endif;
        endif;
      endfor;
    endalias;
    queue_remove_head(p);
  end;

  ----------------------------------------------------------------------
  -- Receive domain reset, once

  rule "rx reset"
    WITH_RX_RESET & !rx_reset_done
  ==>
    rx_reset_done := true;
    clear_rx(p);
    if RX_RESET_CLEARS_STEP then
      rx[p].step_pending := false;
    endif;

    -- Remove unfinished records, which sit at the tail; complete ones drain
    for i : queue_idx_t do
      if i < queue[p].count then
        if !queue[p].recs[i].ended then
          lose_frame(queue[p].recs[i].frame);
          undefine queue[p].recs[i];
        endif;
      endif;
    endfor;
    queue[p].count := 0;
    for i : queue_idx_t do
      if !isundefined(queue[p].recs[i].ended) then
        queue[p].count := i + 1;
      endif;
    endfor;
    if queue[p].state = UP | queue[p].state = ACTIVATING then
      queue[p].state := DRAINING;
    endif;
    queue[p].disc_pending := true;
    queue[p].config_sent := false;
  end;

endruleset;

rule "merge emits step record"
  step_record_due
  & forall p : port_t do
      !offers(p) | offer_epoch(p) = master_epoch
    endforall
==>
  step_record_due := false;
end;

-- Core reset, once: configuration, queues and the merge restart
rule "core reset"
  WITH_CORE_RESET & !core_reset_done
==>
  core_reset_done := true;
  for p : port_t do
    clear_rx(p);
    for i : queue_idx_t do
      if i < queue[p].count then
        lose_frame(queue[p].recs[i].frame);
      endif;
    endfor;
    undefine queue[p].recs;
    queue[p].count := 0;
    queue[p].state := DOWN;
    undefine queue[p].watermark;
    queue[p].disc_pending := true;
    queue[p].config_sent := false;
    host_enable[p] := false;
  endfor;
  master_time := 0;
  master_epoch := 0;
  step_record_due := false;
  out_any := false;
  undefine last_out;
end;

-- Quiescent end state: everything drained, nothing left in flight
rule "quiescent"
  master_time = TIME_MAX
  & forall p : port_t do
      !rx[p].in_frame & rx[p].start_count = 0 & rx[p].end_count = 0
      & queue[p].count = 0
    endforall
  & !step_record_due
==>
  master_time := TIME_MAX;
end;

------------------------------------------------------------------------

startstate
begin
  master_time := 0;
  master_epoch := 0;
  step_done := false;
  step_record_due := false;
  frames_used := 0;
  out_any := false;
  undefine last_out;
  rx_reset_done := false;
  core_reset_done := false;
  for f : frame_t do
    frame_state[f] := UNUSED;
    undefine frame_port[f];
  endfor;
  for p : port_t do
    host_enable[p] := false;
    rx[p].enabled := false;
    undefine rx[p].accept;
    rx[p].epoch := 0;
    rx[p].offset := 0;
    rx[p].step_pending := false;
    rx[p].in_frame := false;
    undefine rx[p].frame;
    undefine rx[p].last_written;
    rx[p].wrote_any := false;
    undefine rx[p].start_fifo;
    rx[p].start_count := 0;
    undefine rx[p].end_fifo;
    rx[p].end_count := 0;
    queue[p].state := DOWN;
    undefine queue[p].watermark;
    undefine queue[p].recs;
    queue[p].count := 0;
    queue[p].disc_pending := false;
    queue[p].config_sent := false;
  endfor;
end;

------------------------------------------------------------------------

invariant "at most two epochs live"
  forall p : port_t do
    queue[p].state = DOWN | queue[p].count = 0
    | queue[p].recs[0].key.epoch <= master_epoch
  endforall;

invariant "frames used are accounted"
  forall f : frame_t do
    f >= frames_used | frame_state[f] != UNUSED
  endforall;

invariant "quiescent means nothing live"
  !(master_time = TIME_MAX & !step_record_due
    & forall p : port_t do
        !rx[p].in_frame & rx[p].start_count = 0 & rx[p].end_count = 0
        & queue[p].count = 0
      endforall)
  | forall f : frame_t do frame_state[f] != LIVE endforall;
