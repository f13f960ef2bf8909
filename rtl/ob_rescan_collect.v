// Collect queue of the rescan: visit images and live changes into the refill array.
`include "ob_defs.vh"

// Low bit of a field range from the shared definitions
`define OB_COLLECT_LOW(range) (0 ? range)

module ob_rescan_collect (
    input  wire                           clk,
    input  wire                           book_rst,
    input  wire                           clear,
    input  wire [         `OB_INST_W-1:0] scan_inst,
    input  wire [          `OB_INC_W-1:0] scan_inc,
    input  wire                           scan_side,
    input  wire [                   31:0] scan_bound_key,
    input  wire                           visit_valid,
    input  wire [`OB_WAYS*`OB_SLOT_W-1:0] visit_image,
    input  wire                           change_valid,
    input  wire                           change_sub_valid,
    input  wire [                   31:0] change_sub_key,
    input  wire [                   31:0] change_sub_qty,
    input  wire                           change_sub_cnt,
    input  wire                           change_add_valid,
    input  wire [                   31:0] change_add_key,
    input  wire [                   31:0] change_add_qty,
    input  wire                           change_add_cnt,
    input  wire                           pop,
    output wire                           head_valid,
    output wire [                   31:0] head_key,
    output wire [                   31:0] head_qty,
    output wire [                   15:0] head_cnt,
    output wire                           head_over,
    output wire [          `OB_LEVEL_W:0] count,
    output wire [                    1:0] visit_count,
    output wire                           change_waiting,
    output wire                           idle,
    output wire                           emptied,
    output wire                           fault
);

  // SIZES
  localparam integer WAYS = `OB_WAYS;
  localparam integer WAY_W = `OB_WAY_W;
  localparam integer SLOT_W = `OB_SLOT_W;
  localparam integer VISITS = 2;
  // A change waits at most for the slots of the visits ahead of it, one
  // slot a cycle, while changes arrive at most every other cycle.
  localparam integer CHANGES = VISITS * WAYS / 2 + 4;
  localparam integer CHANGE_W = 6;
  localparam integer STAMP_W = 2;
  localparam integer SLOT_INST_LSB = `OB_COLLECT_LOW(`OB_SLOT_INST);

  // KEY ORDER
  // Keys grow with how good a price is, so one compare serves both sides.
  function [31:0] side_key;
    input side;
    input [31:0] price;
    begin
      side_key = side ? ~price : price;
    end
  endfunction

  // SLOT MATCH
  // A slot is collected when it is a live order of the side worse than P.
  reg [WAYS-1:0] match;
  reg [31:0] match_key[0:WAYS-1];
  reg [31:0] match_qty[0:WAYS-1];
  // The order ID and the instrument bits above the configuration's width
  // play no part in the match.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SLOT_W-1:0] image_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  integer way;

  always @* begin
    for (way = 0; way < WAYS; way = way + 1) begin
      image_slot = visit_image[way*SLOT_W+:SLOT_W];
      match_key[way] = side_key(scan_side, image_slot[`OB_SLOT_PRICE]);
      match_qty[way] = image_slot[`OB_SLOT_QTY];
      match[way] = image_slot[`OB_SLOT_VALID] &&
          (image_slot[SLOT_INST_LSB+:`OB_INST_W] == scan_inst) &&
          (image_slot[`OB_SLOT_INC] == scan_inc) && (image_slot[`OB_SLOT_SIDE] == scan_side) &&
          (match_key[way] < scan_bound_key);
    end
  end

  // VISIT BUFFER
  reg [WAYS-1:0] visit_mask_reg[0:VISITS-1];
  reg [31:0] visit_key_reg[0:VISITS-1][0:WAYS-1];
  reg [31:0] visit_qty_reg[0:VISITS-1][0:WAYS-1];
  reg [1:0] visit_count_reg;
  reg visit_head_reg;  // buffer entry at the head
  reg [STAMP_W-1:0] visit_in_reg;  // visits queued so far
  reg [STAMP_W-1:0] visit_out_reg;  // visits drained so far

  wire visit_push = visit_valid && (match != {WAYS{1'b0}});
  wire visit_any = (visit_count_reg != 2'd0);
  wire [WAYS-1:0] head_mask = visit_mask_reg[visit_head_reg];

  // The first slot of the head visit is picked one cycle ahead, from the
  // mask the head will hold, and its key and quantity are registered, so
  // neither the pick nor the slot mux lies ahead of the array's compares.
  reg [WAYS-1:0] slot_grant_reg;
  reg [31:0] slot_key_reg;
  reg [31:0] slot_qty_reg;
  wire [WAYS-1:0] slot_grant = slot_grant_reg;

  // CHANGE QUEUE
  reg change_sv_reg[0:CHANGES-1];
  reg [31:0] change_sk_reg[0:CHANGES-1];
  reg [31:0] change_sq_reg[0:CHANGES-1];
  reg change_sc_reg[0:CHANGES-1];
  reg change_av_reg[0:CHANGES-1];
  reg [31:0] change_ak_reg[0:CHANGES-1];
  reg [31:0] change_aq_reg[0:CHANGES-1];
  reg change_ac_reg[0:CHANGES-1];
  reg [STAMP_W-1:0] change_stamp_reg[0:CHANGES-1];
  reg [CHANGE_W-1:0] change_count_reg;

  // A change may go once every visit queued ahead of it has drained, so it
  // never acts on an order whose slot is still waiting to be collected. The
  // test is registered from the next state of the queue, because it selects
  // the array's update.
  wire change_any = (change_count_reg != {CHANGE_W{1'b0}});
  reg change_ready_reg;
  wire change_ready = change_ready_reg;

  // ARBITRATION
  // The update is chosen without the pop of a fill, which the array puts
  // ahead of it, so the pop reaches only the registers of the choice.
  wire take_slot = !change_ready && visit_any;
  wire change_used = !pop && change_ready;
  wire slot_used = !pop && take_slot;
  wire [WAYS-1:0] rest_mask = head_mask & ~slot_grant;  // slots left after this one
  wire slot_last = (rest_mask == {WAYS{1'b0}});
  wire visit_pop = slot_used && slot_last;

  wire array_sub_valid = change_ready && change_sv_reg[0];
  wire array_add_valid = (change_ready && change_av_reg[0]) || take_slot;
  wire [31:0] array_add_key = take_slot ? slot_key_reg : change_ak_reg[0];
  wire [31:0] array_add_qty = take_slot ? slot_qty_reg : change_aq_reg[0];
  wire array_add_cnt = take_slot || change_ac_reg[0];
  wire array_fault;
  wire sub_empties;

  // The cutoff is read by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire cutoff_valid;
  wire [31:0] cutoff_key;
  /* verilator lint_on UNUSEDSIGNAL */

  ob_rescan_array u_array (
      .clk         (clk),
      .book_rst    (book_rst),
      .clear       (clear),
      .pop         (pop),
      .sub_valid   (array_sub_valid),
      .sub_key     (change_sk_reg[0]),
      .sub_qty     (change_sq_reg[0]),
      .sub_cnt     (change_sc_reg[0]),
      .add_valid   (array_add_valid),
      .add_key     (array_add_key),
      .add_qty     (array_add_qty),
      .add_cnt     (array_add_cnt),
      .head_valid  (head_valid),
      .head_key    (head_key),
      .head_qty    (head_qty),
      .head_cnt    (head_cnt),
      .head_over   (head_over),
      .count       (count),
      .sub_empties (sub_empties),
      .cutoff_valid(cutoff_valid),
      .cutoff_key  (cutoff_key),
      .fault       (array_fault)
  );

  // A MODIFY to a new price worse than P that leaves the array empty
  assign emptied = change_used && change_sv_reg[0] && change_av_reg[0] &&
      (change_sk_reg[0] != change_ak_reg[0]) && sub_empties;

  // VISIT BUFFER UPDATE
  wire visit_tail = visit_head_reg ^ visit_count_reg[0];

  always @(posedge clk) begin
    if (book_rst || clear) begin
      visit_count_reg <= 2'd0;
      visit_head_reg  <= 1'b0;
      visit_in_reg    <= {STAMP_W{1'b0}};
      visit_out_reg   <= {STAMP_W{1'b0}};
    end else begin
      visit_count_reg <= visit_count_reg + {1'b0, visit_push} - {1'b0, visit_pop};
      if (visit_pop) begin
        visit_head_reg <= !visit_head_reg;
        visit_out_reg  <= visit_out_reg + 1'b1;
      end
      if (visit_push) begin
        visit_in_reg <= visit_in_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (visit_push) begin
      visit_mask_reg[visit_tail] <= match;
      for (way = 0; way < WAYS; way = way + 1) begin
        visit_key_reg[visit_tail][way] <= match_key[way];
        visit_qty_reg[visit_tail][way] <= match_qty[way];
      end
    end
    if (slot_used && !slot_last) begin
      visit_mask_reg[visit_head_reg] <= rest_mask;
    end
  end

  // SLOT PICK
  // Each mask the head can hold next has its own pick, and the pop only
  // selects among them. A visit that pops hands the head to the other entry,
  // or to the visit written this cycle when the other entry is free.
  wire [WAYS-1:0] other_mask = visit_mask_reg[!visit_head_reg];
  wire [WAYS-1:0] rest_grant;
  wire [WAY_W-1:0] rest_index;
  wire [WAYS-1:0] other_grant;
  wire [WAY_W-1:0] other_index;
  wire [WAYS-1:0] match_grant;
  wire [WAY_W-1:0] match_index;
  /* verilator lint_off UNUSEDSIGNAL */
  wire rest_any;
  wire other_any;
  wire match_any;
  /* verilator lint_on UNUSEDSIGNAL */

  ob_daisy #(
      .WIDTH  (WAYS),
      .INDEX_W(WAY_W)
  ) u_rest_pick (
      .req  (rest_mask),
      .grant(rest_grant),
      .index(rest_index),
      .any  (rest_any)
  );

  ob_daisy #(
      .WIDTH  (WAYS),
      .INDEX_W(WAY_W)
  ) u_other_pick (
      .req  (other_mask),
      .grant(other_grant),
      .index(other_index),
      .any  (other_any)
  );

  ob_daisy #(
      .WIDTH  (WAYS),
      .INDEX_W(WAY_W)
  ) u_match_pick (
      .req  (match),
      .grant(match_grant),
      .index(match_index),
      .any  (match_any)
  );

  reg [WAYS-1:0] slot_grant_next;
  reg [31:0] slot_key_next;
  reg [31:0] slot_qty_next;

  always @* begin
    if (visit_pop && (visit_count_reg == 2'd2)) begin
      slot_grant_next = other_grant;
      slot_key_next   = visit_key_reg[!visit_head_reg][other_index];
      slot_qty_next   = visit_qty_reg[!visit_head_reg][other_index];
    end else if (visit_pop || !visit_any) begin
      slot_grant_next = match_grant;
      slot_key_next   = match_key[match_index];
      slot_qty_next   = match_qty[match_index];
    end else if (slot_used) begin
      slot_grant_next = rest_grant;
      slot_key_next   = visit_key_reg[visit_head_reg][rest_index];
      slot_qty_next   = visit_qty_reg[visit_head_reg][rest_index];
    end else begin
      slot_grant_next = slot_grant_reg;
      slot_key_next   = slot_key_reg;
      slot_qty_next   = slot_qty_reg;
    end
  end

  always @(posedge clk) begin
    if (book_rst || clear) begin
      slot_grant_reg <= {WAYS{1'b0}};
      slot_key_reg   <= 32'd0;
      slot_qty_reg   <= 32'd0;
    end else begin
      slot_grant_reg <= slot_grant_next;
      slot_key_reg   <= slot_key_next;
      slot_qty_reg   <= slot_qty_next;
    end
  end

  // CHANGE QUEUE UPDATE
  wire [STAMP_W-1:0] change_stamp_in = visit_in_reg + {{(STAMP_W - 1) {1'b0}}, visit_push};
  wire [CHANGE_W-1:0] change_left = change_count_reg - {{(CHANGE_W - 1) {1'b0}}, change_used};
  integer entry;

  always @(posedge clk) begin
    for (entry = 0; entry < CHANGES; entry = entry + 1) begin
      if (change_valid && (entry == {{(32 - CHANGE_W) {1'b0}}, change_left})) begin
        change_sv_reg[entry]    <= change_sub_valid;
        change_sk_reg[entry]    <= change_sub_key;
        change_sq_reg[entry]    <= change_sub_qty;
        change_sc_reg[entry]    <= change_sub_cnt;
        change_av_reg[entry]    <= change_add_valid;
        change_ak_reg[entry]    <= change_add_key;
        change_aq_reg[entry]    <= change_add_qty;
        change_ac_reg[entry]    <= change_add_cnt;
        change_stamp_reg[entry] <= change_stamp_in;
      end else if (change_used && (entry + 1 < CHANGES)) begin
        change_sv_reg[entry]    <= change_sv_reg[(entry+1)%CHANGES];
        change_sk_reg[entry]    <= change_sk_reg[(entry+1)%CHANGES];
        change_sq_reg[entry]    <= change_sq_reg[(entry+1)%CHANGES];
        change_sc_reg[entry]    <= change_sc_reg[(entry+1)%CHANGES];
        change_av_reg[entry]    <= change_av_reg[(entry+1)%CHANGES];
        change_ak_reg[entry]    <= change_ak_reg[(entry+1)%CHANGES];
        change_aq_reg[entry]    <= change_aq_reg[(entry+1)%CHANGES];
        change_ac_reg[entry]    <= change_ac_reg[(entry+1)%CHANGES];
        change_stamp_reg[entry] <= change_stamp_reg[(entry+1)%CHANGES];
      end
    end
  end

  wire [CHANGE_W-1:0] change_count_next = change_left + {{(CHANGE_W - 1) {1'b0}}, change_valid};

  always @(posedge clk) begin
    if (book_rst || clear) begin
      change_count_reg <= {CHANGE_W{1'b0}};
    end else begin
      change_count_reg <= change_count_next;
    end
  end

  // READY OF THE NEXT HEAD
  wire [STAMP_W-1:0] head_stamp_next = (change_valid && (change_left == {CHANGE_W{1'b0}})) ?
      change_stamp_in : (change_used ? change_stamp_reg[1] : change_stamp_reg[0]);
  wire [STAMP_W-1:0] visit_out_next = visit_out_reg + {{(STAMP_W - 1) {1'b0}}, visit_pop};

  always @(posedge clk) begin
    if (book_rst || clear) begin
      change_ready_reg <= 1'b0;
    end else begin
      change_ready_reg <= (change_count_next != {CHANGE_W{1'b0}}) &&
          (head_stamp_next == visit_out_next);
    end
  end

  // STATUS
  wire visit_overflow = visit_push && (visit_count_reg == VISITS[1:0]) && !visit_pop;
  wire change_overflow = change_valid && (change_left == CHANGES[CHANGE_W-1:0]);

  assign visit_count = visit_count_reg;
  assign change_waiting = change_any;
  assign idle = !visit_any && !change_any;
  assign fault = array_fault || visit_overflow || change_overflow;

endmodule

`undef OB_COLLECT_LOW
