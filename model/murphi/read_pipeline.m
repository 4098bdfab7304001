-- detector soft-symbol reads against remapper writes and the version flip,
-- one rule firing per clock cycle

const
  OWNER_MAP_LATENCY: 1;
  STATE_LATENCY: 1;
  SOFT_STORE_LATENCY: 4;
  READ_DEPTH: OWNER_MAP_LATENCY + STATE_LATENCY + SOFT_STORE_LATENCY;
  READ_INTERVAL: 2;
  FLIP_DELAY: 2;
  WRITE_GAP: 5;
  LAYER_COUNT: 4;
  TAG_COUNT: 3;
  QUEUE_DEPTH: 2;

  LOOKUP_STAGE: OWNER_MAP_LATENCY;
  SOFT_STAGE: OWNER_MAP_LATENCY + STATE_LATENCY;

type
  stage_t: 0..READ_DEPTH-1;
  layer_t: 0..LAYER_COUNT-1;
  version_t: 0..1;
  tag_t: 0..TAG_COUNT-1;
  delay_t: 0..FLIP_DELAY;
  gap_t: 0..WRITE_GAP;
  queue_index_t: 0..QUEUE_DEPTH-1;
  cw_state_t: enum { CW_NONE, CW_PUBLISHED, CW_ABORTED };

  -- the subcarrier's layers belong to one codeword or to no one
  owner_t: enum { OWNER_NONE, OWNER_CODEWORD };

  -- expected_tag is a checker field
  read_t: record
    valid: boolean;
    owner: array[layer_t] of owner_t;
    state: array[layer_t] of cw_state_t;
    version: array[layer_t] of version_t;
    expected_tag: tag_t;
  end;

  writer_t: record
    busy: boolean;
    layer: layer_t;
    version: version_t;
    tag: tag_t;
  end;

  -- one subcarrier, so a layer and a version name the word
  queue_entry_t: record
    valid: boolean;
    layer: layer_t;
    version: version_t;
    tag: tag_t;
  end;

var
  owner_map: array[layer_t] of owner_t;
  cw_state: cw_state_t;
  cw_version: version_t;
  published_tag: tag_t;
  soft_store: array[layer_t] of array[version_t] of tag_t;
  queue: array[queue_index_t] of queue_entry_t;
  read: array[stage_t] of read_t;
  writer: writer_t;
  next_version: version_t;
  next_tag: tag_t;
  flip_armed: boolean;
  flip_count: delay_t;
  flipped_version: version_t;
  flipped_tag: tag_t;
  since_flip: gap_t;

procedure clear_read(var entry: read_t);
begin
  undefine entry;
  entry.valid := false;
end;

procedure clear_entry(var entry: queue_entry_t);
begin
  undefine entry;
  entry.valid := false;
end;

function read_allowed(): boolean;
begin
  for s: stage_t do
    if s < READ_INTERVAL - 1 & read[s].valid then
      return false;
    end;
  end;
  return true;
end;

function last_owned(): layer_t;
var last: layer_t;
begin
  for l: layer_t do
    if owner_map[l] = OWNER_CODEWORD then
      last := l;
    end;
  end;
  return last;
end;

function flip_due(): boolean;
begin
  return flip_armed & flip_count = FLIP_DELAY;
end;

function write_allowed(): boolean;
begin
  return cw_state != CW_ABORTED & !writer.busy &
         ((!flip_armed & since_flip >= WRITE_GAP) |
          (WRITE_GAP = 0 & flip_due()));
end;

-- the codeword owns layer 0 up, with or without the top layer
ruleset shared: boolean do startstate
begin
  for l: layer_t do
    if shared & l = LAYER_COUNT - 1 then
      owner_map[l] := OWNER_NONE;
    else
      owner_map[l] := OWNER_CODEWORD;
    end;
  end;
  cw_state := CW_NONE;
  cw_version := 0;
  undefine published_tag;
  undefine soft_store;
  for q: queue_index_t do
    clear_entry(queue[q]);
  end;
  for s: stage_t do
    clear_read(read[s]);
  end;
  undefine writer;
  writer.busy := false;
  next_version := 1;
  next_tag := 0;
  flip_armed := false;
  undefine flip_count;
  undefine flipped_version;
  undefine flipped_tag;
  since_flip := WRITE_GAP;
end;
end;

ruleset issue: boolean; start: boolean; abort: boolean do
  rule "clock"
    (!issue | read_allowed()) &
    (!start | write_allowed()) &
    (!abort | cw_state != CW_ABORTED)
  ==>
  var
    soft_busy: boolean;
    drained: boolean;
    accepted: boolean;
    written: boolean;
    blank: boolean;
    queued: boolean;
    mixed: boolean;
    word: array[layer_t] of tag_t;
    flip_now: boolean;
  begin
    -- owner state and version lookup
    if read[LOOKUP_STAGE].valid then
      for l: layer_t do
        read[LOOKUP_STAGE].owner[l] := owner_map[l];
        if owner_map[l] = OWNER_CODEWORD then
          read[LOOKUP_STAGE].state[l] := cw_state;
          if cw_state = CW_PUBLISHED then
            read[LOOKUP_STAGE].version[l] := cw_version;
            read[LOOKUP_STAGE].expected_tag := published_tag;
          end;
        end;
      end;
    end;

    -- soft-store read, sampled at the end of this cycle
    soft_busy := read[SOFT_STAGE].valid;
    if soft_busy & read[SOFT_STAGE].state[0] = CW_PUBLISHED then
      written := false;
      blank := false;
      for l: layer_t do
        if read[SOFT_STAGE].owner[l] = OWNER_CODEWORD then
          -- a queued write to the word, the newer of two, else the bank
          queued := false;
          for q: queue_index_t do
            if queue[q].valid & queue[q].layer = l &
               queue[q].version = read[SOFT_STAGE].version[l] then
              queued := true;
              word[l] := queue[q].tag;
            end;
          end;
          if queued then
            written := true;
          elsif isundefined(soft_store[l][read[SOFT_STAGE].version[l]]) then
            blank := true;
          else
            written := true;
            word[l] := soft_store[l][read[SOFT_STAGE].version[l]];
          end;
        end;
      end;
      if written & blank then
        error "read saw a half-written version";
      end;
      if written then
        for l: layer_t do
          if read[SOFT_STAGE].owner[l] = OWNER_CODEWORD & word[l] != word[0] then
            error "read mixed two passes";
          end;
        end;
      end;
      if !written | word[0] != read[SOFT_STAGE].expected_tag then
        error "read returned a version other than the published one";
      end;
    end;

    -- remapper pass start
    if start then
      writer.busy := true;
      writer.layer := 0;
      writer.version := next_version;
      writer.tag := next_tag;
    end;

    -- The ready is taken from the queue at the start of the cycle, so a full
    -- queue holds the write even when its head goes to the bank now.
    flip_now := flip_due();
    accepted := writer.busy & !queue[QUEUE_DEPTH - 1].valid;

    -- head to the bank in a cycle without a read
    drained := queue[0].valid & !soft_busy;
    if drained then
      soft_store[queue[0].layer][queue[0].version] := queue[0].tag;
      for q: queue_index_t do
        if q < QUEUE_DEPTH - 1 then
          queue[q] := queue[q + 1];
        end;
      end;
      clear_entry(queue[QUEUE_DEPTH - 1]);
    end;

    if accepted then
      if queue[0].valid then
        queue[1].valid := true;
        queue[1].layer := writer.layer;
        queue[1].version := writer.version;
        queue[1].tag := writer.tag;
      else
        queue[0].valid := true;
        queue[0].layer := writer.layer;
        queue[0].version := writer.version;
        queue[0].tag := writer.tag;
      end;

      -- flip timer
      if writer.layer = last_owned() then
        flipped_version := writer.version;
        flipped_tag := writer.tag;
        next_version := 1 - writer.version;
        next_tag := (writer.tag + 1) % TAG_COUNT;
        if FLIP_DELAY = 0 then
          flip_now := true;
        else
          flip_armed := true;
          flip_count := 0;
        end;
      end;

      if writer.layer = last_owned() then
        undefine writer;
        writer.busy := false;
      else
        writer.layer := writer.layer + 1;
      end;
    end;

    -- version flip, abort wins a tie
    if abort then
      cw_state := CW_ABORTED;
      undefine writer;
      writer.busy := false;
      flip_armed := false;
      undefine flip_count;
    elsif flip_now then
      cw_version := flipped_version;
      cw_state := CW_PUBLISHED;
      published_tag := flipped_tag;
      flip_armed := false;
      undefine flip_count;
      if WRITE_GAP > 0 then
        since_flip := 1;
      end;
    end;
    if flip_armed then
      flip_count := flip_count + 1;
    end;
    if !flip_now & since_flip < WRITE_GAP then
      since_flip := since_flip + 1;
    end;
    if !flip_armed then
      undefine flipped_version;
      undefine flipped_tag;
    end;

    -- advance the read pipeline
    for s: stage_t do
      if READ_DEPTH - 1 - s > 0 then
        read[READ_DEPTH - 1 - s] := read[READ_DEPTH - 2 - s];
      end;
    end;
    clear_read(read[0]);
    if issue then
      read[0].valid := true;
    end;
  end;
end;

cover "read looked up the old version as the flip landed"
  read[SOFT_STAGE].valid & read[SOFT_STAGE].state[0] = CW_PUBLISHED &
  cw_state = CW_PUBLISHED & read[SOFT_STAGE].version[0] != cw_version;

cover "next pass writes while a read of the codeword is in flight"
  writer.busy & cw_state = CW_PUBLISHED &
  exists s: stage_t do
    read[s].valid & s >= LOOKUP_STAGE & s <= SOFT_STAGE
  end;

cover "write queued in a read cycle"
  writer.busy & read[SOFT_STAGE].valid & !queue[QUEUE_DEPTH - 1].valid;

cover "write held by a full queue"
  writer.busy & queue[QUEUE_DEPTH - 1].valid;

cover "first publish between a lookup and its soft-store read"
  read[SOFT_STAGE].valid & read[SOFT_STAGE].state[0] = CW_NONE &
  cw_state = CW_PUBLISHED;

cover "read of an aborted owner"
  read[SOFT_STAGE].valid & read[SOFT_STAGE].state[0] = CW_ABORTED &
  !isundefined(published_tag);

cover "third pass written"
  cw_state = CW_PUBLISHED & published_tag = 2;

cover "read of a published owner beside an unowned layer"
  read[SOFT_STAGE].valid & read[SOFT_STAGE].state[0] = CW_PUBLISHED &
  read[SOFT_STAGE].owner[LAYER_COUNT - 1] = OWNER_NONE;
