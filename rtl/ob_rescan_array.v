// Sorted refill array of the rescan with its cutoff.
`include "ob_defs.vh"

module ob_rescan_array (
    input  wire                 clk,
    input  wire                 book_rst,
    input  wire                 clear,
    input  wire                 pop,
    input  wire                 sub_valid,
    input  wire [         31:0] sub_key,
    input  wire [         31:0] sub_qty,
    input  wire                 sub_cnt,
    input  wire                 add_valid,
    input  wire [         31:0] add_key,
    input  wire [         31:0] add_qty,
    input  wire                 add_cnt,
    output wire                 head_valid,
    output wire [         31:0] head_key,
    output wire [         31:0] head_qty,
    output wire [         15:0] head_cnt,
    output wire                 head_over,
    output wire [`OB_LEVEL_W:0] count,
    output wire                 sub_empties,
    output wire                 cutoff_valid,
    output wire [         31:0] cutoff_key,
    output wire                 fault
);

  // SIZES
  localparam integer N = `OB_LEVELS;
  localparam integer COUNT_W = `OB_LEVEL_W + 1;
  localparam integer QTY_W = `OB_BQTY_W;
  localparam integer CNT_W = `OB_BCNT_W;
  localparam [31:0] QTY_MAX = 32'hFFFF_FFFF;
  localparam [15:0] CNT_MAX = 16'hFFFF;

  // STATE
  reg [N-1:0] valid_reg;  // thermometer from entry 0
  reg [31:0] key_reg[0:N-1];
  reg [QTY_W-1:0] qty_reg[0:N-1];  // beyond counter widths
  reg [CNT_W-1:0] cnt_reg[0:N-1];
  reg [COUNT_W-1:0] count_reg;
  reg cut_valid_reg;
  reg [31:0] cut_key_reg;

  integer entry;

  // WINDOW
  // A key at or below the cutoff is outside the array for good. The pop of a
  // fill is left out of the update valids and only picks the shifted array at
  // the registers, because it comes late from the report bus.
  wire sub_live = sub_valid && !(cut_valid_reg && (sub_key <= cut_key_reg));
  wire add_live = add_valid && !(cut_valid_reg && (add_key <= cut_key_reg));
  wire same_key = sub_live && add_live && (sub_key == add_key);

  // COMPARE
  reg [N-1:0] sub_match;
  reg [N-1:0] add_match;
  reg [N-1:0] add_better;  // entries ahead of the add key

  always @* begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      sub_match[entry]  = sub_live && valid_reg[entry] && (key_reg[entry] == sub_key);
      add_match[entry]  = add_live && valid_reg[entry] && (key_reg[entry] == add_key);
      add_better[entry] = valid_reg[entry] && (key_reg[entry] > add_key);
    end
  end

  wire sub_hit = |sub_match;
  wire add_hit = |add_match;

  // UPDATE UNITS
  // Each unit reads its matched entry, changes it and writes it back. A sub
  // and an add at one key meet on one entry, and the add unit then applies
  // their net change in a single adder, so only one carry chain lies between
  // the compares and the shift.
  reg [QTY_W-1:0] sub_old_qty;
  reg [CNT_W-1:0] sub_old_cnt;
  reg [QTY_W-1:0] add_old_qty;
  reg [CNT_W-1:0] add_old_cnt;

  always @* begin
    sub_old_qty = {QTY_W{1'b0}};
    sub_old_cnt = {CNT_W{1'b0}};
    add_old_qty = {QTY_W{1'b0}};
    add_old_cnt = {CNT_W{1'b0}};
    for (entry = 0; entry < N; entry = entry + 1) begin
      sub_old_qty = sub_old_qty | (qty_reg[entry] & {QTY_W{sub_match[entry]}});
      sub_old_cnt = sub_old_cnt | (cnt_reg[entry] & {CNT_W{sub_match[entry]}});
      add_old_qty = add_old_qty | (qty_reg[entry] & {QTY_W{add_match[entry]}});
      add_old_cnt = add_old_cnt | (cnt_reg[entry] & {CNT_W{add_match[entry]}});
    end
  end

  wire [QTY_W-1:0] sub_wide_qty = {{(QTY_W - 32) {1'b0}}, sub_qty};
  wire [QTY_W-1:0] add_wide_qty = {{(QTY_W - 32) {1'b0}}, add_qty};

  // sub unit, pinned at zero
  wire sub_qty_under = sub_old_qty < sub_wide_qty;
  wire sub_cnt_under = (sub_old_cnt == {CNT_W{1'b0}}) && sub_cnt;
  wire sub_cnt_spent = sub_old_cnt <= {{(CNT_W - 1) {1'b0}}, sub_cnt};  // no order left
  wire sub_short = sub_qty_under || sub_cnt_under;
  wire [QTY_W-1:0] sub_new_qty = sub_qty_under ? {QTY_W{1'b0}} : sub_old_qty - sub_wide_qty;
  wire [CNT_W-1:0] sub_new_cnt = sub_cnt_under ? {CNT_W{1'b0}} :
      sub_old_cnt - {{(CNT_W - 1) {1'b0}}, sub_cnt};

  // add unit
  // The entries are as wide as the beyond counters, which hold every order
  // the table can, so an add never wraps. The step is the signed net change
  // of the add and a sub at the same key, formed from the inputs ahead of the
  // compares, and only the one adder widens.
  wire [32:0] add_step_qty = same_key ? {1'b0, add_qty} - {1'b0, sub_qty} : {1'b0, add_qty};
  wire [1:0] add_step_cnt = same_key ? {1'b0, add_cnt} - {1'b0, sub_cnt} : {1'b0, add_cnt};
  wire [QTY_W-1:0] add_sum_qty = add_old_qty + {{(QTY_W - 33) {add_step_qty[32]}}, add_step_qty};
  wire [CNT_W-1:0] add_sum_cnt = add_old_cnt + {{(CNT_W - 2) {add_step_cnt[1]}}, add_step_cnt};
  wire add_floor_qty = same_key && sub_qty_under;  // the sub alone would pin at zero
  wire add_floor_cnt = same_key && sub_cnt_under;
  wire [QTY_W-1:0] add_new_qty = add_floor_qty ? add_wide_qty : add_sum_qty;
  wire [CNT_W-1:0] add_new_cnt = add_floor_cnt ? {{(CNT_W - 1) {1'b0}}, add_cnt} : add_sum_cnt;

  // REMOVE AND INSERT
  wire same_remove = same_key && sub_hit && !add_cnt && sub_cnt_spent;
  wire sub_remove = sub_hit && !same_key && sub_cnt_spent;
  wire remove = sub_remove || same_remove;
  wire [N-1:0] remove_match = same_key ? add_match : sub_match;

  wire full = valid_reg[N-1];
  wire add_new = add_live && !add_hit && !same_key && add_cnt;
  wire add_worst = &add_better;  // worse than every entry
  wire room = !full || sub_remove;
  wire insert = add_new && (room || !add_worst);
  wire drop = add_new && !room;  // the worst entry or the new key leaves

  // Nothing is left in the array once the sub has acted.
  assign sub_empties = (count_reg == {COUNT_W{1'b0}}) ||
      (sub_remove && (count_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1}));

  // CELL SELECTS
  // Entry d is removed and the new key goes before entry i, both counted in
  // the array as it stands. The marks from d onward are a prefix OR formed
  // in doubling steps, because a ripple over 64 entries put about thirty
  // gates between the compares and the shift selects.
  reg     [N-1:0] at_or_past_d;
  reg     [N-1:0] at_i;
  reg             remove_ahead;  // the removed entry is ahead of the insert point
  integer         span;
  always @* begin
    at_or_past_d = remove_match;
    for (span = 1; span < N; span = span * 2) begin
      at_or_past_d = at_or_past_d | (at_or_past_d << span);
    end
    at_i[0] = !add_better[0];
    for (entry = 1; entry < N; entry = entry + 1) begin
      at_i[entry] = add_better[entry-1] && !add_better[entry];
    end
    remove_ahead = |(remove_match & add_better);
  end

  // UPDATED ENTRIES
  reg [31:0] upd_key[0:N];
  reg [QTY_W-1:0] upd_qty[0:N];
  reg [CNT_W-1:0] upd_cnt[0:N];
  reg [N:0] upd_valid;

  always @* begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      upd_key[entry]   = key_reg[entry];
      upd_qty[entry]   = qty_reg[entry];
      upd_cnt[entry]   = cnt_reg[entry];
      upd_valid[entry] = valid_reg[entry];
      if (sub_match[entry] && !same_key) begin
        upd_qty[entry] = sub_new_qty;
        upd_cnt[entry] = sub_new_cnt;
      end
      if (add_match[entry]) begin
        upd_qty[entry] = add_new_qty;
        upd_cnt[entry] = add_new_cnt;
      end
    end
    upd_key[N]   = 32'd0;
    upd_qty[N]   = {QTY_W{1'b0}};
    upd_cnt[N]   = {CNT_W{1'b0}};
    upd_valid[N] = 1'b0;
  end

  // SHIFT
  reg [31:0] next_key[0:N-1];
  reg [QTY_W-1:0] next_qty[0:N-1];
  reg [CNT_W-1:0] next_cnt[0:N-1];
  reg [N-1:0] next_valid;
  reg take_new;
  reg take_up;
  reg take_down;

  always @* begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      take_new  = 1'b0;
      take_up   = 1'b0;
      take_down = 1'b0;
      if (insert && remove) begin
        if (remove_ahead) begin
          take_up  = at_or_past_d[entry] && ((entry + 1 < N) ? add_better[(entry+1)%N] : 1'b0);
          take_new = (entry + 1 < N) ? at_i[(entry+1)%N] : add_better[N-1];
        end else begin
          take_new = at_i[entry];
          take_down = !add_better[entry] && !at_i[entry] &&
              !((entry > 0) ? at_or_past_d[(entry+N-1)%N] : 1'b0);
        end
      end else if (insert) begin
        take_new  = at_i[entry];
        take_down = !add_better[entry] && !at_i[entry];
      end else if (remove) begin
        take_up = at_or_past_d[entry];
      end
      if (take_new) begin
        next_key[entry]   = add_key;
        next_qty[entry]   = add_wide_qty;
        next_cnt[entry]   = {{(CNT_W - 1) {1'b0}}, add_cnt};
        next_valid[entry] = 1'b1;
      end else if (take_up) begin
        next_key[entry]   = upd_key[entry+1];
        next_qty[entry]   = upd_qty[entry+1];
        next_cnt[entry]   = upd_cnt[entry+1];
        next_valid[entry] = upd_valid[entry+1];
      end else if (take_down) begin
        next_key[entry]   = upd_key[(entry+N-1)%N];
        next_qty[entry]   = upd_qty[(entry+N-1)%N];
        next_cnt[entry]   = upd_cnt[(entry+N-1)%N];
        next_valid[entry] = upd_valid[(entry+N-1)%N];
      end else begin
        next_key[entry]   = upd_key[entry];
        next_qty[entry]   = upd_qty[entry];
        next_cnt[entry]   = upd_cnt[entry];
        next_valid[entry] = upd_valid[entry];
      end
    end
  end

  // POP
  // A fill takes the head and every entry moves up by one.
  reg [31:0] pop_key[0:N-1];
  reg [QTY_W-1:0] pop_qty[0:N-1];
  reg [CNT_W-1:0] pop_cnt[0:N-1];
  reg [N-1:0] pop_valid;

  always @* begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      if (entry + 1 < N) begin
        pop_key[entry]   = key_reg[(entry+1)%N];
        pop_qty[entry]   = qty_reg[(entry+1)%N];
        pop_cnt[entry]   = cnt_reg[(entry+1)%N];
        pop_valid[entry] = valid_reg[(entry+1)%N];
      end else begin
        pop_key[entry]   = 32'd0;
        pop_qty[entry]   = {QTY_W{1'b0}};
        pop_cnt[entry]   = {CNT_W{1'b0}};
        pop_valid[entry] = 1'b0;
      end
    end
  end

  // COUNT AND CUTOFF
  wire [COUNT_W-1:0] count_update = count_reg - {{(COUNT_W - 1) {1'b0}}, remove} +
      {{(COUNT_W - 1) {1'b0}}, insert && room};
  wire [COUNT_W-1:0] count_pop = count_reg - {{(COUNT_W - 1) {1'b0}}, valid_reg[0]};
  wire [COUNT_W-1:0] count_next = pop ? count_pop : count_update;

  always @(posedge clk) begin
    if (book_rst || clear) begin
      valid_reg     <= {N{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
      cut_valid_reg <= 1'b0;
      cut_key_reg   <= 32'd0;
    end else begin
      valid_reg <= pop ? pop_valid : next_valid;
      count_reg <= count_next;
      if (drop && !pop) begin
        cut_valid_reg <= 1'b1;
        cut_key_reg   <= add_worst ? add_key : key_reg[N-1];
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      key_reg[entry] <= pop ? pop_key[entry] : next_key[entry];
      qty_reg[entry] <= pop ? pop_qty[entry] : next_qty[entry];
      cnt_reg[entry] <= pop ? pop_cnt[entry] : next_cnt[entry];
    end
  end

  // OUTPUTS
  // A head whose total passes a level field is appended pinned at the limit,
  // and its fill faults the side with LEVEL_OVER.
  wire head_qty_over = |qty_reg[0][QTY_W-1:32];
  wire head_cnt_over = |cnt_reg[0][CNT_W-1:16];

  assign head_valid = valid_reg[0];
  assign head_key = key_reg[0];
  assign head_qty = head_qty_over ? QTY_MAX : qty_reg[0][31:0];
  assign head_cnt = head_cnt_over ? CNT_MAX : cnt_reg[0][15:0];
  assign head_over = head_qty_over || head_cnt_over;
  assign count = count_reg;
  assign cutoff_valid = cut_valid_reg;
  assign cutoff_key = cut_key_reg;

  // A sub that finds no entry inside the window, or takes more than its
  // entry holds, means the array has lost an order.
  assign fault = !pop && ((sub_live && !sub_hit) || (sub_hit && sub_short) ||
      (add_live && !add_hit && !same_key && !add_cnt));

endmodule
