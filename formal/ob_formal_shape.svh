// Row shape, totals and price order shared by the proof wrappers.

// A row is in shape when its valid levels (count above zero) are packed from
// level 0, strictly sorted best first and every empty level is all zero.
function automatic logic row_in_shape(input logic [`OB_ROW_W-1:0] row, input logic side);
  logic ok;
  logic [`OB_LVL_W-1:0] a;
  logic [`OB_LVL_W-1:0] b;
  ok = 1'b1;
  for (int i = 0; i < `OB_LEVELS; i++) begin
    a = row[i*`OB_LVL_W+:`OB_LVL_W];
    if (a[`OB_LVL_COUNT] == '0 && a != '0) ok = 1'b0;
    if (i + 1 < `OB_LEVELS) begin
      b = row[(i+1)*`OB_LVL_W+:`OB_LVL_W];
      if (a[`OB_LVL_COUNT] == '0 && b[`OB_LVL_COUNT] != '0) ok = 1'b0;
      if (a[`OB_LVL_COUNT] != '0 && b[`OB_LVL_COUNT] != '0 &&
          (side ? (a[`OB_LVL_PRICE] >= b[`OB_LVL_PRICE]) : (a[`OB_LVL_PRICE] <= b[`OB_LVL_PRICE])))
        ok = 1'b0;
    end
  end
  return ok;
endfunction

function automatic logic [`OB_LEVEL_W:0] row_levels(input logic [`OB_ROW_W-1:0] row);
  logic [`OB_LEVEL_W:0] n;
  n = '0;
  for (int i = 0; i < `OB_LEVELS; i++) begin
    if (row[i*`OB_LVL_W+64+:16] != '0) n = n + 1'b1;
  end
  return n;
endfunction

// The last level is taken
function automatic logic row_full(input logic [`OB_ROW_W-1:0] row);
  return row[(`OB_LEVELS-1)*`OB_LVL_W+64+:16] != 16'd0;
endfunction

// Strictly worse than every valid level of the row
function automatic logic behind_row(input logic [`OB_ROW_W-1:0] row, input logic side,
                                    input logic [31:0] price);
  logic ok;
  logic [`OB_LVL_W-1:0] a;
  ok = 1'b1;
  for (int i = 0; i < `OB_LEVELS; i++) begin
    a = row[i*`OB_LVL_W+:`OB_LVL_W];
    if (a[`OB_LVL_COUNT] != '0 &&
        (side ? (price <= a[`OB_LVL_PRICE]) : (price >= a[`OB_LVL_PRICE])))
      ok = 1'b0;
  end
  return ok;
endfunction

// Orders and quantity of one side, kept levels and beyond counters
function automatic logic [31:0] side_orders(input logic [`OB_ROW_W-1:0] row,
                                            input logic [`OB_SIDE_W-1:0] state);
  logic [31:0] sum;
  sum = 32'(state[`OB_SIDE_BCNT]);
  for (int i = 0; i < `OB_LEVELS; i++) sum = sum + 32'(row[i*`OB_LVL_W+64+:16]);
  return sum;
endfunction

function automatic logic [63:0] side_qty(input logic [`OB_ROW_W-1:0] row,
                                         input logic [`OB_SIDE_W-1:0] state);
  logic [63:0] sum;
  sum = 64'(state[`OB_SIDE_BQTY]);
  for (int i = 0; i < `OB_LEVELS; i++) sum = sum + 64'(row[i*`OB_LVL_W+32+:32]);
  return sum;
endfunction

// A sub that removes the last order of a kept level takes its whole quantity,
// as it does when the level agrees with the order table.
function automatic logic last_order_whole(input logic [`OB_ROW_W-1:0] row,
                                          input logic [31:0] price, input logic [31:0] qty);
  logic ok;
  logic [`OB_LVL_W-1:0] a;
  ok = 1'b1;
  for (int i = 0; i < `OB_LEVELS; i++) begin
    a = row[i*`OB_LVL_W+:`OB_LVL_W];
    if (a[`OB_LVL_COUNT] == 16'd1 && a[`OB_LVL_PRICE] == price && a[`OB_LVL_QTY] != qty)
      ok = 1'b0;
  end
  return ok;
endfunction

// Every price of the row below 2^n, empty levels included
function automatic logic row_prices_below(input logic [`OB_ROW_W-1:0] row, input int n);
  logic ok;
  ok = 1'b1;
  for (int i = 0; i < `OB_LEVELS; i++) begin
    if ((row[i*`OB_LVL_W+:32] >> n) != 32'd0) ok = 1'b0;
  end
  return ok;
endfunction

// Every count of the row below 2^c and every quantity below 2^q
function automatic logic row_values_below(input logic [`OB_ROW_W-1:0] row, input int c,
                                          input int q);
  logic ok;
  ok = 1'b1;
  for (int i = 0; i < `OB_LEVELS; i++) begin
    if ((row[i*`OB_LVL_W+64+:16] >> c) != 16'd0) ok = 1'b0;
    if ((row[i*`OB_LVL_W+32+:32] >> q) != 32'd0) ok = 1'b0;
  end
  return ok;
endfunction

// Count and quantity of the valid level at a price, zero where there is none
function automatic logic [47:0] level_at(input logic [`OB_ROW_W-1:0] row, input logic [31:0] price);
  logic [47:0] found;
  logic [`OB_LVL_W-1:0] a;
  found = '0;
  for (int i = 0; i < `OB_LEVELS; i++) begin
    a = row[i*`OB_LVL_W+:`OB_LVL_W];
    if (a[`OB_LVL_COUNT] != '0 && a[`OB_LVL_PRICE] == price)
      found = {a[`OB_LVL_COUNT], a[`OB_LVL_QTY]};
  end
  return found;
endfunction

// A valid level sits at the price
function automatic logic kept_at(input logic [`OB_ROW_W-1:0] row, input logic [31:0] price);
  logic hit;
  logic [`OB_LVL_W-1:0] a;
  hit = 1'b0;
  for (int i = 0; i < `OB_LEVELS; i++) begin
    a = row[i*`OB_LVL_W+:`OB_LVL_W];
    if (a[`OB_LVL_COUNT] != '0 && a[`OB_LVL_PRICE] == price) hit = 1'b1;
  end
  return hit;
endfunction
