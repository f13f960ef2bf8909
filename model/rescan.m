-- Rebuild rescan of one bid side: kept levels, beyond counters, the
-- permanent boundary P, the request flag and queue, the probe, the refill
-- array with its cutoff, the walk, the fills and the aborts.

-- SIZES
const
  NUM_KEYS : 3;     -- order IDs
  NUM_PRICES : 5;   -- bid prices 1 to 5, higher is better
  MAX_QTY : 2;
  KEPT : 2;         -- stands for 64 kept levels
  TRIGGER : 2;      -- stands for 32, so every short side with beyond orders asks
  REFILL : 2;       -- refill array entries
  NUM_LOCS : 3;     -- CAM, bucket 0, bucket 1, walked in that order

  -- Fill rule. With true, a fill at its book stage moves P to the price it
  -- appends and removes that entry from the array. With false, the book
  -- leaves P alone at a fill and fill n takes array entry n.
  FILL_MOVES_BOUNDARY : true;

  -- Fill-phase rule for a MODIFY whose sub empties the array while its add
  -- is worse than P. With true the fills end there. With false the add goes
  -- into the array by P, which is wrong when the sub took the last beyond
  -- order.
  STOP_ON_EMPTIED : true;

type
  key_t : 0..NUM_KEYS-1;
  price_t : 0..NUM_PRICES;    -- 0 none
  qty_t : 0..MAX_QTY;
  sum_t : 0..NUM_KEYS*MAX_QTY;
  count_t : 0..NUM_KEYS;
  loc_t : 0..NUM_LOCS-1;
  kept_idx_t : 0..KEPT-1;
  refill_idx_t : 0..REFILL-1;

  order_t : record
    live : boolean;
    price : price_t;
    qty : qty_t;
  end;

  level_t : record
    price : price_t;
    qty : sum_t;
    count : count_t;
  end;

  -- PROBE: the probe fill is issued and has not reached the book.
  -- FINISH: the scan is over and the fill that clears the flag is due.
  rescan_state_t : enum { IDLE, PROBE, SCAN, FILL, FINISH };

var
  -- book of the side
  orders : array [key_t] of order_t;
  kept : array [kept_idx_t] of level_t;
  kept_depth : 0..KEPT;
  beyond_qty : sum_t;
  beyond_count : count_t;
  boundary : price_t;              -- P, defined while beyond_count > 0
  flag : boolean;                  -- OB_SIDE_RESCAN
  queued : boolean;                -- the side waits in the request queue

  -- rescan unit
  rescan : rescan_state_t;
  scan_p : price_t;                -- P as the rescan unit holds it
  walk_next : 0..NUM_LOCS;         -- locations below it are scanned
  refill : array [refill_idx_t] of level_t;
  refill_count : 0..REFILL;
  cutoff : price_t;                -- 0 none, else this price and worse are dropped
  fills_left : 0..KEPT;
  fills_done : 0..KEPT;

  -- report lag: the side came to KEPT levels or lost its beyond orders at
  -- the book, and the rescan unit has not seen the report yet
  unseen : boolean;
  unseen_op : boolean;             -- an operation reached the book since then
  gap_fill : boolean;              -- a fill met the gap since the last probe

  quiet : boolean;                 -- no more messages

-- HELPERS
function location(k : key_t) : loc_t;
begin
  if k = 0 then return 0; endif;
  if k = 1 then return 1; endif;
  return 2;
end;

function kept_index(p : price_t) : 0..KEPT;
begin
  for i : kept_idx_t do
    if i < kept_depth & kept[i].price = p then return i; endif;
  endfor;
  return KEPT;
end;

function refill_index(p : price_t) : 0..REFILL;
begin
  for i : refill_idx_t do
    if i < refill_count & refill[i].price = p then return i; endif;
  endfor;
  return REFILL;
end;

function scanned(k : key_t) : boolean;
begin
  return location(k) < walk_next;
end;

function live_qty(p : price_t) : sum_t;
var total : sum_t;
begin
  total := 0;
  for k : key_t do
    if orders[k].live & orders[k].price = p then total := total + orders[k].qty; endif;
  endfor;
  return total;
end;

function live_count(p : price_t) : count_t;
var total : count_t;
begin
  total := 0;
  for k : key_t do
    if orders[k].live & orders[k].price = p then total := total + 1; endif;
  endfor;
  return total;
end;

function outside_count() : count_t;
var total : count_t;
begin
  total := 0;
  for k : key_t do
    if orders[k].live & kept_index(orders[k].price) = KEPT then total := total + 1; endif;
  endfor;
  return total;
end;

function outside_qty() : sum_t;
var total : sum_t;
begin
  total := 0;
  for k : key_t do
    if orders[k].live & kept_index(orders[k].price) = KEPT then total := total + orders[k].qty; endif;
  endfor;
  return total;
end;

function best_outside() : price_t;
var best : price_t;
begin
  best := 0;
  for k : key_t do
    if orders[k].live & kept_index(orders[k].price) = KEPT & orders[k].price > best then
      best := orders[k].price;
    endif;
  endfor;
  return best;
end;

function scanned_count(p : price_t) : count_t;
var total : count_t;
begin
  total := 0;
  for k : key_t do
    if orders[k].live & orders[k].price = p & scanned(k) then total := total + 1; endif;
  endfor;
  return total;
end;

function scanned_qty(p : price_t) : sum_t;
var total : sum_t;
begin
  total := 0;
  for k : key_t do
    if orders[k].live & orders[k].price = p & scanned(k) then total := total + orders[k].qty; endif;
  endfor;
  return total;
end;

function worst_kept() : price_t;
begin
  if kept_depth = 0 then return 0; endif;
  return kept[kept_depth-1].price;
end;

-- The rescan unit follows changes only while its copy of P is exact.
function tracking() : boolean;
begin
  return (rescan = SCAN | rescan = FILL) & !unseen;
end;

-- REFILL ARRAY
procedure refill_clear();
begin
  refill_count := 0;
  cutoff := 0;
  for i : refill_idx_t do undefine refill[i]; endfor;
end;

procedure refill_add(p : price_t; q : qty_t);
var i : 0..REFILL;
var pos : 0..REFILL;
begin
  if cutoff != 0 & p <= cutoff then return; endif;
  i := refill_index(p);
  if i < REFILL then
    refill[i].qty := refill[i].qty + q;
    refill[i].count := refill[i].count + 1;
    return;
  endif;

  pos := 0;
  while pos < refill_count & refill[pos].price > p do pos := pos + 1; endwhile;
  if pos = REFILL then
    -- worse than every entry of a full array
    cutoff := p;
    return;
  endif;
  if refill_count = REFILL then
    cutoff := refill[REFILL-1].price;
    refill_count := REFILL - 1;
  endif;
  i := refill_count;
  while i > pos do refill[i] := refill[i-1]; i := i - 1; endwhile;
  refill[pos].price := p;
  refill[pos].qty := q;
  refill[pos].count := 1;
  refill_count := refill_count + 1;
end;

procedure refill_remove_entry(i : refill_idx_t);
var j : 0..REFILL;
begin
  j := i;
  while j + 1 < refill_count do refill[j] := refill[j+1]; j := j + 1; endwhile;
  refill_count := refill_count - 1;
  undefine refill[refill_count];
end;

procedure refill_sub(p : price_t; q : qty_t; c : 0..1);
var i : 0..REFILL;
begin
  if cutoff != 0 & p <= cutoff then return; endif;
  i := refill_index(p);
  assert i < REFILL "refill array lost a collected order";
  assert refill[i].qty >= q & refill[i].count >= c "refill entry underflow";
  refill[i].qty := refill[i].qty - q;
  refill[i].count := refill[i].count - c;
  if refill[i].count = 0 then
    assert refill[i].qty = 0 "refill entry with quantity and no order";
    refill_remove_entry(i);
  endif;
end;

-- RESCAN UNIT
procedure stop_scan();
begin
  refill_clear();
  walk_next := 0;
  fills_left := 0;
  fills_done := 0;
  unseen := false;
  unseen_op := false;
end;

-- The book path sends a request when an operation, after its own effect
-- and any clear of the flag, leaves the side short with beyond orders and
-- the flag clear. A side already in the queue is not queued again.
procedure book_request();
begin
  if kept_depth < TRIGGER & beyond_count > 0 & !flag then
    flag := true;
    queued := true;
  endif;
end;

-- An operation at the book that brings the side to KEPT levels or takes its
-- last beyond order ends any tracking, once its report is seen.
procedure book_event();
begin
  if unseen then
    unseen_op := true;
  elsif (rescan = SCAN | rescan = FILL) & (kept_depth = KEPT | beyond_count = 0) then
    unseen := true;
  endif;
end;

-- BOOK STAGE
procedure level_insert(p : price_t; q : qty_t);
var pos : 0..KEPT;
var i : 0..KEPT;
begin
  pos := 0;
  while pos < kept_depth & kept[pos].price > p do pos := pos + 1; endwhile;

  -- push-out of the worst level of a full side
  if kept_depth = KEPT then
    assert pos < KEPT "insert below a full side";
    beyond_qty := beyond_qty + kept[KEPT-1].qty;
    beyond_count := beyond_count + kept[KEPT-1].count;
    kept_depth := KEPT - 1;
    undefine kept[KEPT-1];
  endif;

  i := kept_depth;
  while i > pos do kept[i] := kept[i-1]; i := i - 1; endwhile;
  kept[pos].price := p;
  kept[pos].qty := q;
  kept[pos].count := 1;
  kept_depth := kept_depth + 1;
  if kept_depth = KEPT then boundary := kept[KEPT-1].price; endif;
end;

procedure level_delete(i : kept_idx_t);
var j : 0..KEPT;
begin
  j := i;
  while j + 1 < kept_depth do kept[j] := kept[j+1]; j := j + 1; endwhile;
  kept_depth := kept_depth - 1;
  undefine kept[kept_depth];
end;

procedure beyond_take(q : qty_t; c : 0..1);
begin
  assert beyond_qty >= q & beyond_count >= c "beyond counter underflow";
  beyond_qty := beyond_qty - q;
  beyond_count := beyond_count - c;
  if beyond_count = 0 then boundary := 0; endif;
end;

-- Placement of a new order by the book rules of the specification. The
-- rescan unit decides the region by its own copy of P, and the two must
-- agree while it tracks the side.
procedure book_add(k : key_t; p : price_t; q : qty_t);
var i : 0..KEPT;
var to_kept : boolean;
begin
  i := kept_index(p);
  if i < KEPT then
    to_kept := true;
  elsif beyond_count > 0 then
    to_kept := p >= boundary;
  else
    to_kept := kept_depth < KEPT | p > worst_kept();
  endif;
  -- With no beyond orders left the operation ends the tracking anyway.
  if tracking() & beyond_count > 0 then
    assert to_kept = (p >= scan_p) "rescan unit placed a new order in the wrong region";
  endif;

  -- the unit's own view, by its copy of P
  if tracking() & scanned(k) & p < scan_p then refill_add(p, q); endif;

  if to_kept then
    if i < KEPT then
      kept[i].qty := kept[i].qty + q;
      kept[i].count := kept[i].count + 1;
    else
      level_insert(p, q);
    endif;
  else
    if beyond_count = 0 then boundary := worst_kept(); endif;
    beyond_qty := beyond_qty + q;
    beyond_count := beyond_count + 1;
  endif;
end;

-- Take quantity q and count c (0 or 1) off the order's place.
procedure book_sub(k : key_t; p : price_t; q : qty_t; c : 0..1);
var i : 0..KEPT;
begin
  i := kept_index(p);
  if tracking() then
    assert (i < KEPT) = (p >= scan_p) "rescan unit took a resting order from the wrong region";
  endif;
  if tracking() & scanned(k) & p < scan_p then refill_sub(p, q, c); endif;
  if i < KEPT then
    assert kept[i].qty >= q & kept[i].count >= c "kept level underflow";
    kept[i].qty := kept[i].qty - q;
    kept[i].count := kept[i].count - c;
    if kept[i].count = 0 then level_delete(i); endif;
  else
    beyond_take(q, c);
  endif;
end;

procedure book_requantify(k : key_t; p : price_t; old_q : qty_t; new_q : qty_t);
begin
  book_sub(k, p, old_q, 0);
  if tracking() & scanned(k) & p < scan_p & !(cutoff != 0 & p <= cutoff) then
    assert refill_index(p) < REFILL "refill array lost a collected order";
    refill[refill_index(p)].qty := refill[refill_index(p)].qty + new_q;
  endif;
  if kept_index(p) < KEPT then
    kept[kept_index(p)].qty := kept[kept_index(p)].qty + new_q;
  else
    beyond_qty := beyond_qty + new_q;
  endif;
end;

procedure clear_side();
begin
  for k : key_t do
    orders[k].live := false;
    undefine orders[k].price;
    undefine orders[k].qty;
  endfor;
  for i : kept_idx_t do undefine kept[i]; endfor;
  kept_depth := 0;
  beyond_qty := 0;
  beyond_count := 0;
  boundary := 0;
  flag := false;
  -- an open rescan of the instrument is dropped; a queued request stays
  if rescan != IDLE then
    rescan := IDLE;
    stop_scan();
  endif;
end;

-- START
startstate "book reset"
begin
  for k : key_t do
    orders[k].live := false;
  endfor;
  kept_depth := 0;
  beyond_qty := 0;
  beyond_count := 0;
  boundary := 0;
  flag := false;
  queued := false;
  rescan := IDLE;
  scan_p := 0;
  walk_next := 0;
  refill_count := 0;
  cutoff := 0;
  fills_left := 0;
  fills_done := 0;
  unseen := false;
  unseen_op := false;
  gap_fill := false;
  quiet := false;
end;

-- MESSAGES
-- The order table, the book and the refill array change in one step. The
-- scanned state is the one at the order table, and the array takes the
-- change in T3 order, which here is the step order.
ruleset k : key_t; p : 1..NUM_PRICES; q : 1..MAX_QTY do
  rule "ADD"
    !quiet & !(unseen & unseen_op) & !orders[k].live
  ==>
  begin
    orders[k].live := true;
    orders[k].price := p;
    orders[k].qty := q;
    book_add(k, p, q);
    book_event();
    book_request();
  end;

  rule "MODIFY"
    !quiet & !(unseen & unseen_op) & orders[k].live & (orders[k].price != p | orders[k].qty != q)
  ==>
  var old_p : price_t;
  var old_q : qty_t;
  begin
    old_p := orders[k].price;
    old_q := orders[k].qty;
    orders[k].qty := q;
    if old_p = p then
      book_requantify(k, p, old_q, q);
    else
      book_sub(k, old_p, old_q, 1);
      orders[k].price := p;
      -- The unit cannot tell whether the sub took the last beyond order, so
      -- once the sub has emptied the array in the fill phase it ends the
      -- fills rather than trust its region for the add.
      if STOP_ON_EMPTIED & rescan = FILL & !unseen & old_p < scan_p & p < scan_p &
         refill_count = 0 then
        rescan := FINISH;
        stop_scan();
      endif;
      book_add(k, p, q);
    endif;
    book_event();
    book_request();
  end;
end;

-- CANCEL and SNAP_BEGIN act on the side exactly as EXECUTE and CLEAR do,
-- so each pair shares one rule.
ruleset k : key_t; d : 1..MAX_QTY do
  rule "EXECUTE or CANCEL"
    !quiet & !(unseen & unseen_op) & orders[k].live & d <= orders[k].qty
  ==>
  begin
    if d = orders[k].qty then
      book_sub(k, orders[k].price, d, 1);
      orders[k].live := false;
      undefine orders[k].price;
      undefine orders[k].qty;
    else
      book_sub(k, orders[k].price, d, 0);
      orders[k].qty := orders[k].qty - d;
    endif;
    book_event();
    book_request();
  end;
end;

ruleset k : key_t do
  rule "DELETE"
    !quiet & !(unseen & unseen_op) & orders[k].live
  ==>
  begin
    book_sub(k, orders[k].price, orders[k].qty, 1);
    orders[k].live := false;
    undefine orders[k].price;
    undefine orders[k].qty;
    book_event();
    book_request();
  end;
end;

rule "CLEAR or SNAP_BEGIN"
  !quiet & !(unseen & unseen_op)
==>
begin
  clear_side();
end;

rule "messages stop"
  !quiet
==>
begin
  quiet := true;
end;

-- RESCAN
rule "serve the queue head"
  rescan = IDLE & queued
==>
begin
  queued := false;
  rescan := PROBE;
end;

-- The probe reads the side at its book stage. Changes until its report
-- are ignored, because nothing is scanned yet.
rule "probe at the book"
  rescan = PROBE
==>
begin
  if kept_depth < TRIGGER & beyond_count > 0 then
    rescan := SCAN;
    scan_p := boundary;
    stop_scan();
    gap_fill := false;
  else
    rescan := FINISH;
  endif;
end;

rule "walk visit"
  rescan = SCAN & !unseen & walk_next < NUM_LOCS
==>
begin
  for k : key_t do
    if orders[k].live & location(k) = walk_next & orders[k].price < scan_p then
      refill_add(orders[k].price, orders[k].qty);
    endif;
  endfor;
  walk_next := walk_next + 1;
end;

rule "lap end"
  rescan = SCAN & !unseen & walk_next = NUM_LOCS
==>
begin
  fills_left := KEPT - kept_depth;
  if refill_count < fills_left then fills_left := refill_count; endif;
  fills_done := 0;
  if fills_left = 0 then
    rescan := FINISH;
    stop_scan();
  else
    rescan := FILL;
  endif;
end;

-- A report of an operation that filled the side or took its last beyond
-- order stops the rescan, and a fill that only clears the flag follows.
rule "report seen"
  unseen
==>
begin
  rescan := FINISH;
  stop_scan();
end;

-- One operation, which may be a fill, can reach the book between the
-- operation and its report. A fill there appends by the book rules as
-- usual and must still append the best beyond price.
rule "fill"
  rescan = FILL & fills_left > 0 & !(unseen & unseen_op)
==>
var i : kept_idx_t;
var append : boolean;
var last : boolean;
var gap : boolean;
begin
  last := fills_left = 1 | (FILL_MOVES_BOUNDARY & refill_count <= 1);
  gap := unseen;
  if FILL_MOVES_BOUNDARY then
    append := refill_count > 0 & kept_depth < KEPT;
  else
    append := fills_done < refill_count & kept_depth < KEPT;
  endif;

  if append then
    if FILL_MOVES_BOUNDARY then
      assert refill[0].price = best_outside() & refill[0].qty = live_qty(refill[0].price) &
             refill[0].count = live_count(refill[0].price) "fill is not the best beyond level";
      i := kept_depth;
      kept[i] := refill[0];
      scan_p := refill[0].price;
      refill_remove_entry(0);
    else
      i := kept_depth;
      kept[i] := refill[fills_done];
    endif;
    assert kept_depth = 0 | kept[i].price < worst_kept() "fill not below the kept levels";
    assert beyond_qty >= kept[i].qty & beyond_count >= kept[i].count "beyond counter underflow";
    beyond_qty := beyond_qty - kept[i].qty;
    beyond_count := beyond_count - kept[i].count;
    kept_depth := kept_depth + 1;
    if beyond_count = 0 then
      boundary := 0;
    elsif FILL_MOVES_BOUNDARY then
      boundary := kept[i].price;
    endif;
  endif;
  fills_done := fills_done + 1;
  fills_left := fills_left - 1;

  if gap then gap_fill := true; endif;
  if last then
    flag := false;
    rescan := IDLE;
    stop_scan();
  else
    book_event();
  endif;
  book_request();
end;

rule "finishing fill"
  rescan = FINISH
==>
begin
  flag := false;
  rescan := IDLE;
  stop_scan();
  book_request();
end;

-- BOOK INVARIANTS
invariant "kept levels sorted, unique and contiguous"
  forall i : kept_idx_t do
    (i < kept_depth -> kept[i].count > 0 & kept[i].price >= 1 & kept[i].price <= NUM_PRICES) &
    (i + 1 < kept_depth -> kept[i].price > kept[i+1].price)
  endforall;

invariant "kept level equals the live orders at its price"
  forall i : kept_idx_t do
    i < kept_depth -> kept[i].qty = live_qty(kept[i].price) & kept[i].count = live_count(kept[i].price)
  endforall;

invariant "beyond counters equal the live orders outside kept levels"
  beyond_count = outside_count() & beyond_qty = outside_qty();

-- With the old fill rule the appended levels sit below P by design, so the
-- boundary check applies to the moving boundary only.
invariant "kept levels at or better than P, beyond orders worse"
  !FILL_MOVES_BOUNDARY | beyond_count = 0 |
  (boundary != 0 & (kept_depth = 0 | worst_kept() >= boundary) &
   forall k : key_t do
     orders[k].live & kept_index(orders[k].price) = KEPT -> orders[k].price < boundary
   endforall);

invariant "a flagged side is queued or served"
  !flag | queued | rescan != IDLE;

-- REFILL INVARIANTS
invariant "rescan P equals the book P while it tracks"
  !tracking() | scan_p = boundary | beyond_count = 0;

invariant "refill array sorted with unique prices"
  !tracking() |
  forall i : refill_idx_t do
    (i < refill_count -> refill[i].count > 0) &
    (i + 1 < refill_count -> refill[i].price > refill[i+1].price)
  endforall;

invariant "refill array holds no price at or beyond the cutoff and none at P or better"
  !tracking() |
  forall i : refill_idx_t do
    i < refill_count ->
      refill[i].price < scan_p & (cutoff = 0 | refill[i].price > cutoff)
  endforall;

-- Between the cutoff and P, the array holds exactly the live orders of the
-- scanned locations, so no order is counted twice or missed.
invariant "refill array equals the scanned orders between the cutoff and P"
  !FILL_MOVES_BOUNDARY | !tracking() |
  forall p : 1..NUM_PRICES do
    (p < scan_p & (cutoff = 0 | p > cutoff)) ->
      (refill_index(p) < REFILL ->
         refill[refill_index(p)].count = scanned_count(p) &
         refill[refill_index(p)].qty = scanned_qty(p)) &
      (refill_index(p) = REFILL -> scanned_count(p) = 0)
  endforall;

-- PROGRESS
-- Once messages stop, every request is served and the unit goes idle.
liveness "rescan closes and none is left pending"
  !quiet | (rescan = IDLE & !queued & !flag);

-- SCENARIOS THAT MUST BE REACHED
-- Fill race: two fills due, one order at the first price, and then one
-- fill done with the second still due.
cover "fill phase, two refill entries, one order at the first"
  rescan = FILL & fills_left = 2 & refill_count = 2 & refill[0].count = 1;

cover "fill phase, one fill done and one due"
  rescan = FILL & fills_done = 1 & fills_left = 1 & refill_count = 1 & !unseen;

cover "refill array has dropped a price"
  tracking() & cutoff != 0;

cover "rescan with every kept level gone"
  tracking() & kept_depth = 0;

cover "fill in the gap before a report"
  gap_fill;

cover "request served after its side was cleared"
  rescan = PROBE & !flag;
