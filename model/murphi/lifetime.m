-- codeword lifetimes against soft-symbol versions, one ring slot

const
  INDEX_COUNT: 2;
  JOB_COUNT: 2;
  FRAME_COUNT: 2;
  LAYER_COUNT: 2;
  MAX_PASSES: 2;

type
  index_t: scalarset(INDEX_COUNT);
  job_t: 0..JOB_COUNT-1;
  frame_t: 0..FRAME_COUNT-1;
  layer_t: 0..LAYER_COUNT-1;
  version_t: 0..1;
  pass_t: 1..MAX_PASSES;
  pass_count_t: 0..MAX_PASSES;
  remap_step_t: 0..LAYER_COUNT;
  cw_state_t: enum { CW_NONE, CW_PUBLISHED, CW_ABORTED };
  detect_step_t: enum { DETECT_LOOKUP, DETECT_DATA };

  -- published_pass is a checker field, not hardware
  codeword_t: record
    allocated: boolean;
    frame: frame_t;
    job: job_t;
    state: cw_state_t;
    version: version_t;
    passes: pass_count_t;
    in_flight: boolean;
    crc_ok: boolean;
    final: boolean;
    published_pass: pass_count_t;
  end;

  job_entry_t: record
    admitted: boolean;
    index: index_t;
    aborted: boolean;
    complete: boolean;
  end;

  frame_entry_t: record
    open: boolean;
    arrived: boolean;
    swept: boolean;
    release_due: boolean;
    complete: boolean;
    job: array[job_t] of job_entry_t;
  end;

  -- the frame and pass carried in a soft-store word are checker tags
  soft_word_t: record
    frame: frame_t;
    pass: pass_t;
  end;

  owner_t: record
    index: index_t;
    frame: frame_t;
  end;

  grant_t: record
    valid: boolean;
    index: index_t;
    frame: frame_t;
    job: job_t;
    pass: pass_t;
  end;

  pass_message_t: record
    valid: boolean;
    frame: frame_t;
    job: job_t;
    pass: pass_t;
    crc_ok: boolean;
  end;

  abort_message_t: record
    valid: boolean;
    frame: frame_t;
    job: job_t;
  end;

  detector_t: record
    busy: boolean;
    index: index_t;
    frame: frame_t;
    job: job_t;
    pass: pass_t;
    step: detect_step_t;
    owner: index_t;
    owner_state: cw_state_t;
    version: version_t;
    expected_pass: pass_t;
  end;

  remapper_t: record
    busy: boolean;
    index: index_t;
    frame: frame_t;
    job: job_t;
    pass: pass_t;
    crc_ok: boolean;
    step: remap_step_t;
  end;

var
  codeword: array[index_t] of codeword_t;
  frame: array[frame_t] of frame_entry_t;
  open_next: frame_t;
  arrive_next: frame_t;
  slot_frame: frame_t;
  owner_map: array[job_t] of owner_t;
  soft_store: array[job_t] of array[layer_t] of array[version_t] of soft_word_t;
  grant: grant_t;
  abort_message: abort_message_t;
  decode_queue: array[index_t] of pass_message_t;
  remap_queue: array[index_t] of pass_message_t;
  done_queue: array[index_t] of pass_message_t;
  detector: detector_t;
  remapper: remapper_t;

-- message slots

procedure clear_pass_message(var message: pass_message_t);
begin
  undefine message;
  message.valid := false;
end;

procedure post_pass_message(var message: pass_message_t; f: frame_t; j: job_t;
                            p: pass_t; crc_ok: boolean);
begin
  if message.valid then
    error "two passes in flight for one codeword index";
  end;
  message.valid := true;
  message.frame := f;
  message.job := j;
  message.pass := p;
  message.crc_ok := crc_ok;
end;

procedure free_codeword(i: index_t);
begin
  undefine codeword[i];
  codeword[i].allocated := false;
end;

-- finality rules

function owned_by(i: index_t; f: frame_t; j: job_t): boolean;
begin
  return codeword[i].allocated & codeword[i].frame = f & codeword[i].job = j;
end;

function release_finalizes(i: index_t): boolean;
begin
  return !codeword[i].in_flight;
end;

function abort_finalizes(i: index_t): boolean;
begin
  return !codeword[i].in_flight;
end;

function index_releasable(i: index_t): boolean;
begin
  return frame[codeword[i].frame].complete;
end;

function job_live(f: frame_t; j: job_t): boolean;
begin
  return frame[f].open & frame[f].job[j].admitted;
end;

function remap_allowed(f: frame_t; j: job_t): boolean;
begin
  return !frame[f].release_due & !frame[f].job[j].aborted;
end;

procedure finish_codeword(i: index_t);
var f: frame_t; j: job_t; all_done: boolean;
begin
  f := codeword[i].frame;
  j := codeword[i].job;
  codeword[i].final := true;
  undefine codeword[i].passes;
  undefine codeword[i].crc_ok;

  -- one codeword per job, so the job completes here
  if frame[f].job[j].complete then
    error "second completion for one job";
  end;
  frame[f].job[j].complete := true;

  all_done := true;
  for k: job_t do
    if !frame[f].job[k].admitted | !frame[f].job[k].complete then
      all_done := false;
    end;
  end;
  if all_done then
    frame[f].complete := true;
    frame[f].release_due := true;
  end;
end;

procedure release_frame(f: frame_t);
var i: index_t;
begin
  frame[f].release_due := true;
  for j: job_t do
    i := frame[f].job[j].index;
    if owned_by(i, f, j) & !codeword[i].final then
      if release_finalizes(i) then
        finish_codeword(i);
      end;
    end;
  end;
end;

function eligible(i: index_t): boolean;
var f: frame_t;
begin
  if !codeword[i].allocated then
    return false;
  end;
  f := codeword[i].frame;
  return frame[f].swept & !frame[f].release_due & !codeword[i].final &
         codeword[i].state = CW_PUBLISHED & !codeword[i].in_flight &
         !codeword[i].crc_ok & codeword[i].passes < MAX_PASSES;
end;

function slot_drained(f: frame_t): boolean;
begin
  return !(detector.busy & detector.frame = f) &
         !(grant.valid & grant.frame = f);
end;

function older_frames_admitted(f: frame_t): boolean;
begin
  for g: frame_t do
    if g != f & frame[g].open & frame[f].open &
       (g + FRAME_COUNT - open_next) % FRAME_COUNT <
       (f + FRAME_COUNT - open_next) % FRAME_COUNT then
      for j: job_t do
        if !frame[g].job[j].admitted then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

startstate
begin
  for i: index_t do
    free_codeword(i);
  end;
  for f: frame_t do
    undefine frame[f];
    frame[f].open := false;
  end;
  open_next := 0;
  arrive_next := 0;
  undefine slot_frame;
  undefine owner_map;
  undefine soft_store;
  undefine grant;
  grant.valid := false;
  undefine abort_message;
  abort_message.valid := false;
  for i: index_t do
    clear_pass_message(decode_queue[i]);
    clear_pass_message(remap_queue[i]);
    clear_pass_message(done_queue[i]);
  end;
  undefine detector;
  detector.busy := false;
  undefine remapper;
  remapper.busy := false;
end;

-- host

-- an abort still in the slot holds back the next frame of the same tag, so a
-- tag never names two frames while an abort for it is pending
rule "open frame"
  !frame[open_next].open &
  !(abort_message.valid & abort_message.frame = open_next)
==>
begin
  undefine frame[open_next];
  frame[open_next].open := true;
  frame[open_next].arrived := false;
  frame[open_next].swept := false;
  frame[open_next].release_due := false;
  frame[open_next].complete := false;
  for j: job_t do
    frame[open_next].job[j].admitted := false;
  end;
  open_next := (open_next + 1) % FRAME_COUNT;
end;

-- the version bit is left as the last owner set it, so both values are tried
-- admission takes frames in order, because a later frame holding indices
-- that an earlier one waits for deadlocks the free list
ruleset f: frame_t; j: job_t; i: index_t; v: version_t do
  rule "admit job"
    frame[f].open & !frame[f].swept & !frame[f].job[j].admitted &
    older_frames_admitted(f) &
    !codeword[i].allocated
  ==>
  begin
    codeword[i].allocated := true;
    codeword[i].frame := f;
    codeword[i].job := j;
    codeword[i].state := CW_NONE;
    codeword[i].version := v;
    codeword[i].passes := 0;
    codeword[i].in_flight := false;
    codeword[i].crc_ok := false;
    codeword[i].final := false;
    codeword[i].published_pass := 0;
    frame[f].job[j].admitted := true;
    frame[f].job[j].index := i;
    frame[f].job[j].aborted := false;
    frame[f].job[j].complete := false;
  end;
end;

ruleset f: frame_t; j: job_t do
  rule "host abort"
    frame[f].open & frame[f].job[j].admitted &
    !frame[f].job[j].complete & !frame[f].job[j].aborted &
    !abort_message.valid
  ==>
  begin
    abort_message.valid := true;
    abort_message.frame := f;
    abort_message.job := j;
  end;
end;

-- ingress

rule "frame arrives"
  frame[arrive_next].open & !frame[arrive_next].arrived &
  (isundefined(slot_frame) |
   (frame[slot_frame].release_due & slot_drained(slot_frame)))
==>
begin
  slot_frame := arrive_next;
  frame[arrive_next].arrived := true;
  undefine owner_map;
  undefine soft_store;
  arrive_next := (arrive_next + 1) % FRAME_COUNT;
end;

-- scheduler

rule "release for next frame"
  !isundefined(slot_frame) & frame[slot_frame].swept &
  !frame[slot_frame].release_due &
  frame[arrive_next].open & !frame[arrive_next].arrived
==>
begin
  release_frame(slot_frame);
end;

rule "abort arrives"
  abort_message.valid
==>
var f: frame_t; j: job_t; i: index_t;
begin
  f := abort_message.frame;
  j := abort_message.job;
  undefine abort_message;
  abort_message.valid := false;

  -- first event wins, so an abort behind the completion is dropped
  if frame[f].open & !frame[f].job[j].complete then
    frame[f].job[j].aborted := true;
    i := frame[f].job[j].index;
    if !owned_by(i, f, j) then
      error "abort names a reused codeword index";
    end;
    codeword[i].state := CW_ABORTED;
    if abort_finalizes(i) then
      finish_codeword(i);
    end;
  end;
end;

ruleset i: index_t do
  rule "grant extra pass"
    eligible(i) & !grant.valid
  ==>
  begin
    codeword[i].in_flight := true;
    codeword[i].passes := codeword[i].passes + 1;
    grant.valid := true;
    grant.index := i;
    grant.frame := codeword[i].frame;
    grant.job := codeword[i].job;
    grant.pass := codeword[i].passes;
  end;
end;

ruleset i: index_t do
  rule "pass done arrives"
    done_queue[i].valid
  ==>
  var f: frame_t; j: job_t;
  begin
    f := done_queue[i].frame;
    j := done_queue[i].job;
    if !owned_by(i, f, j) then
      error "pass done for a reused codeword index";
    end;
    if !codeword[i].in_flight | codeword[i].final |
       codeword[i].passes != done_queue[i].pass then
      error "pass done that the codeword does not expect";
    end;
    codeword[i].in_flight := false;
    codeword[i].crc_ok := done_queue[i].crc_ok;
    if codeword[i].crc_ok | codeword[i].passes = MAX_PASSES |
       frame[f].release_due | frame[f].job[j].aborted then
      finish_codeword(i);
    end;
    clear_pass_message(done_queue[i]);
  end;
end;

-- free list

ruleset i: index_t do
  rule "free index"
    codeword[i].allocated & index_releasable(i)
  ==>
  begin
    free_codeword(i);
  end;
end;

ruleset f: frame_t do
  rule "retire frame"
    frame[f].open & frame[f].arrived & frame[f].complete &
    (forall i: index_t do
       !(codeword[i].allocated & codeword[i].frame = f) end)
  ==>
  begin
    undefine frame[f];
    frame[f].open := false;
    if !isundefined(slot_frame) & slot_frame = f then
      undefine slot_frame;
    end;
  end;
end;

-- detector

rule "sweep"
  !isundefined(slot_frame) & !frame[slot_frame].swept &
  !frame[slot_frame].release_due &
  (forall j: job_t do frame[slot_frame].job[j].admitted end)
==>
var f: frame_t; i: index_t;
begin
  f := slot_frame;
  frame[f].swept := true;
  for j: job_t do
    i := frame[f].job[j].index;
    owner_map[j].index := i;
    owner_map[j].frame := f;
    if !frame[f].job[j].aborted then
      codeword[i].in_flight := true;
      codeword[i].passes := 1;
      post_pass_message(decode_queue[i], f, j, 1, false);
    end;
  end;
end;

rule "detector takes grant"
  grant.valid & !detector.busy
==>
begin
  if !owned_by(grant.index, grant.frame, grant.job) |
     !codeword[grant.index].in_flight then
    error "grant for a codeword with no pass in flight";
  end;
  detector.busy := true;
  detector.index := grant.index;
  detector.frame := grant.frame;
  detector.job := grant.job;
  detector.pass := grant.pass;
  detector.step := DETECT_LOOKUP;
  undefine grant;
  grant.valid := false;
end;

-- the pass reads the other job's resource elements for cancellation
rule "read owner and version"
  detector.busy & detector.step = DETECT_LOOKUP
==>
var g: job_t; o: index_t;
begin
  g := (detector.job + 1) % JOB_COUNT;
  if isundefined(slot_frame) | slot_frame != detector.frame then
    error "detection read after its slot was reused";
  end;
  if isundefined(owner_map[g].index) then
    error "owner map read before the sweep wrote it";
  end;
  o := owner_map[g].index;
  if !(codeword[o].allocated & codeword[o].frame = owner_map[g].frame) then
    error "owner map names a freed or reused codeword index";
  end;
  detector.owner := o;
  detector.owner_state := codeword[o].state;
  if codeword[o].state = CW_PUBLISHED then
    detector.version := codeword[o].version;
    detector.expected_pass := codeword[o].published_pass;
  end;
  detector.step := DETECT_DATA;
end;

rule "read soft store"
  detector.busy & detector.step = DETECT_DATA
==>
var g: job_t; v: version_t; written: boolean; blank: boolean; mixed: boolean;
begin
  g := (detector.job + 1) % JOB_COUNT;

  -- none and aborted owners read as zero prior without a soft-store access
  if detector.owner_state = CW_PUBLISHED then
    v := detector.version;
    written := false;
    blank := false;
    mixed := false;
    for l: layer_t do
      if isundefined(soft_store[g][l][v].pass) then
        blank := true;
      else
        written := true;
      end;
    end;
    if written & !blank then
      for l: layer_t do
        if soft_store[g][l][v].frame != soft_store[g][0][v].frame |
           soft_store[g][l][v].pass != soft_store[g][0][v].pass then
          mixed := true;
        end;
      end;
    end;
    if (written & blank) | mixed then
      error "read saw a half-written version";
    end;
    if !written |
       soft_store[g][0][v].frame != detector.frame |
       soft_store[g][0][v].pass != detector.expected_pass then
      error "read returned a version other than the published one";
    end;
  end;

  post_pass_message(decode_queue[detector.index], detector.frame,
                    detector.job, detector.pass, false);
  undefine detector;
  detector.busy := false;
end;

-- decoder

-- the result's data write goes out here and must precede the completion
ruleset i: index_t; crc_ok: boolean do
  rule "decode ends"
    decode_queue[i].valid & !remap_queue[i].valid
  ==>
  var f: frame_t; j: job_t; p: pass_t;
  begin
    f := decode_queue[i].frame;
    j := decode_queue[i].job;
    p := decode_queue[i].pass;
    clear_pass_message(decode_queue[i]);
    if !job_live(f, j) then
      error "decode result for a retired job";
    end;
    if frame[f].job[j].aborted then
      post_pass_message(done_queue[i], f, j, p, false);
    else
      if frame[f].job[j].complete then
        error "data written after the job completion";
      end;
      post_pass_message(remap_queue[i], f, j, p, crc_ok);
    end;
  end;
end;

-- remapper

ruleset i: index_t do
  rule "remap starts"
    remap_queue[i].valid & !remapper.busy
  ==>
  begin
    remapper.busy := true;
    remapper.index := i;
    remapper.frame := remap_queue[i].frame;
    remapper.job := remap_queue[i].job;
    remapper.pass := remap_queue[i].pass;
    remapper.crc_ok := remap_queue[i].crc_ok;
    remapper.step := 0;
    clear_pass_message(remap_queue[i]);
  end;
end;

rule "remap write"
  remapper.busy & remapper.step < LAYER_COUNT
==>
var i: index_t; f: frame_t; j: job_t;
begin
  i := remapper.index;
  f := remapper.frame;
  j := remapper.job;
  if !job_live(f, j) then
    error "remap for a retired job";
  end;
  if remap_allowed(f, j) then
    if isundefined(slot_frame) | slot_frame != f then
      error "soft-store write into a slot that holds another frame";
    end;
    if !owned_by(i, f, j) | isundefined(owner_map[j].index) |
       owner_map[j].index != i | owner_map[j].frame != f then
      error "soft-store write through a reused codeword index";
    end;
    soft_store[j][remapper.step][1 - codeword[i].version].frame := f;
    soft_store[j][remapper.step][1 - codeword[i].version].pass := remapper.pass;
  end;
  remapper.step := remapper.step + 1;
end;

rule "remap flip"
  remapper.busy & remapper.step = LAYER_COUNT
==>
var i: index_t; f: frame_t; j: job_t; published: boolean;
begin
  i := remapper.index;
  f := remapper.frame;
  j := remapper.job;
  if !job_live(f, j) then
    error "remap for a retired job";
  end;
  published := remap_allowed(f, j);
  if published then
    if !owned_by(i, f, j) then
      error "version flip of a reused codeword index";
    end;
    codeword[i].version := 1 - codeword[i].version;
    codeword[i].state := CW_PUBLISHED;
    codeword[i].published_pass := remapper.pass;
  end;
  post_pass_message(done_queue[i], f, j, remapper.pass, remapper.crc_ok);
  undefine remapper;
  remapper.busy := false;
end;

-- properties

invariant "no pass in flight on a final codeword"
  forall i: index_t do
    codeword[i].allocated -> !(codeword[i].final & codeword[i].in_flight)
  end;

liveness "every frame drains"
  forall f: frame_t do !frame[f].open end;

cover "release with a pass in flight"
  exists i: index_t do
    codeword[i].allocated & codeword[i].in_flight &
    frame[codeword[i].frame].release_due &
    !frame[codeword[i].frame].job[codeword[i].job].aborted
  end;

cover "remap of a released frame"
  remapper.busy & job_live(remapper.frame, remapper.job) &
  frame[remapper.frame].release_due &
  !frame[remapper.frame].job[remapper.job].aborted;

cover "next frame in the slot while a pass of the old one is in flight"
  exists i: index_t do
    codeword[i].allocated & codeword[i].in_flight &
    !isundefined(slot_frame) & slot_frame != codeword[i].frame
  end;

cover "owner map names an index reused by the next frame"
  !isundefined(slot_frame) &
  exists j: job_t do
    !isundefined(owner_map[j].index) &
    codeword[owner_map[j].index].allocated &
    codeword[owner_map[j].index].frame != owner_map[j].frame
  end;

cover "read spans a flip"
  detector.busy & detector.step = DETECT_DATA &
  detector.owner_state = CW_PUBLISHED & codeword[detector.owner].allocated &
  codeword[detector.owner].version != detector.version;

cover "read while its owner is being remapped"
  detector.busy & detector.step = DETECT_DATA &
  detector.owner_state = CW_PUBLISHED &
  remapper.busy & remapper.index = detector.owner;

cover "read of an aborted owner"
  detector.busy & detector.step = DETECT_DATA &
  detector.owner_state = CW_ABORTED;

cover "abort with a pass in flight"
  exists i: index_t do
    codeword[i].allocated & codeword[i].state = CW_ABORTED &
    codeword[i].in_flight
  end;

cover "abort behind the completion"
  abort_message.valid & frame[abort_message.frame].open &
  frame[abort_message.frame].job[abort_message.job].complete;

cover "extra pass published"
  exists i: index_t do
    codeword[i].allocated & codeword[i].published_pass = MAX_PASSES
  end;
