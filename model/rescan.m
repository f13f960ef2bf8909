-- Rebuild rescan of one bid side: kept levels, beyond counters, boundary P,
-- refill array with its cutoff, the order-table walk and the fills.

-- SIZES
const
  NUM_KEYS : 4;     -- order IDs
  NUM_PRICES : 4;   -- bid prices 1 to 4, higher is better
  MAX_QTY : 2;
  KEPT : 3;         -- stands for 64 kept levels
  TRIGGER : 2;      -- stands for 32 published levels
  REFILL : 2;       -- refill array entries
  NUM_LOCS : 3;     -- CAM, bucket 0, bucket 1, walked in that order

  -- Fill rule. With true, a fill at its book stage moves P to the price it
  -- appends and removes that entry from the array. With false, P stays put
  -- until the rescan closes and fill n takes array entry n.
  FILL_MOVES_BOUNDARY : true;

type
  key_t : 0..NUM_KEYS-1;
  price_t : 0..NUM_PRICES+1;  -- 0 none, NUM_PRICES+1 above every price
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

  rescan_state_t : enum { IDLE, SCAN, FILL };

var
  orders : array [key_t] of order_t;
  kept : array [kept_idx_t] of level_t;
  kept_depth : 0..KEPT;
  beyond_qty : sum_t;
  beyond_count : count_t;

  rescan : rescan_state_t;
  boundary : price_t;              -- P while the rescan is open
  walk_next : 0..NUM_LOCS;         -- locations below it are scanned
  refill : array [refill_idx_t] of level_t;
  refill_count : 0..REFILL;
  cutoff : price_t;                -- 0 none, else this price and worse are forbidden
  fills_left : 0..KEPT;
  fills_done : 0..KEPT;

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

-- Region of a price for a new order. While the rescan is open, P is the
-- boundary. Otherwise the book rules of the interface specification apply.
function goes_to_kept(p : price_t) : boolean;
begin
  if rescan != IDLE then return p >= boundary; endif;
  if kept_index(p) < KEPT then return true; endif;
  if kept_depth > 0 & p > worst_kept() then return true; endif;
  return kept_depth < KEPT & beyond_count = 0;
end;

-- Region of a price for a change to a resting order.
function held_in_kept(p : price_t) : boolean;
begin
  if rescan != IDLE then return p >= boundary; endif;
  return kept_index(p) < KEPT;
end;

procedure abort_rescan();
begin
  rescan := IDLE;
  boundary := 0;
  walk_next := 0;
  refill_count := 0;
  cutoff := 0;
  fills_left := 0;
  fills_done := 0;
  for i : refill_idx_t do undefine refill[i]; endfor;
end;

-- REFILL ARRAY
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

-- BOOK STAGE
procedure level_insert(p : price_t; q : qty_t);
var pos : 0..KEPT;
var i : 0..KEPT;
begin
  pos := 0;
  while pos < kept_depth & kept[pos].price > p do pos := pos + 1; endwhile;

  -- push-out of the worst level of a full side
  if kept_depth = KEPT then
    if pos = KEPT then
      error "insert below a full side should have gone beyond";
    endif;
    beyond_qty := beyond_qty + kept[KEPT-1].qty;
    beyond_count := beyond_count + kept[KEPT-1].count;
    kept_depth := KEPT - 1;
    if rescan != IDLE then abort_rescan(); endif;
  endif;

  i := kept_depth;
  while i > pos do kept[i] := kept[i-1]; i := i - 1; endwhile;
  kept[pos].price := p;
  kept[pos].qty := q;
  kept[pos].count := 1;
  kept_depth := kept_depth + 1;

  -- A full side has nothing left to fill. Closing here also keeps an order
  -- at P from landing below a full side whose P level has gone.
  if rescan != IDLE & kept_depth = KEPT then abort_rescan(); endif;
end;

procedure level_delete(i : kept_idx_t);
var j : 0..KEPT;
begin
  j := i;
  while j + 1 < kept_depth do kept[j] := kept[j+1]; j := j + 1; endwhile;
  kept_depth := kept_depth - 1;
  undefine kept[kept_depth];
end;

procedure book_add(k : key_t; p : price_t; q : qty_t);
var i : 0..KEPT;
begin
  if goes_to_kept(p) then
    i := kept_index(p);
    if i < KEPT then
      kept[i].qty := kept[i].qty + q;
      kept[i].count := kept[i].count + 1;
    else
      level_insert(p, q);
    endif;
  else
    beyond_qty := beyond_qty + q;
    beyond_count := beyond_count + 1;
    if rescan != IDLE & scanned(k) then refill_add(p, q); endif;
  endif;
end;

-- Take quantity q and count c (0 or 1) off the order's place.
procedure book_sub(k : key_t; p : price_t; q : qty_t; c : 0..1);
var i : 0..KEPT;
begin
  if held_in_kept(p) then
    i := kept_index(p);
    assert i < KEPT "kept-region order has no kept level";
    assert kept[i].qty >= q & kept[i].count >= c "kept level underflow";
    kept[i].qty := kept[i].qty - q;
    kept[i].count := kept[i].count - c;
    if kept[i].count = 0 then level_delete(i); endif;
  else
    assert beyond_qty >= q & beyond_count >= c "beyond counter underflow";
    beyond_qty := beyond_qty - q;
    beyond_count := beyond_count - c;
    if rescan != IDLE & scanned(k) then refill_sub(p, q, c); endif;
  endif;
end;

-- A same-price quantity change keeps the order's place.
procedure book_requantify(k : key_t; p : price_t; old_q : qty_t; new_q : qty_t);
var i : 0..KEPT;
var r : 0..REFILL;
begin
  if held_in_kept(p) then
    i := kept_index(p);
    assert i < KEPT "kept-region order has no kept level";
    kept[i].qty := kept[i].qty - old_q + new_q;
  else
    beyond_qty := beyond_qty - old_q + new_q;
    if rescan != IDLE & scanned(k) & !(cutoff != 0 & p <= cutoff) then
      r := refill_index(p);
      assert r < REFILL "refill array lost a collected order";
      refill[r].qty := refill[r].qty - old_q + new_q;
    endif;
  endif;
end;

procedure purge_side();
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
  abort_rescan();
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
  rescan := IDLE;
  boundary := 0;
  walk_next := 0;
  refill_count := 0;
  cutoff := 0;
  fills_left := 0;
  fills_done := 0;
end;

-- MESSAGES
-- Each message acts at its book stage in one step. The order table, the
-- kept levels, the beyond counters and the refill array change together.
ruleset k : key_t; p : 1..NUM_PRICES; q : 1..MAX_QTY do
  rule "ADD"
    !orders[k].live
  ==>
  begin
    orders[k].live := true;
    orders[k].price := p;
    orders[k].qty := q;
    book_add(k, p, q);
  end;

  rule "MODIFY"
    orders[k].live & (orders[k].price != p | orders[k].qty != q)
  ==>
  var old_p : price_t;
  var old_q : qty_t;
  begin
    old_p := orders[k].price;
    old_q := orders[k].qty;
    if old_p = p then
      orders[k].qty := q;
      book_requantify(k, p, old_q, q);
    else
      book_sub(k, old_p, old_q, 1);
      orders[k].price := p;
      orders[k].qty := q;
      book_add(k, p, q);
    endif;
  end;
end;

-- CANCEL and SNAP_BEGIN act on the side exactly as EXECUTE and CLEAR do,
-- so each pair shares one rule.
ruleset k : key_t; d : 1..MAX_QTY do
  rule "EXECUTE or CANCEL"
    orders[k].live & d <= orders[k].qty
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
  end;
end;

ruleset k : key_t do
  rule "DELETE"
    orders[k].live
  ==>
  begin
    book_sub(k, orders[k].price, orders[k].qty, 1);
    orders[k].live := false;
    undefine orders[k].price;
    undefine orders[k].qty;
  end;
end;

rule "CLEAR or SNAP_BEGIN"
  true
==>
begin
  purge_side();
end;

-- RESCAN
rule "open rescan"
  rescan = IDLE & kept_depth < TRIGGER & beyond_count > 0
==>
begin
  rescan := SCAN;
  if kept_depth = 0 then
    boundary := NUM_PRICES + 1;
  else
    boundary := worst_kept();
  endif;
  walk_next := 0;
  refill_count := 0;
  cutoff := 0;
end;

rule "walk visit"
  rescan = SCAN & walk_next < NUM_LOCS
==>
begin
  for k : key_t do
    if orders[k].live & location(k) = walk_next & orders[k].price < boundary then
      refill_add(orders[k].price, orders[k].qty);
    endif;
  endfor;
  walk_next := walk_next + 1;

  -- end of the lap
  if walk_next = NUM_LOCS then
    fills_left := KEPT - kept_depth;
    if refill_count < fills_left then fills_left := refill_count; endif;
    fills_done := 0;
    if fills_left = 0 then
      abort_rescan();
    else
      rescan := FILL;
    endif;
  endif;
end;

rule "fill"
  rescan = FILL & fills_left > 0
==>
var i : kept_idx_t;
begin
  if FILL_MOVES_BOUNDARY then
    if refill_count > 0 & kept_depth < KEPT then
      assert refill[0].price < worst_kept() | kept_depth = 0 "fill not below the kept levels";
      i := kept_depth;
      kept[i] := refill[0];
      kept_depth := kept_depth + 1;
      beyond_qty := beyond_qty - refill[0].qty;
      beyond_count := beyond_count - refill[0].count;
      boundary := refill[0].price;
      refill_remove_entry(0);
    endif;
  else
    if fills_done < refill_count & kept_depth < KEPT then
      i := kept_depth;
      kept[i] := refill[fills_done];
      kept_depth := kept_depth + 1;
      assert beyond_qty >= refill[fills_done].qty & beyond_count >= refill[fills_done].count
        "beyond counter underflow";
      beyond_qty := beyond_qty - refill[fills_done].qty;
      beyond_count := beyond_count - refill[fills_done].count;
    endif;
    fills_done := fills_done + 1;
  endif;

  fills_left := fills_left - 1;
  if fills_left = 0 | kept_depth = KEPT then abort_rescan(); endif;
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

invariant "every beyond order is worse than every kept level"
  forall k : key_t do
    orders[k].live & kept_index(orders[k].price) = KEPT & kept_depth > 0 -> orders[k].price < worst_kept()
  endforall;

-- With the old fill rule the appended levels sit below P by design, so this
-- boundary check applies to the moving boundary only.
invariant "kept levels at or better than P, beyond orders worse"
  !FILL_MOVES_BOUNDARY | rescan = IDLE |
  ((kept_depth = 0 | worst_kept() >= boundary) &
   forall k : key_t do
     orders[k].live & kept_index(orders[k].price) = KEPT -> orders[k].price < boundary
   endforall);

-- REFILL INVARIANTS
invariant "refill array sorted with unique prices"
  rescan = IDLE |
  forall i : refill_idx_t do
    (i < refill_count -> refill[i].count > 0) &
    (i + 1 < refill_count -> refill[i].price > refill[i+1].price)
  endforall;

invariant "refill array holds no price at or beyond the cutoff and none at P or better"
  rescan = IDLE |
  forall i : refill_idx_t do
    i < refill_count ->
      refill[i].price < boundary & (cutoff = 0 | refill[i].price > cutoff)
  endforall;

-- Between the cutoff and P, the array holds exactly the live orders of the
-- scanned locations, so no order is counted twice or missed.
invariant "refill array equals the scanned orders between the cutoff and P"
  !FILL_MOVES_BOUNDARY | rescan = IDLE |
  forall p : 1..NUM_PRICES do
    (p < boundary & (cutoff = 0 | p > cutoff)) ->
      (refill_index(p) < REFILL ->
         refill[refill_index(p)].count = scanned_count(p) &
         refill[refill_index(p)].qty = scanned_qty(p)) &
      (refill_index(p) = REFILL -> scanned_count(p) = 0)
  endforall;

-- PROGRESS
liveness "rescan closes and none is left pending"
  rescan = IDLE & !(kept_depth < TRIGGER & beyond_count > 0);

-- SCENARIOS THAT MUST BE REACHED
-- Fill race: kept level 70 is P, the array holds 60 (one order) and 59.
cover "fill phase, P above two refill entries, one order at the first"
  rescan = FILL & fills_left = 2 & kept_depth = 1 & refill_count = 2 &
  refill[0].count = 1 & boundary = kept[0].price;

cover "refill array has dropped a price"
  rescan != IDLE & cutoff != 0;

cover "rescan with every kept level gone"
  rescan != IDLE & kept_depth = 0 & boundary <= NUM_PRICES;
