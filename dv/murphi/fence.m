-- model fetch, model writeback and the line fence
--
-- Frames of LINES lines of LINE_RECS records, one record per address. A frame
-- starts at base 0 or base 1, so a change of base moves every record by one
-- address. Bursts hold up to BURST_RECS records and never cross a multiple of
-- BOUNDARY. Records stand in for beats and bursts move as a whole.

const
  LINES: 2;
  LINE_RECS: 3;
  FRAME_RECS: 6;
  ADDRS: 7;
  BURST_RECS: 2;
  BOUNDARY: 4;
  READS_MAX: 2;
  WRITES_MAX: 2;
  WRITE_QUEUE: 3;
  FETCH_RECS: 3;
  WB_CREDITS: 2;
  SEQS: 3;

  -- 0 is the design, every other value one rejected alternative
  --   1: no "fence frame is newer" release
  --   2: watermark compared against the first line of a burst
  --   3: a change of base does not wait for closure
  --   4: fence moves to a new frame at its first record, not its first B
  --   5: the fetch drops nothing at a cut
  VARIANT: 0;

type
  seq_t: 0..SEQS-1;
  addr_t: 0..ADDRS-1;
  rec_t: 0..FRAME_RECS-1;
  rec_count_t: 0..FRAME_RECS;
  line_count_t: 0..LINES;
  base_t: 0..1;
  burst_t: 1..BURST_RECS;
  phase_t: enum { ENG_RUN, ENG_DONE };

  read_t: record
    first: rec_t;
    count: burst_t;
    seq: seq_t;
    base: base_t;
    sampled: boolean;
    drop: boolean;
  end;

  write_t: record
    marker: boolean;
    first: addr_t;
    count: burst_t;
    seq: seq_t;
    lines_after: line_count_t;
    applied: boolean;
  end;

var
  -- engine and frame controller
  eng_phase: phase_t;
  eng_seq: seq_t;
  eng_base: base_t;
  eng_next: rec_count_t;
  eng_prev_cut: boolean;
  eng_credits: 0..WB_CREDITS;

  -- fetch
  start_valid: boolean;
  start_seq: seq_t;
  start_base: base_t;
  start_prev_cut: boolean;
  start_geom: boolean;
  cut_seen: boolean;
  fetch_open: boolean;
  fetch_seq: seq_t;
  fetch_base: base_t;
  fetch_next: rec_count_t;
  fetch_given: rec_count_t;
  fetch_wait_closed: boolean;
  fetch_started: boolean;
  fetch_prev_valid: boolean;
  fetch_prev_seq: seq_t;
  fetch_reserved: 0..FETCH_RECS;
  fetch_buffered: 0..FETCH_RECS;
  read_count: 0..READS_MAX;
  reads: array [0..READS_MAX-1] of read_t;

  -- writeback
  wb_open: boolean;
  wb_seq: seq_t;
  wb_base: base_t;
  wb_next: rec_count_t;
  wb_first: addr_t;
  wb_fill: 0..BURST_RECS;
  wb_full: boolean;
  wb_end: boolean;
  wb_end_cut: boolean;
  wb_lines: line_count_t;
  write_count: 0..WRITE_QUEUE;
  write_bursts: 0..WRITES_MAX;
  writes: array [0..WRITE_QUEUE-1] of write_t;

  -- fence
  fence_valid: boolean;
  fence_seq: seq_t;
  fence_lines: line_count_t;
  fence_closed: boolean;

  -- environment
  cuts_allowed: boolean;

  -- memory, the frame that last sampled each address
  read_by: array [addr_t] of seq_t;

function next_seq(s: seq_t): seq_t;
begin
  return (s + 1) % SEQS;
end;

function newer(a: seq_t; b: seq_t): boolean;
begin
  return (a + SEQS - b) % SEQS = 1;
end;

function burst_length(base: base_t; rec: rec_t): burst_t;
var room: 0..BOUNDARY;
var left: rec_count_t;
begin
  room := BOUNDARY - ((base + rec) % BOUNDARY);
  left := FRAME_RECS - rec;
  if left < room then room := left; endif;
  if room > BURST_RECS then room := BURST_RECS; endif;
  return room;
end;

function fence_allows(last_line: line_count_t; first_line: line_count_t): boolean;
begin
  if !fetch_prev_valid then return true; endif;
  if !fence_valid then return false; endif;
  if VARIANT != 1 & newer(fence_seq, fetch_prev_seq) then return true; endif;
  if fence_seq != fetch_prev_seq then return false; endif;
  if fence_closed then return true; endif;
  if fetch_wait_closed & VARIANT != 3 then return false; endif;
  if VARIANT = 2 then return fence_lines > first_line; endif;
  return fence_lines > last_line;
end;

procedure take_start();
begin
  fetch_wait_closed := start_geom | (start_base != fetch_base);
  fetch_prev_valid := fetch_started;
  fetch_prev_seq := fetch_seq;
  fetch_started := true;
  fetch_open := true;
  fetch_seq := start_seq;
  fetch_base := start_base;
  fetch_next := 0;
  fetch_given := 0;
  start_valid := false;
  undefine start_seq;
  undefine start_base;
  undefine start_prev_cut;
  undefine start_geom;
end;

procedure fence_take(w: write_t);
begin
  if VARIANT = 4 & fence_valid & w.seq != fence_seq then return; endif;
  if !fence_valid | w.seq != fence_seq then
    if fence_valid & !fence_closed then
      error "fence left a frame with writes outstanding";
    endif;
    fence_valid := true;
    fence_seq := w.seq;
    fence_lines := 0;
    fence_closed := false;
  endif;
  if w.marker then
    fence_closed := true;
  elsif w.lines_after > fence_lines then
    fence_lines := w.lines_after;
  endif;
end;

startstate
begin
  eng_phase := ENG_DONE;
  eng_seq := 0;
  eng_base := 0;
  eng_next := 0;
  eng_prev_cut := false;
  eng_credits := WB_CREDITS;
  start_valid := false;
  cut_seen := false;
  fetch_open := false;
  fetch_seq := SEQS - 1;
  fetch_base := 0;
  fetch_next := 0;
  fetch_given := 0;
  fetch_wait_closed := false;
  fetch_started := false;
  fetch_prev_valid := false;
  fetch_reserved := 0;
  fetch_buffered := 0;
  read_count := 0;
  wb_open := false;
  wb_next := 0;
  wb_fill := 0;
  wb_full := false;
  wb_end := false;
  wb_end_cut := false;
  wb_lines := 0;
  write_count := 0;
  write_bursts := 0;
  fence_valid := false;
  cuts_allowed := true;
end;

-- from here on the stream is clean, so frames must keep completing
rule "stop cuts"
  cuts_allowed
==>
begin
  cuts_allowed := false;
end;

-- frame controller commits the next frame
ruleset base: base_t; geom: boolean do
  rule "commit"
    eng_phase = ENG_DONE
  ==>
  begin
    if start_valid then error "second start while one is held"; endif;
    eng_seq := next_seq(eng_seq);
    start_valid := true;
    start_seq := eng_seq;
    start_base := base;
    start_prev_cut := eng_prev_cut;
    start_geom := geom;
    eng_base := base;
    eng_next := 0;
    eng_phase := ENG_RUN;
  end;
endruleset;

-- fetch takes a held start
rule "fetch start"
  start_valid &
  (start_prev_cut -> cut_seen) &
  (!start_prev_cut -> (!fetch_open | fetch_next = FRAME_RECS))
==>
begin
  if start_prev_cut then cut_seen := false; endif;
  take_start();
end;

-- fetch issues a read burst
rule "fetch read"
  fetch_open & fetch_next < FRAME_RECS & read_count < READS_MAX &
  fetch_reserved + burst_length(fetch_base, fetch_next) <= FETCH_RECS &
  fence_allows((fetch_next + burst_length(fetch_base, fetch_next) - 1) / LINE_RECS,
               fetch_next / LINE_RECS)
==>
var n: burst_t;
begin
  n := burst_length(fetch_base, fetch_next);
  reads[read_count].first := fetch_next;
  reads[read_count].count := n;
  reads[read_count].seq := fetch_seq;
  reads[read_count].base := fetch_base;
  reads[read_count].sampled := false;
  reads[read_count].drop := false;
  read_count := read_count + 1;
  fetch_reserved := fetch_reserved + n;
  fetch_next := fetch_next + n;
end;

-- memory samples a read burst
ruleset i: 0..READS_MAX-1 do
  rule "memory read"
    i < read_count & !reads[i].sampled
  ==>
  begin
    for r: rec_t do
      if !reads[i].drop & r >= reads[i].first & r < reads[i].first + reads[i].count then
        read_by[reads[i].base + r] := reads[i].seq;
      endif;
    endfor;
    reads[i].sampled := true;
  end;
endruleset;

-- R returns in order
rule "read data"
  read_count > 0 & reads[0].sampled
==>
begin
  if reads[0].drop then
    fetch_reserved := fetch_reserved - reads[0].count;
  else
    if !fetch_open | reads[0].seq != fetch_seq then
      error "read data for a frame the fetch is not reading";
    endif;
    fetch_buffered := fetch_buffered + reads[0].count;
  endif;
  for i: 0..READS_MAX-2 do
    reads[i] := reads[i+1];
  endfor;
  undefine reads[READS_MAX-1];
  read_count := read_count - 1;
end;

-- engine issues a pair and writes its record
rule "engine pair"
  eng_phase = ENG_RUN & eng_next < FRAME_RECS & fetch_buffered > 0 &
  eng_credits > 0 & !wb_full & !wb_end
==>
var a: addr_t;
begin
  if !fetch_open | fetch_seq != eng_seq then
    error "engine took a record of another frame";
  endif;
  fetch_buffered := fetch_buffered - 1;
  fetch_reserved := fetch_reserved - 1;
  fetch_given := fetch_given + 1;
  if fetch_given = FRAME_RECS then
    fetch_open := false;
  endif;
  eng_credits := eng_credits - 1;
  eng_next := eng_next + 1;

  if !wb_open then
    wb_open := true;
    wb_seq := eng_seq;
    wb_base := eng_base;
    wb_next := 0;
    wb_lines := 0;
  endif;
  if wb_next != eng_next - 1 then error "writeback lost a record"; endif;
  a := wb_base + wb_next;
  if read_by[a] != wb_seq then error "record written that its frame did not read"; endif;
  if wb_fill = 0 then wb_first := a; endif;
  wb_fill := wb_fill + 1;
  wb_next := wb_next + 1;
  wb_lines := wb_next / LINE_RECS;
  if wb_fill = BURST_RECS | (a + 1) % BOUNDARY = 0 then
    wb_full := true;
  endif;
end;

-- end of frame after the last pair
rule "engine eof"
  eng_phase = ENG_RUN & eng_next = FRAME_RECS & !wb_full & !wb_end
==>
begin
  wb_end := true;
  if wb_fill > 0 then wb_full := true; endif;
  eng_prev_cut := false;
  eng_phase := ENG_DONE;
end;

-- start of frame cuts the frame, the marker takes a credit
rule "engine cut"
  cuts_allowed & eng_phase = ENG_RUN & eng_next > 0 & eng_credits > 0 &
  !wb_full & !wb_end
==>
begin
  eng_credits := eng_credits - 1;
  if !wb_open then
    wb_open := true;
    wb_seq := eng_seq;
    wb_base := eng_base;
    wb_next := 0;
    wb_lines := 0;
  endif;
  wb_end := true;
  wb_end_cut := true;
  if wb_fill > 0 then wb_full := true; endif;
  eng_prev_cut := true;
  eng_phase := ENG_DONE;
  if cut_seen then error "second cut before a start"; endif;
  cut_seen := true;

  -- fetch drops the cut frame
  if VARIANT != 5 then
    if fetch_open then
      for i: 0..READS_MAX-1 do
        if i < read_count & reads[i].seq = fetch_seq then
          reads[i].drop := true;
        endif;
      endfor;
      fetch_reserved := fetch_reserved - fetch_buffered;
      fetch_buffered := 0;
      fetch_open := false;
    endif;
  endif;
end;

-- writeback issues AW and W of a full burst
rule "write burst"
  wb_full & write_bursts < WRITES_MAX & write_count < WRITE_QUEUE
==>
begin
  writes[write_count].marker := false;
  writes[write_count].first := wb_first;
  writes[write_count].count := wb_fill;
  writes[write_count].seq := wb_seq;
  writes[write_count].lines_after := wb_lines;
  writes[write_count].applied := false;
  write_count := write_count + 1;
  write_bursts := write_bursts + 1;
  eng_credits := eng_credits + wb_fill;
  wb_fill := 0;
  undefine wb_first;
  wb_full := false;
end;

-- write bursts may end early, so the fence must not lean on their split points
rule "write burst early"
  wb_fill > 0 & !wb_full
==>
begin
  wb_full := true;
end;

-- writeback closes the frame behind its last burst
rule "write marker"
  wb_end & !wb_full & wb_fill = 0 & write_count < WRITE_QUEUE
==>
begin
  writes[write_count].marker := true;
  writes[write_count].seq := wb_seq;
  writes[write_count].lines_after := wb_lines;
  write_count := write_count + 1;
  if wb_end_cut then
    eng_credits := eng_credits + 1;
  endif;
  wb_end := false;
  wb_end_cut := false;
  wb_open := false;
  undefine wb_seq;
  undefine wb_base;
  wb_next := 0;
  wb_lines := 0;
end;

-- memory performs a write burst
ruleset i: 0..WRITE_QUEUE-1 do
  rule "memory write"
    i < write_count & !writes[i].marker & !writes[i].applied
  ==>
  begin
    for a: addr_t do
      if a >= writes[i].first & a < writes[i].first + writes[i].count then
        if read_by[a] != writes[i].seq then
          error "a later frame read a record before this frame's write landed";
        endif;
      endif;
    endfor;
    writes[i].applied := true;
  end;
endruleset;

-- B returns in order, markers pass behind the bursts ahead of them
rule "write response"
  write_count > 0 & (writes[0].marker | writes[0].applied)
==>
begin
  if !writes[0].marker then
    write_bursts := write_bursts - 1;
  endif;
  fence_take(writes[0]);
  for i: 0..WRITE_QUEUE-2 do
    writes[i] := writes[i+1];
  endfor;
  undefine writes[WRITE_QUEUE-1];
  write_count := write_count - 1;
end;

-- rejected alternative: fence follows the writeback's open frame
rule "fence at first record"
  VARIANT = 4 & wb_open & fence_valid & wb_seq != fence_seq
==>
begin
  fence_seq := wb_seq;
  fence_lines := 0;
  fence_closed := false;
end;

invariant "fetch reservation covers its buffer"
  fetch_buffered <= fetch_reserved;

invariant "fetch reads in address order"
  read_count > 1 -> forall i: 0..READS_MAX-2 do
    (i + 1 < read_count & reads[i].seq = reads[i+1].seq) ->
      reads[i].first + reads[i].count = reads[i+1].first
  end;

invariant "writes in address order"
  write_count > 1 -> forall i: 0..WRITE_QUEUE-2 do
    (i + 1 < write_count & !writes[i].marker & !writes[i+1].marker &
     writes[i].seq = writes[i+1].seq) ->
      writes[i].first + writes[i].count = writes[i+1].first
  end;

invariant "credits within the buffer"
  eng_credits + wb_fill <= WB_CREDITS;
