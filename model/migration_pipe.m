-- Migration of one instrument between the cold path and engine 0, cycle by
-- cycle, from the check stage through issue to the book stage.

-- SIZES
const
  NUM_MESSAGES : 6;     -- messages of instrument A, B or EPOCH per run
  REPLAY_DEPTH : 2;
  ISSUE_DEPTH : 4;
  NUM_FLIGHT : 4;       -- operations of A and copies after issue
  STALL_LIMIT : 3;      -- check-stage stall cycles per migration

  -- Whether the rows written by an unbind copy reach a following cold
  -- operation of the instrument through row forwarding. With false, such an
  -- operation sees only what the row RAM held when it read it.
  UNLOAD_FORWARDED : true;

type
  seq_t : 0..NUM_MESSAGES;
  source_t : enum { IN_NONE, IN_A, IN_B, IN_EPOCH };
  flight_kind_t : enum { F_OP, F_BIND, F_UNBIND };
  migr_phase_t : enum { MIGR_IDLE, MIGR_PARK, MIGR_REPLAY, MIGR_SETTLE };

  stage_t : record
    valid : boolean;
    source : source_t;
    bank : 0..1;
    seq : seq_t;
    park : boolean;
    hot : boolean;        -- path chosen at C1
  end;

  queued_t : record
    source : source_t;
    bank : 0..1;
    seq : seq_t;
    hot : boolean;
  end;

  flight_t : record
    valid : boolean;
    kind : flight_kind_t;
    seq : seq_t;
    hot : boolean;
    age : 0..7;
    issue_phase : 0..1;
    snapshot : seq_t;     -- row RAM value read in F+1 or F+2
    value : seq_t;        -- book version at the book stage
  end;

var
  phase : 0..1;
  messages_left : 0..NUM_MESSAGES;
  head : stage_t;              -- FIFO head
  c0_took : boolean;           -- C0 took a message in the last cycle
  c0 : stage_t;
  c1 : stage_t;
  c2 : stage_t;
  next_seq : seq_t;            -- next operation number of A, given at C1

  issue_q : array [0..ISSUE_DEPTH-1] of queued_t;
  issue_count : 0..ISSUE_DEPTH;
  replay_q : array [0..REPLAY_DEPTH-1] of queued_t;
  replay_count : 0..REPLAY_DEPTH;
  scoreboard : 0..ISSUE_DEPTH + 2;   -- A operations from C1 to issue
  a_gap : 0..2;                 -- cycles since A last issued less one, saturating
  b_gap : 0..2;
  last_row_bank : 0..2;         -- row bank used by last cycle's issue, 2 none

  flight : array [0..NUM_FLIGHT-1] of flight_t;

  -- book of A
  row_ram : seq_t;
  row_writer_forwarded : boolean;   -- last cold writer reaches readers by forwarding
  row_latest : seq_t;               -- version of the last cold writer at its book stage
  engine_cells : seq_t;
  engine_held : boolean;
  cold_held : boolean;

  -- binding and migration
  hot_request : boolean;
  bound : boolean;
  migr_phase : migr_phase_t;
  copy_passed : boolean;
  mark : seq_t;
  mark_old_hot : boolean;
  mark_new_hot : boolean;
  stall_cycles : 0..STALL_LIMIT + 1;

  published : seq_t;

-- HELPERS
function parking() : boolean;
begin
  return migr_phase = MIGR_PARK | migr_phase = MIGR_REPLAY;
end;

function free_flight() : 0..NUM_FLIGHT;
begin
  for n : 0..NUM_FLIGHT-1 do
    if !flight[n].valid then return n; endif;
  endfor;
  return NUM_FLIGHT;
end;

-- A cold read at the book stage: forwarding where the last writer is
-- forwarded, else the RAM value read in F+1 or F+2.
function cold_input(f : flight_t) : seq_t;
begin
  if row_writer_forwarded then return row_latest; endif;
  return f.snapshot;
end;

procedure launch(kind : flight_kind_t; seq : seq_t; hot : boolean);
var n : 0..NUM_FLIGHT;
begin
  n := free_flight();
  assert n < NUM_FLIGHT "too many operations in flight";
  flight[n].valid := true;
  flight[n].kind := kind;
  flight[n].seq := seq;
  flight[n].hot := hot;
  flight[n].age := 0;
  flight[n].issue_phase := phase;
  flight[n].snapshot := row_ram;
  flight[n].value := 0;
end;

-- START
startstate "book reset"
begin
  phase := 0;
  messages_left := NUM_MESSAGES;
  head.valid := false;
  c0_took := false;
  c0.valid := false;
  c1.valid := false;
  c2.valid := false;
  next_seq := 0;
  issue_count := 0;
  replay_count := 0;
  scoreboard := 0;
  a_gap := 2;
  b_gap := 2;
  last_row_bank := 2;
  for n : 0..NUM_FLIGHT-1 do flight[n].valid := false; endfor;
  row_ram := 0;
  row_writer_forwarded := true;
  row_latest := 0;
  engine_cells := 0;
  engine_held := false;
  cold_held := true;
  hot_request := false;
  bound := false;
  migr_phase := MIGR_IDLE;
  copy_passed := false;
  mark := 0;
  mark_old_hot := false;
  mark_new_hot := false;
  stall_cycles := 0;
  published := 0;
end;

-- ONE CYCLE
-- Every stage reads the registers as they were at the start of the cycle.
ruleset source : source_t; bank : 0..1 do
  rule "cycle"
    (source = IN_NONE & bank = 0) |
    (source != IN_NONE & messages_left > 0 & !head.valid)
  ==>
  var f : flight_t;
  var issued : boolean;
  var pick : 0..ISSUE_DEPTH;
  var older_a : boolean;
  var older_b : boolean;
  var ok : boolean;
  var c1_moves : boolean;
  var c0_moves : boolean;
  var a_passed_c1 : boolean;
  var a_issued : boolean;
  var b_issued : boolean;
  var engine_write : boolean;
  var engine_value : seq_t;
  var bind_loaded : boolean;
  var start_migr : boolean;
  var start_phase : migr_phase_t;
  var start_bound : boolean;
  var start_scoreboard : 0..ISSUE_DEPTH + 2;
  var start_replay_count : 0..REPLAY_DEPTH;
  var start_row_bank : 0..2;
  var row_bank : 0..2;
  var entry : queued_t;
  begin
    start_phase := migr_phase;
    start_bound := bound;
    start_scoreboard := scoreboard;
    start_replay_count := replay_count;
    start_row_bank := last_row_bank;

    a_issued := false;
    b_issued := false;
    engine_write := false;
    engine_value := 0;
    bind_loaded := false;

    -- BOOK STAGES
    for n : 0..NUM_FLIGHT-1 do
      if flight[n].valid then
        f := flight[n];

        -- row RAM read in F+1 or F+2, whichever has phase 0 (row bank of A)
        if (f.age = 0 & f.issue_phase = 1) | (f.age = 1 & f.issue_phase = 0) then
          f.snapshot := row_ram;
        endif;

        if f.age = 3 then
          -- B0 is F+4, the next cycle
          if f.kind = F_OP then
            if (f.seq < mark ? mark_old_hot : mark_new_hot) != f.hot then
              error "operation on the wrong side of the marked point";
            endif;
            if f.hot then
              if !engine_held then error "hot operation met an engine without the book"; endif;
              assert engine_cells = f.seq "hot operation saw a stale engine";
            else
              if !cold_held then error "cold operation met a row without the book"; endif;
              assert cold_input(f) = f.seq "cold operation saw a stale row";
              row_latest := f.seq + 1;
              row_writer_forwarded := true;
            endif;
            f.value := f.seq + 1;
          elsif f.kind = F_BIND then
            if !cold_held | engine_held then error "bind copy met an unexpected book state"; endif;
            f.value := cold_input(f);
            assert f.value = mark "bind copy took a book that had not drained";
          else
            if !engine_held | cold_held then error "unbind copy met an unexpected book state"; endif;
            f.value := engine_cells;
            assert f.value = mark "unbind copy took a book that had not drained";
            row_latest := f.value;
            row_writer_forwarded := UNLOAD_FORWARDED;
            engine_held := false;
            cold_held := true;
          endif;
        endif;

        -- engine written at the end of B0+1
        if f.age = 4 then
          if f.kind = F_OP & f.hot then
            engine_write := true;
            engine_value := f.value;
          endif;
          if f.kind = F_BIND then
            engine_write := true;
            engine_value := f.value;
            bind_loaded := true;
          endif;
          if f.kind != F_OP then
            if migr_phase = MIGR_SETTLE then
              migr_phase := MIGR_IDLE;
            else
              copy_passed := true;
            endif;
          endif;
        endif;

        -- row RAM written in F+5 or F+6, whichever has phase 1
        if ((f.age = 4 & f.issue_phase = 0) | (f.age = 5 & f.issue_phase = 1)) &
           (f.kind = F_UNBIND | f.kind = F_OP & !f.hot) then
          row_ram := f.value;
        endif;

        -- records: hot at B0+2, cold at B0+3
        if f.kind = F_OP & ((f.hot & f.age = 5) | (!f.hot & f.age = 6)) then
          assert published = f.seq "record lost, duplicated or reordered";
          published := published + 1;
          f.valid := false;
        elsif f.kind != F_OP & f.age = 5 then
          f.valid := false;
        elsif f.age < 7 then
          f.age := f.age + 1;
        endif;
        flight[n] := f;
      endif;
    endfor;
    if engine_write then engine_cells := engine_value; endif;
    if bind_loaded then
      engine_held := true;
      cold_held := false;
    endif;

    -- ISSUE
    issued := false;
    row_bank := 2;

    -- copy first, once A has drained
    if start_phase = MIGR_PARK & start_scoreboard = 0 & a_gap >= 1 & start_row_bank != 0 then
      assert issue_count = 0 | !exists n : 0..ISSUE_DEPTH-1 do n < issue_count & issue_q[n].source = IN_A endexists
        "copy issued before the old path drained";
      if bound then launch(F_UNBIND, 0, false); else launch(F_BIND, 0, true); endif;
      bound := !bound;
      issued := true;
      a_issued := true;
      row_bank := 0;
      copy_passed := false;
      migr_phase := MIGR_REPLAY;
    endif;

    -- then a replayed operation
    if !issued & start_phase = MIGR_REPLAY & replay_count > 0 & a_gap >= 1 &
       replay_q[0].bank = phase & (bound | start_row_bank != 0) then
      entry := replay_q[0];
      for n : 0..REPLAY_DEPTH-2 do
        if n + 1 < replay_count then replay_q[n] := replay_q[n+1]; endif;
      endfor;
      replay_count := replay_count - 1;
      undefine replay_q[replay_count];
      launch(F_OP, entry.seq, bound);
      issued := true;
      a_issued := true;
      if !bound then row_bank := 0; endif;
    endif;

    -- then the oldest queued operation that may go
    if !issued then
      pick := ISSUE_DEPTH;
      older_a := false;
      older_b := false;
      for n : 0..ISSUE_DEPTH-1 do
        if n < issue_count & pick = ISSUE_DEPTH then
          if issue_q[n].source = IN_A then
            ok := !older_a & a_gap >= 1 & issue_q[n].bank = phase &
                  (issue_q[n].hot | start_row_bank != 0);
            older_a := true;
          else
            ok := !older_b & b_gap >= 1 & issue_q[n].bank = phase & start_row_bank != 1;
            older_b := true;
          endif;
          if ok then pick := n; endif;
        endif;
      endfor;
      if pick < ISSUE_DEPTH then
        entry := issue_q[pick];
        for n : 0..ISSUE_DEPTH-2 do
          if n >= pick & n + 1 < issue_count then issue_q[n] := issue_q[n+1]; endif;
        endfor;
        issue_count := issue_count - 1;
        undefine issue_q[issue_count];
        issued := true;
        if entry.source = IN_A then
          launch(F_OP, entry.seq, entry.hot);
          scoreboard := scoreboard - 1;
          a_issued := true;
          if !entry.hot then row_bank := 0; endif;
        else
          b_issued := true;
          row_bank := 1;
        endif;
      endif;
    endif;
    last_row_bank := row_bank;
    if a_issued then a_gap := 0; elsif a_gap < 2 then a_gap := a_gap + 1; endif;
    if b_issued then b_gap := 0; elsif b_gap < 2 then b_gap := b_gap + 1; endif;

    -- CHECK STAGES
    -- C2 to the issue queue or the replay queue
    if c2.valid then
      if c2.source = IN_A & c2.park then
        assert replay_count < REPLAY_DEPTH "replay queue overflow";
        replay_q[replay_count].source := IN_A;
        replay_q[replay_count].bank := c2.bank;
        replay_q[replay_count].seq := c2.seq;
        replay_q[replay_count].hot := false;
        replay_count := replay_count + 1;
      elsif c2.source != IN_EPOCH then
        assert issue_count < ISSUE_DEPTH "issue queue overflow";
        issue_q[issue_count].source := c2.source;
        issue_q[issue_count].bank := c2.bank;
        issue_q[issue_count].seq := c2.seq;
        issue_q[issue_count].hot := c2.hot;
        issue_count := issue_count + 1;
      endif;
      c2.valid := false;
    endif;

    -- C1 reads the migration state and parks; it stalls on a full replay queue
    c1_moves := true;
    a_passed_c1 := false;
    if c1.valid & c1.source = IN_A then
      if start_phase = MIGR_PARK | start_phase = MIGR_REPLAY then
        if start_replay_count + (c2.valid & c2.park ? 1 : 0) >= REPLAY_DEPTH then
          c1_moves := false;
          stall_cycles := stall_cycles + 1;
          assert stall_cycles <= STALL_LIMIT "input stall above its bound";
        else
          c1.park := true;
        endif;
      else
        c1.park := false;
        c1.hot := start_bound;
        scoreboard := scoreboard + 1;
        a_passed_c1 := true;
      endif;
      if c1_moves then
        c1.seq := next_seq;
        next_seq := next_seq + 1;
      endif;
    endif;
    if c1.valid & c1_moves then
      c2 := c1;
      c1.valid := false;
    endif;

    -- C0: the directory flips here for an EPOCH
    c0_moves := c0.valid & !c1.valid;
    if c0_moves then
      if c0.source = IN_EPOCH then hot_request := !hot_request; endif;
      c1 := c0;
      c0.valid := false;
    endif;

    -- FIFO head into C0, at most one message every two cycles
    if head.valid & !c0.valid & !c0_took then
      c0 := head;
      head.valid := false;
      c0_took := true;
    else
      c0_took := false;
    endif;

    if source != IN_NONE then
      head.valid := true;
      head.source := source;
      head.bank := bank;
      head.seq := 0;
      head.park := false;
      head.hot := false;
      messages_left := messages_left - 1;
    endif;

    -- Marked point. A parked operation between C1 and the replay queue still
    -- counts, so the queue and C2 must both be empty.
    if migr_phase = MIGR_REPLAY & replay_count = 0 & !(c2.valid & c2.park) then
      if copy_passed then migr_phase := MIGR_IDLE; else migr_phase := MIGR_SETTLE; endif;
    endif;

    -- MIGRATION START, seen by C1 from the next cycle
    start_migr := start_phase = MIGR_IDLE & migr_phase = MIGR_IDLE & hot_request != bound;
    if start_migr then
      migr_phase := MIGR_PARK;
      mark := next_seq;
      mark_old_hot := bound;
      mark_new_hot := !bound;
      stall_cycles := 0;
      copy_passed := false;
    endif;

    phase := 1 - phase;
  end;
end;

-- INVARIANTS
invariant "book held in exactly one place"
  cold_held != engine_held;

invariant "replay queue holds operations only while parking"
  replay_count = 0 | parking();

-- PROGRESS
liveness "every operation retires and the binding follows the request"
  !c0.valid & !c1.valid & !c2.valid & issue_count = 0 & replay_count = 0 &
  !head.valid & migr_phase = MIGR_IDLE & bound = hot_request &
  !exists n : 0..NUM_FLIGHT-1 do flight[n].valid endexists;

-- SCENARIOS THAT MUST BE REACHED
cover "input stalled on a full replay queue"
  stall_cycles > 0;

cover "unbind with parked operations"
  migr_phase = MIGR_PARK & bound & replay_count = REPLAY_DEPTH;

cover "bind with parked operations"
  migr_phase = MIGR_PARK & !bound & replay_count > 0;

cover "second marker during a migration"
  migr_phase = MIGR_PARK & hot_request = bound |
  (migr_phase = MIGR_REPLAY | migr_phase = MIGR_SETTLE) & hot_request != bound;
