// Refill array rules: sorted unique keys, cutoff, counts and quantity conservation.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_refill_chk (
    input logic                 clk,
    input logic                 book_rst,
    input logic                 clear,
    input logic                 pop,
    input logic [`OB_LEVELS-1:0] valid_reg,
    input logic [         31:0] key_reg [0:`OB_LEVELS-1],
    input logic [`OB_BQTY_W-1:0] qty_reg [0:`OB_LEVELS-1],
    input logic [`OB_BCNT_W-1:0] cnt_reg [0:`OB_LEVELS-1],
    input logic [ `OB_LEVEL_W:0] count_reg,
    input logic                 cut_valid_reg,
    input logic [         31:0] cut_key_reg,
    input logic                 sub_hit,
    input logic                 add_hit,
    input logic                 same_key,
    input logic                 insert,
    input logic                 drop,
    input logic                 add_worst,
    input logic                 sub_short,
    input logic [`OB_BQTY_W-1:0] sub_old_qty,
    input logic [`OB_BCNT_W-1:0] sub_old_cnt,
    input logic                 sub_valid,
    input logic [         31:0] sub_key,
    input logic [         31:0] sub_qty,
    input logic                 sub_cnt,
    input logic                 add_valid,
    input logic [         31:0] add_key,
    input logic [         31:0] add_qty,
    input logic                 add_cnt,
    input logic                 head_valid,
    input logic [         31:0] head_qty,
    input logic [         15:0] head_cnt,
    input logic                 head_over,
    input logic                 fault
);

  localparam int N = `OB_LEVELS;

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire checks_off = book_rst || !reset_seen;

  // SHAPE
  logic sorted;
  logic above_cut;
  logic counted;
  int valid_n;

  always_comb begin
    sorted = 1'b1;
    above_cut = 1'b1;
    counted = 1'b1;
    valid_n = 0;
    for (int k = 0; k < N; k++) begin
      if (valid_reg[k]) valid_n++;
      if (valid_reg[k] && cnt_reg[k] == '0) counted = 1'b0;
      if (valid_reg[k] && cut_valid_reg && key_reg[k] <= cut_key_reg) above_cut = 1'b0;
      if (k + 1 < N && valid_reg[k+1] && !(valid_reg[k] && key_reg[k] > key_reg[k+1]))
        sorted = 1'b0;
    end
  end

  a_sorted_unique :
  assert property (@(posedge clk) disable iff (checks_off) sorted)
  else $error("ob_refill_chk a_sorted_unique: refill array out of order or with a repeated price");

  a_above_cutoff :
  assert property (@(posedge clk) disable iff (checks_off) above_cut)
  else $error("ob_refill_chk a_above_cutoff: refill array holds a price at or beyond the cutoff");

  wire [31:0] worst_key = key_reg[N-1];

  // A new cutoff is the key that left a full array, the new key or the
  // worst entry (twin of p_refill_cut).
  a_cut_full :
  assert property (@(posedge clk) disable iff (checks_off || $past(book_rst || clear))
      cut_valid_reg && !($past(cut_valid_reg) && cut_key_reg == $past(cut_key_reg)) |->
      $past(valid_reg[N-1]) &&
      (cut_key_reg == $past(add_key) || cut_key_reg == $past(worst_key)))
  else $error("ob_refill_chk a_cut_full: cutoff moved to %0h without a full array", cut_key_reg);

  a_count :
  assert property (@(posedge clk) disable iff (checks_off) count_reg == ($bits(count_reg))'(valid_n))
  else $error("ob_refill_chk a_count: entry count differs from the valid entries");

  a_no_empty_entry :
  assert property (@(posedge clk) disable iff (checks_off) counted)
  else $error("ob_refill_chk a_no_empty_entry: refill entry with no order");

  a_no_fault :
  assert property (@(posedge clk) disable iff (checks_off) !fault)
  else $error("ob_refill_chk a_no_fault: a change found no entry or took more than it held");

  // KEY MODEL
  // Every key above the cutoff holds exactly the updates made at it since
  // it entered, and a fill takes the head only (twin of p_refill_key).
  longint model_qty[logic [31:0]];
  longint model_cnt[logic [31:0]];
  logic model_ok;

  function automatic bit model_matches();
    int found = 0;
    for (int k = 0; k < N; k++) begin
      if (!valid_reg[k]) continue;
      if (!model_qty.exists(key_reg[k])) return 0;
      if (longint'(qty_reg[k]) != model_qty[key_reg[k]] ||
          longint'(cnt_reg[k]) != model_cnt[key_reg[k]])
        return 0;
      found++;
    end
    foreach (model_qty[key]) if (!(cut_valid_reg && key <= cut_key_reg)) found--;
    return found == 0;
  endfunction

  always_ff @(posedge clk) begin
    if (book_rst || clear) begin
      model_qty.delete();
      model_cnt.delete();
      model_ok <= 1'b1;
    end else begin
      model_ok <= model_matches();
      if (pop) begin
        if (valid_reg[0]) begin
          model_qty.delete(key_reg[0]);
          model_cnt.delete(key_reg[0]);
        end
      end else if (!fault) begin
        if (sub_valid && !(cut_valid_reg && sub_key <= cut_key_reg) &&
            model_qty.exists(sub_key)) begin
          model_qty[sub_key] -= longint'(sub_qty);
          model_cnt[sub_key] -= longint'(sub_cnt);
        end
        if (add_valid && !(cut_valid_reg && add_key <= cut_key_reg)) begin
          if (!model_qty.exists(add_key)) begin
            model_qty[add_key] = 0;
            model_cnt[add_key] = 0;
          end
          model_qty[add_key] += longint'(add_qty);
          model_cnt[add_key] += longint'(add_cnt);
        end
        if (sub_valid && model_cnt.exists(sub_key) && model_cnt[sub_key] == 0) begin
          model_qty.delete(sub_key);
          model_cnt.delete(sub_key);
        end
      end
    end
  end

  a_key_model :
  assert property (@(posedge clk) disable iff (checks_off || $past(checks_off)) model_ok)
  else $error("ob_refill_chk a_key_model: an entry differs from the updates made at its key");

  // HEAD PIN
  // An entry keeps the true total, and only the head seen by the fill is
  // pinned at the level fields.
  wire head_qty_over = qty_reg[0] > `OB_BQTY_W'(32'hFFFF_FFFF);
  wire head_cnt_over = cnt_reg[0] > `OB_BCNT_W'(16'hFFFF);

  a_head_pinned :
  assert property (@(posedge clk) disable iff (checks_off) head_valid |->
      head_over == (head_qty_over || head_cnt_over) &&
      head_qty == (head_qty_over ? 32'hFFFF_FFFF : qty_reg[0][31:0]) &&
      head_cnt == (head_cnt_over ? 16'hFFFF : cnt_reg[0][15:0]))
  else $error("ob_refill_chk a_head_pinned: head %0d orders, %0d qty shown as %0d, %0d, over %0b",
              cnt_reg[0], qty_reg[0], head_cnt, head_qty, head_over);

  // A sub on an entry whose total passes a level field
  c_sub_past_limit :
  cover property (@(posedge clk) disable iff (checks_off) sub_hit &&
      (sub_old_qty > `OB_BQTY_W'(32'hFFFF_FFFF) || sub_old_cnt > `OB_BCNT_W'(16'hFFFF)));

  // QUANTITY CONSERVATION
  // The array's total moves by exactly the quantity the update units and
  // the fill took or gave, less the worst entry when a full array drops it.
  // A sub on that entry has already been taken from what leaves, so it is
  // not counted twice.
  longint total;
  longint delta;
  wire sub_on_worst = sub_hit && valid_reg[N-1] && (sub_key == worst_key);

  always_comb begin
    total = 0;
    for (int k = 0; k < N; k++) if (valid_reg[k]) total += longint'(qty_reg[k]);
    delta = 0;
    if (pop) begin
      delta = valid_reg[0] ? -longint'(qty_reg[0]) : 0;
    end else begin
      if (sub_hit && !sub_short) delta -= longint'(sub_qty);
      if (add_hit || same_key && sub_hit || insert) delta += longint'(add_qty);
      if (drop && !add_worst) begin
        delta -= longint'(qty_reg[N-1]);
        if (sub_on_worst && !sub_short) delta += longint'(sub_qty);
      end
    end
  end

  logic [63:0] expect_total;
  logic expect_valid;

  always_ff @(posedge clk) begin
    if (book_rst || clear) begin
      expect_valid <= 1'b0;
    end else begin
      // A sub pinned at zero changes the total by other than its quantity.
      expect_valid <= !fault && !(sub_hit && sub_short);
      expect_total <= 64'(total + delta);
    end
  end

  a_conserved :
  assert property (@(posedge clk) disable iff (checks_off || clear) expect_valid |->
      64'(total) == expect_total)
  else $error("ob_refill_chk a_conserved: refill array total %0d, expected %0d", total, expect_total);

endmodule
