// Proof wrapper of the refill array with one tracked key among free traffic.
`include "ob_defs.vh"

module ob_refill_props (
    input logic        clk,
    input logic        book_rst,
    input logic        clear,
    input logic        pop,
    input logic        sub_valid,
    input logic [31:0] sub_key,
    input logic [31:0] sub_qty,
    input logic        sub_cnt,
    input logic        add_valid,
    input logic [31:0] add_key,
    input logic [31:0] add_qty,
    input logic        add_cnt,
    input logic [31:0] cfg_key
);

  localparam int N = `OB_LEVELS;
  localparam int QtyW = `OB_BQTY_W;
  localparam int CntW = `OB_BCNT_W;

  // DESIGN
  wire                 head_valid;
  wire [         31:0] head_key;
  wire [         31:0] head_qty;
  wire [         15:0] head_cnt;
  wire                 head_over;
  wire [`OB_LEVEL_W:0] count;
  wire                 sub_empties;
  wire                 cutoff_valid;
  wire [         31:0] cutoff_key;
  wire                 fault;

  ob_rescan_array u_array (
      .clk         (clk),
      .book_rst    (book_rst),
      .clear       (clear),
      .pop         (pop),
      .sub_valid   (sub_valid),
      .sub_key     (sub_key),
      .sub_qty     (sub_qty),
      .sub_cnt     (sub_cnt),
      .add_valid   (add_valid),
      .add_key     (add_key),
      .add_qty     (add_qty),
      .add_cnt     (add_cnt),
      .head_valid  (head_valid),
      .head_key    (head_key),
      .head_qty    (head_qty),
      .head_cnt    (head_cnt),
      .head_over   (head_over),
      .count       (count),
      .sub_empties (sub_empties),
      .cutoff_valid(cutoff_valid),
      .cutoff_key  (cutoff_key),
      .fault       (fault)
  );

  // RESET
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  assume property (@(posedge clk) started || book_rst);

  // TRACKED KEY
  logic [31:0] key;
  always @(posedge clk) if (!started) key <= cfg_key;

  wire [N-1:0] valid = u_array.valid_reg;
  wire cut = cutoff_valid && key <= cutoff_key;

  logic has;
  logic [QtyW-1:0] qty;
  logic [CntW-1:0] cnt;

  always_comb begin
    has = 1'b0;
    qty = '0;
    cnt = '0;
    for (int entry = 0; entry < N; entry++) begin
      if (valid[entry] && u_array.key_reg[entry] == key) begin
        has = 1'b1;
        qty = u_array.qty_reg[entry];
        cnt = u_array.cnt_reg[entry];
      end
    end
  end

  // INPUT RULES
  // A fill pops only a head that is there (fill_pop of ob_rescan). At the
  // tracked key the collect queue subtracts only what it collected and adds
  // whole orders (a_no_fault of ob_refill_chk); every other key is free.
  wire sub_here = sub_valid && sub_key == key && !cut;
  wire add_here = add_valid && add_key == key && !cut;

  assume property (@(posedge clk) !pop || head_valid);

  // The table holds far fewer orders than an entry can count, so no add
  // meets an entry at half its field range.
  logic add_room;
  always_comb begin
    add_room = 1'b1;
    for (int entry = 0; entry < N; entry++) begin
      if (valid[entry] && u_array.key_reg[entry] == add_key &&
          (u_array.cnt_reg[entry][CntW-1] || u_array.qty_reg[entry][QtyW-1]))
        add_room = 1'b0;
    end
  end

  assume property (@(posedge clk) !add_valid || add_room);
  assume property (@(posedge clk) pop || !add_here || add_cnt);
  assume property (@(posedge clk)
      pop || !sub_here || (has && qty >= QtyW'(sub_qty) && cnt >= CntW'(sub_cnt)));

  // GHOST OF THE TRACKED KEY
  logic g_has;
  logic [QtyW-1:0] g_qty;
  logic [CntW-1:0] g_cnt;

  wire [QtyW-1:0] g_qty_next = g_qty - (sub_here ? QtyW'(sub_qty) : '0) +
      (add_here ? QtyW'(add_qty) : '0);
  wire [CntW-1:0] g_cnt_next = g_cnt - (sub_here ? CntW'(sub_cnt) : '0) +
      (add_here ? CntW'(add_cnt) : '0);

  always @(posedge clk) begin
    if (book_rst || clear) begin
      g_has <= 1'b0;
      g_qty <= '0;
      g_cnt <= '0;
    end else if (pop) begin
      if (valid[0] && u_array.key_reg[0] == key) begin
        g_has <= 1'b0;
        g_qty <= '0;
        g_cnt <= '0;
      end
    end else if (sub_here || add_here) begin
      // The entry goes with its last order, whatever quantity it still shows.
      g_has <= g_cnt_next != '0;
      g_qty <= (g_cnt_next != '0) ? g_qty_next : '0;
      g_cnt <= g_cnt_next;
    end
  end

  // SHAPE
  logic sorted;
  logic above_cut;
  logic counted;
  logic [`OB_LEVEL_W:0] valid_n;

  always_comb begin
    sorted = 1'b1;
    above_cut = 1'b1;
    counted = 1'b1;
    valid_n = '0;
    for (int entry = 0; entry < N; entry++) begin
      if (valid[entry]) valid_n = valid_n + 1'b1;
      if (valid[entry] && u_array.cnt_reg[entry] == '0) counted = 1'b0;
      if (valid[entry] && cutoff_valid && u_array.key_reg[entry] <= cutoff_key) above_cut = 1'b0;
      if (entry + 1 < N && valid[(entry+1)%N] &&
          !(valid[entry] && u_array.key_reg[entry] > u_array.key_reg[(entry+1)%N]))
        sorted = 1'b0;
    end
  end

  // PROPERTIES
  // The entry at the tracked key holds exactly the updates at that key,
  // and leaves only by a fill of it or below the cutoff of a full array.
  p_refill_key :
  assert property (@(posedge clk)
      book_rst || cut || (has == g_has && (!g_has || (qty == g_qty && cnt == g_cnt))));

  p_refill_sorted :
  assert property (@(posedge clk) book_rst || (sorted && above_cut && counted));

  p_refill_count :
  assert property (@(posedge clk) book_rst || count == valid_n);

  p_refill_ghost :
  assert property (@(posedge clk) book_rst || (g_has ? g_cnt != '0 : (g_cnt == '0 && g_qty == '0)));

  // A new cutoff is the key that left a full array: the new key or the
  // worst entry.
  logic cut_valid_last;
  logic [31:0] cut_key_last;
  logic full_last;
  logic [31:0] add_key_last;
  logic [31:0] worst_key_last;
  logic reset_last;

  always @(posedge clk) begin
    reset_last <= book_rst || clear;
    cut_valid_last <= cutoff_valid;
    cut_key_last <= cutoff_key;
    full_last <= valid[N-1];
    add_key_last <= add_key;
    worst_key_last <= u_array.key_reg[N-1];
  end

  p_refill_cut :
  assert property (@(posedge clk)
      !started || book_rst || reset_last || !cutoff_valid ||
      (cut_valid_last && cutoff_key == cut_key_last) ||
      (full_last && (cutoff_key == add_key_last || cutoff_key == worst_key_last)));

endmodule
