// Proof wrapper of the rescan with one tracked order at the formal size.
`include "ob_defs.vh"

module ob_rescan_props (
    input logic                              clk,
    input logic                              book_rst,
    // issue choice
    input logic [                       1:0] iss_kind,
    input logic [            `OB_INST_W-1:0] iss_inst,
    input logic                              iss_late,
    input logic                              iss_bank,
    input logic                              iss_hot,
    // decision choice at T3
    input logic                              t3_tracked,
    input logic [                       3:0] t3_type,
    input logic                              t3_price_b,
    input logic [                      31:0] t3_qty,
    input logic [             `OB_DEC_W-1:0] t3_info,
    input logic [             `OB_CAM_W-1:0] t3_cam_index,
    input logic [                      15:0] t3_bucket,
    input logic [   `OB_WAYS*`OB_SLOT_W-1:0] t3_slots,
    input logic [   `OB_WAYS*`OB_SLOT_W-1:0] cam_slots,
    // reports of both paths
    input logic                              rpt_valid,
    input logic [            `OB_INST_W-1:0] rpt_inst,
    input logic                              rpt_side,
    input logic                              rpt_acted,
    input logic                              rpt_request,
    input logic [             `OB_LEVEL_W:0] rpt_kept,
    input logic                              rpt_beyond,
    input logic [                      31:0] rpt_bound,
    input logic                              rpt_fill,
    input logic                              rpt_fill_done,
    input logic                              hrpt_valid,
    input logic [            `OB_INST_W-1:0] hrpt_inst,
    input logic                              hrpt_side,
    input logic                              hrpt_acted,
    input logic                              hrpt_request,
    input logic [             `OB_LEVEL_W:0] hrpt_kept,
    input logic                              hrpt_beyond,
    input logic [                      31:0] hrpt_bound,
    input logic                              hrpt_fill,
    input logic                              hrpt_fill_done,
    // binding, migration and epoch
    input logic [           `OB_ENGINES-1:0] bind_valid,
    input logic [`OB_ENGINES*`OB_INST_W-1:0] bind_inst,
    input logic                              migr_busy,
    input logic [                      15:0] migr_inst,
    input logic [                      15:0] epoch_cur,
    // the tracked order, latched in the reset cycle
    input logic [            `OB_INST_W-1:0] cfg_inst,
    input logic                              cfg_side,
    input logic                              cfg_in_cam,
    input logic [             `OB_CAM_W-1:0] cfg_cam,
    input logic                              cfg_bank,
    input logic [        `OB_BANK_ROW_W-1:0] cfg_row,
    input logic [             `OB_WAY_W-1:0] cfg_way,
    input logic [                      31:0] cfg_price_a,
    input logic [                      31:0] cfg_price_b
);

  localparam int InstW = `OB_INST_W;
  localparam int Ways = `OB_WAYS;
  localparam int SlotW = `OB_SLOT_W;
  localparam int RowW = `OB_BANK_ROW_W;
  localparam int Levels = `OB_LEVELS;
  localparam int PriceBits = 4;
  localparam int QtyBits = 3;
  localparam int Stages = 8;  // choice to the cold report, B0+3

  localparam logic [1:0] KindNone = 2'd0;
  localparam logic [1:0] KindMsg = 2'd1;
  localparam logic [1:0] KindFill = 2'd2;
  localparam logic [1:0] KindWalk = 2'd3;

  localparam logic [3:0] StateWalk = 4'd5;
  localparam logic [3:0] StateDrain = 4'd6;
  localparam logic [3:0] StateFill = 4'd7;
  localparam logic [3:0] StateCam = 4'd4;

  // RESET
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  assume property (@(posedge clk) started == !book_rst);

  // TRACKED ORDER
  logic [InstW-1:0] t_inst;
  logic t_side;
  logic t_in_cam;
  logic [`OB_CAM_W-1:0] t_cam;
  logic t_bank;
  logic [RowW-1:0] t_row;
  logic [`OB_WAY_W-1:0] t_way;
  logic [31:0] t_price_a;
  logic [31:0] t_price_b;

  always @(posedge clk) begin
    if (!started) begin
      t_inst <= cfg_inst;
      t_side <= cfg_side;
      t_in_cam <= cfg_in_cam;
      t_cam <= cfg_cam;
      t_bank <= cfg_bank;
      t_row <= cfg_row;
      t_way <= cfg_way;
      t_price_a <= cfg_price_a;
      t_price_b <= cfg_price_b;
    end
  end

  assume property (@(posedge clk)
      (cfg_price_a >> PriceBits) == 32'd0 && (cfg_price_b >> PriceBits) == 32'd0 &&
      cfg_price_a != cfg_price_b);

  function automatic logic [31:0] side_key(input logic side, input logic [31:0] price);
    return side ? ~price : price;
  endfunction

  function automatic logic small_price(input logic [31:0] price);
    return (price >> PriceBits) == 32'd0;
  endfunction

  function automatic logic small_qty(input logic [31:0] qty);
    return (qty >> QtyBits) == 32'd0;
  endfunction

  function automatic logic tracked_price(input logic [31:0] price);
    return price == t_price_a || price == t_price_b;
  endfunction

  // Ghost of the tracked slot and of the incarnations made live at T3
  logic t_live;
  logic t_at_b;
  logic [31:0] t_qty;
  logic [(1<<InstW)-1:0][`OB_INC_W-1:0] inc_live;
  wire [31:0] t_price = t_at_b ? t_price_b : t_price_a;

  // ISSUE
  // One choice a cycle: a message, the fill on offer, or a walk visit of a
  // bank while the rescan does not hold visits. Operations of one
  // instrument are never chosen in consecutive cycles (a_inst_spacing), and
  // after a late lookup the next one is late as well (a_one_lookup).
  logic [Stages:1] p_valid;
  logic [Stages:1][1:0] p_kind;
  logic [Stages:1] p_late;
  logic [Stages:1][InstW-1:0] p_inst;
  logic [Stages:1] p_bank;
  logic [Stages:1][RowW-1:0] p_row;
  logic [Stages:1] p_hot;
  logic [`OB_OP_W-1:0] fill_op_reg;
  logic [1:0][RowW-1:0] cursor;

  wire fill_req_valid;
  wire [`OB_OP_W-1:0] fill_req_op;
  wire walk_hold;
  wire [1:0] scan_walk;
  wire [InstW-1:0] fill_inst = fill_req_op[16+:InstW];

  wire choose = iss_kind != KindNone;
  wire choose_owner = iss_kind == KindMsg || iss_kind == KindFill;
  wire [InstW-1:0] choose_inst = (iss_kind == KindFill) ? fill_inst : iss_inst;
  wire fill_req_ready = iss_kind == KindFill;
  wire [1:0] walk_req_ready = (iss_kind == KindWalk) ? (iss_bank ? 2'b10 : 2'b01) : 2'b00;

  assume property (@(posedge clk) iss_kind != KindFill || fill_req_valid);
  assume property (@(posedge clk) iss_kind != KindWalk || !walk_hold);
  assume property (@(posedge clk) !(choose && p_valid[1] && p_late[1]) || iss_late);
  assume property (@(posedge clk)
      !(choose_owner && p_valid[1] && p_kind[1] != KindWalk) || choose_inst != p_inst[1]);

  always @(posedge clk) begin
    if (book_rst) begin
      p_valid   <= '0;
      cursor[0] <= '0;
      cursor[1] <= '0;
    end else begin
      p_valid <= {p_valid[Stages-1:1], choose};
      if (iss_kind == KindWalk) cursor[iss_bank] <= cursor[iss_bank] + 1'b1;
    end
    p_kind[1] <= iss_kind;
    p_late[1] <= iss_late;
    p_inst[1] <= choose_inst;
    p_bank[1] <= iss_bank;
    p_row[1]  <= cursor[iss_bank];
    p_hot[1]  <= iss_hot;
    for (int s = 2; s <= Stages; s++) begin
      p_kind[s] <= p_kind[s-1];
      p_late[s] <= p_late[s-1];
      p_inst[s] <= p_inst[s-1];
      p_bank[s] <= p_bank[s-1];
      p_row[s]  <= p_row[s-1];
      p_hot[s]  <= p_hot[s-1];
    end
    if (iss_kind == KindFill) fill_op_reg <= fill_req_op;
  end

  // T3 AND B0
  wire at4 = p_valid[4] && !p_late[4];
  wire at5 = p_valid[5] && p_late[5];
  wire t3 = at4 || at5;
  wire [1:0] t3_kind = at4 ? p_kind[4] : p_kind[5];
  wire [InstW-1:0] t3_inst = at4 ? p_inst[4] : p_inst[5];
  wire t3_bank = at4 ? p_bank[4] : p_bank[5];
  wire [RowW-1:0] t3_row = at4 ? p_row[4] : p_row[5];
  wire t3_msg = t3 && t3_kind == KindMsg;
  wire t3_walk = t3 && t3_kind == KindWalk;
  wire t3_fill = t3 && t3_kind == KindFill;
  wire t3_clear = t3_type == `OB_T_CLEAR || t3_type == `OB_T_SNAP_BEGIN;
  wire [`OB_INC_W-1:0] t3_inc = inc_live[t3_inst];

  // Tracked decisions: an ADD into the free tracked slot, a MODIFY to
  // either price, a part EXECUTE, and a DELETE or whole EXECUTE.
  wire track_add = t3_type == `OB_T_ADD;
  wire track_modify = t3_type == `OB_T_MODIFY;
  wire track_part = t3_type == `OB_T_EXECUTE && t3_qty < t_qty;
  wire track_gone = t3_type == `OB_T_DELETE || (t3_type == `OB_T_EXECUTE && t3_qty >= t_qty);
  wire [31:0] t3_new_price = t3_price_b ? t_price_b : t_price_a;
  wire track_t3 = t3_msg && t3_tracked;

  assume property (@(posedge clk)
      !track_t3 || (t3_inst == t_inst &&
                    (track_add ? !t_live && t3_qty != 32'd0 && small_qty(
      t3_qty
  ) : track_modify ? t_live && t3_qty != 32'd0 && small_qty(
      t3_qty
  ) : track_part ? t_live && t3_qty != 32'd0 : track_gone && t_live)));

  logic [`OB_DEC_W-1:0] track_info;
  always_comb begin
    track_info = '0;
    track_info[`OB_DEC_REJ] = `OB_R_NONE;
    track_info[`OB_DEC_SIDE] = t_side;
    track_info[`OB_DEC_IN_CAM] = t_in_cam;
    if (track_add || track_modify) begin
      track_info[`OB_DEC_ADD_V] = 1'b1;
      track_info[`OB_DEC_ADD_CNT] = 1'b1;
      track_info[`OB_DEC_ADD_PRICE] = t3_new_price;
      track_info[`OB_DEC_ADD_QTY] = t3_qty;
    end
    if (!track_add) begin
      track_info[`OB_DEC_SUB_V] = 1'b1;
      track_info[`OB_DEC_SUB_CNT] = !track_part;
      track_info[`OB_DEC_SUB_PRICE] = t_price;
      track_info[`OB_DEC_SUB_QTY] = track_part ? t3_qty : t_qty;
    end
  end

  // Other decisions: any change of other orders, never at a tracked price
  // on the tracked side, and none from a reject or a CLEAR
  // (a_reject_no_change).
  wire other_side = t3_inst == t_inst && t3_info[`OB_DEC_SIDE] == t_side;
  wire other_accepted = t3_info[`OB_DEC_REJ] == `OB_R_NONE;

  assume property (@(posedge clk)
      !(t3_msg && !t3_tracked) ||
      ((t3_type == `OB_T_ADD || t3_type == `OB_T_MODIFY || t3_type == `OB_T_EXECUTE ||
        t3_type == `OB_T_DELETE || t3_type == `OB_T_EPOCH || t3_type == `OB_T_SNAP_END ||
        t3_clear) &&
       small_price(
      t3_info[`OB_DEC_SUB_PRICE]
  ) && small_price(
      t3_info[`OB_DEC_ADD_PRICE]
  ) && small_qty(
      t3_info[`OB_DEC_SUB_QTY]
  ) && small_qty(
      t3_info[`OB_DEC_ADD_QTY]
  ) && (!(other_side && t3_info[`OB_DEC_SUB_V]) || !tracked_price(
      t3_info[`OB_DEC_SUB_PRICE]
  )) && (!(other_side && t3_info[`OB_DEC_ADD_V]) || !tracked_price(
      t3_info[`OB_DEC_ADD_PRICE]
  )) && ((other_accepted && !t3_clear) || (!t3_info[`OB_DEC_SUB_V] && !t3_info[`OB_DEC_ADD_V]))));

  wire clear_t3 = t3_msg && !t3_tracked && t3_clear && other_accepted;

  // Slot images: the tracked slot where it lives, and elsewhere any slot
  // that is not a live order of the tracked side at a tracked price.
  function automatic logic [SlotW-1:0] track_slot();
    logic [SlotW-1:0] slot;
    slot = '0;
    slot[`OB_SLOT_VALID] = 1'b1;
    slot[`OB_SLOT_INC] = inc_live[t_inst];
    slot[`OB_SLOT_INST] = 11'(t_inst);
    slot[`OB_SLOT_SIDE] = t_side;
    slot[`OB_SLOT_PRICE] = t_price;
    slot[`OB_SLOT_QTY] = t_qty;
    return slot;
  endfunction

  function automatic logic other_slot(input logic [SlotW-1:0] slot);
    return small_price(slot[`OB_SLOT_PRICE]) && small_qty(slot[`OB_SLOT_QTY]) &&
        (slot[`OB_SLOT_INST] >> InstW) == '0 &&
        !(slot[`OB_SLOT_VALID] && slot[`OB_SLOT_INST] == 11'(t_inst) && slot[`OB_SLOT_SIDE] ==
          t_side && slot[`OB_SLOT_INC] == inc_live[t_inst] && tracked_price(slot[`OB_SLOT_PRICE]));
  endfunction

  logic [Ways*SlotW-1:0] walk_image;
  logic [Ways*SlotW-1:0] cam_image;
  logic walk_slots_ok;
  logic cam_slots_ok;

  always_comb begin
    walk_slots_ok = 1'b1;
    cam_slots_ok  = 1'b1;
    for (int way = 0; way < Ways; way++) begin
      if (t_live && !t_in_cam && t3_bank == t_bank && t3_row == t_row && way == t_way) begin
        walk_image[way*SlotW+:SlotW] = track_slot();
      end else begin
        walk_image[way*SlotW+:SlotW] = t3_slots[way*SlotW+:SlotW];
        walk_slots_ok = walk_slots_ok && other_slot(t3_slots[way*SlotW+:SlotW]);
      end
      if (way >= `OB_CAM) begin
        cam_image[way*SlotW+:SlotW] = '0;
      end else if (t_live && t_in_cam && way == t_cam) begin
        cam_image[way*SlotW+:SlotW] = track_slot();
      end else begin
        cam_image[way*SlotW+:SlotW] = cam_slots[way*SlotW+:SlotW];
        cam_slots_ok = cam_slots_ok && other_slot(cam_slots[way*SlotW+:SlotW]);
      end
    end
  end

  assume property (@(posedge clk) !t3_walk || walk_slots_ok);
  assume property (@(posedge clk) cam_slots_ok);

  // Decision bus
  logic [ `OB_OP_W-1:0] dec_op;
  logic [`OB_DEC_W-1:0] dec_info;
  logic [`OB_CAM_W-1:0] dec_cam_index;

  always_comb begin
    dec_op = '0;
    dec_info = '0;
    dec_cam_index = t3_cam_index;
    if (t3_msg) begin
      dec_op[`OB_OP_IS_MSG] = 1'b1;
      dec_op[`OB_OP_TYPE] = t3_type;
      dec_op[`OB_OP_INC] = t3_inc;
      dec_op[`OB_OP_INST] = 16'(t3_inst);
      dec_op[`OB_OP_BUCKET] = t3_bucket;
      dec_info = t3_info;
      if (t3_tracked) begin
        dec_op[`OB_OP_BUCKET] = 16'({t_row, t_bank});
        dec_info = track_info;
        dec_cam_index = t_cam;
      end else if (clear_t3) begin
        dec_op[`OB_OP_INC] = t3_inc + 1'b1;
      end
    end else if (t3_walk) begin
      dec_op[`OB_OP_KIND] = `OB_K_WALK;
      dec_op[`OB_OP_USE_OTAB] = 1'b1;
      dec_op[`OB_OP_BUCKET] = 16'({t3_row, t3_bank});
    end else if (t3_fill) begin
      dec_op = fill_op_reg;
    end
  end

  wire b0 = p_valid[5];
  wire [`OB_OP_W-1:0] bk_op = (p_kind[5] == KindFill) ? fill_op_reg :
      {`OB_OP_W{1'b0}} | {{(`OB_OP_W - 9) {1'b0}}, p_kind[5] == KindMsg, 8'd0};

  // Ghost update at T3
  always @(posedge clk) begin
    if (book_rst) begin
      t_live <= 1'b0;
      t_at_b <= 1'b0;
      t_qty  <= 32'd0;
      for (int inst = 0; inst < (1 << InstW); inst++) inc_live[inst] <= '0;
    end else begin
      if (track_t3) begin
        if (track_add) begin
          t_live <= 1'b1;
          t_at_b <= t3_price_b;
          t_qty  <= t3_qty;
        end else if (track_modify) begin
          t_at_b <= t3_price_b;
          t_qty  <= t3_qty;
        end else if (track_part) begin
          t_qty <= t_qty - t3_qty;
        end else begin
          t_live <= 1'b0;
        end
      end
      if (clear_t3) begin
        inc_live[t3_inst] <= t3_inc + 1'b1;
        if (t3_inst == t_inst) t_live <= 1'b0;
      end
    end
  end

  // REPORTS
  // Every message and fill reports its instrument on the engine bus at
  // B0+2 or on the cold bus at B0+3, with free side fields. A request may
  // also come in any other cycle, on a report that did not act and is no
  // fill, which the scan ignores, so that the first scan can open early.
  // The two buses carry different instruments in one cycle.
  wire cold_due = p_valid[8] && !p_hot[8] && p_kind[8] != KindWalk;
  wire hot_due = p_valid[7] && p_hot[7] && p_kind[7] != KindWalk;

  assume property (@(posedge clk)
      cold_due ? rpt_valid && rpt_inst == p_inst[8] && rpt_fill == (p_kind[8] == KindFill) :
      !rpt_valid || (rpt_request && !rpt_acted && !rpt_fill));
  assume property (@(posedge clk)
      hot_due ? hrpt_valid && hrpt_inst == p_inst[7] && hrpt_fill == (p_kind[7] == KindFill) :
      !hrpt_valid || (hrpt_request && !hrpt_acted && !hrpt_fill));
  assume property (@(posedge clk) !(rpt_valid && hrpt_valid) || rpt_inst != hrpt_inst);
  assume property (@(posedge clk) small_price(rpt_bound) && small_price(hrpt_bound));

  // DESIGN
  wire                  fill_append;
  wire [          31:0] fill_price;
  wire [          31:0] fill_qty;
  wire [          15:0] fill_cnt;
  wire                  fill_over;
  wire                  fill_end;
  wire                  rescan_busy;
  wire [`OB_INST_W+1:0] rescan_waiting;
  wire [          31:0] rescan_count;
  wire [          31:0] rescan_abort;
  wire [           7:0] cam_rd_row;

  ob_rescan u_rescan (
      .clk           (clk),
      .book_rst      (book_rst),
      .rpt_valid     (rpt_valid),
      .rpt_inst      (rpt_inst),
      .rpt_side      (rpt_side),
      .rpt_acted     (rpt_acted),
      .rpt_request   (rpt_request),
      .rpt_kept      (rpt_kept),
      .rpt_beyond    (rpt_beyond),
      .rpt_bound     (rpt_bound),
      .rpt_fill      (rpt_fill),
      .rpt_fill_done (rpt_fill_done),
      .hrpt_valid    (hrpt_valid),
      .hrpt_inst     (hrpt_inst),
      .hrpt_side     (hrpt_side),
      .hrpt_acted    (hrpt_acted),
      .hrpt_request  (hrpt_request),
      .hrpt_kept     (hrpt_kept),
      .hrpt_beyond   (hrpt_beyond),
      .hrpt_bound    (hrpt_bound),
      .hrpt_fill     (hrpt_fill),
      .hrpt_fill_done(hrpt_fill_done),
      .dec_valid     (t3),
      .dec_op        (dec_op),
      .dec_info      (dec_info),
      .dec_cam_index (dec_cam_index),
      .dec_image     (walk_image),
      .bk_valid      (b0),
      .bk_op         (bk_op),
      .migr_inst     (migr_inst),
      .cam_rd_row    (cam_rd_row),
      .cam_rd_image  (cam_image),
      .walk_req_ready(walk_req_ready),
      .scan_walk     (scan_walk),
      .walk_hold     (walk_hold),
      .bind_valid    (bind_valid),
      .bind_inst     (bind_inst),
      .migr_busy     (migr_busy),
      .epoch_cur     (epoch_cur),
      .fill_req_valid(fill_req_valid),
      .fill_req_op   (fill_req_op),
      .fill_req_ready(fill_req_ready),
      .fill_append   (fill_append),
      .fill_price    (fill_price),
      .fill_qty      (fill_qty),
      .fill_cnt      (fill_cnt),
      .fill_over     (fill_over),
      .fill_end      (fill_end),
      .rescan_busy   (rescan_busy),
      .rescan_waiting(rescan_waiting),
      .rescan_count  (rescan_count),
      .rescan_abort  (rescan_abort)
  );

  // ARRAY AT THE TRACKED PRICES
  wire [3:0] state = u_rescan.state_reg;
  wire [31:0] bound_key = u_rescan.bound_key_reg;
  wire scan_mine = u_rescan.inst_reg == t_inst && u_rescan.side_reg == t_side;
  wire [Levels-1:0] entry_valid = u_rescan.u_collect.u_array.valid_reg;
  wire cut_valid = u_rescan.u_collect.u_array.cut_valid_reg;
  wire [31:0] cut_key = u_rescan.u_collect.u_array.cut_key_reg;
  wire collect_idle = u_rescan.collect_idle;
  wire fill_pop = u_rescan.fill_pop;
  wire [31:0] key_a = side_key(t_side, t_price_a);
  wire [31:0] key_b = side_key(t_side, t_price_b);

  logic has_a;
  logic has_b;
  logic [`OB_BQTY_W-1:0] qty_a;
  logic [`OB_BQTY_W-1:0] qty_b;

  always_comb begin
    has_a = 1'b0;
    has_b = 1'b0;
    qty_a = '0;
    qty_b = '0;
    for (int entry = 0; entry < Levels; entry++) begin
      if (entry_valid[entry] && u_rescan.u_collect.u_array.key_reg[entry] == key_a) begin
        has_a = 1'b1;
        qty_a = u_rescan.u_collect.u_array.qty_reg[entry];
      end
      if (entry_valid[entry] && u_rescan.u_collect.u_array.key_reg[entry] == key_b) begin
        has_b = 1'b1;
        qty_b = u_rescan.u_collect.u_array.qty_reg[entry];
      end
    end
  end

  // The tracked order counts at its price when it is live, the scan is of
  // its side and the price is worse than P. A key at or below the cutoff
  // left a full array for good.
  wire  want_a = t_live && !t_at_b && scan_mine && key_a < bound_key;
  wire  want_b = t_live && t_at_b && scan_mine && key_b < bound_key;
  wire  cut_a = cut_valid && key_a <= cut_key;
  wire  cut_b = cut_valid && key_b <= cut_key;
  wire  exact_a = !scan_mine || cut_a || (want_a ? has_a && qty_a == `OB_BQTY_W'(t_qty) : !has_a);
  wire  exact_b = !scan_mine || cut_b || (want_b ? has_b && qty_b == `OB_BQTY_W'(t_qty) : !has_b);

  // Checked at the lap end, at every fill that appends, and while the
  // fills run with nothing left in the collect queue.
  wire  lap_end = state == StateDrain && collect_idle;
  wire  settled = lap_end || fill_pop || (state == StateFill && collect_idle);

  // While the scan runs, the order counts once its location has been
  // collected: the CAM row read, or the visit of its bucket within the lap.
  wire  tracking = u_rescan.tracking;
  logic t_seen;
  always @(posedge clk) begin
    if (book_rst || !tracking) begin
      t_seen <= 1'b0;
    end else if ((u_rescan.cam_read && t_in_cam) ||
                 (u_rescan.visit_collect && !t_in_cam && t3_bank == t_bank && t3_row == t_row)) begin
      t_seen <= 1'b1;
    end
  end

  wire walk_a = !scan_mine || cut_a || (want_a && t_seen ? has_a && qty_a == `OB_BQTY_W'(t_qty) : !has_a);
  wire walk_b = !scan_mine || cut_b || (want_b && t_seen ? has_b && qty_b == `OB_BQTY_W'(t_qty) : !has_b);

  // PROPERTIES
`ifdef PROVE_WALK
  p_rescan_walk_a :
  assert property (@(posedge clk) book_rst || !(tracking && collect_idle) || walk_a);

  p_rescan_walk_b :
  assert property (@(posedge clk) book_rst || !(tracking && collect_idle) || walk_b);

`endif

`ifdef PROVE_EXACT
  p_rescan_exact_a :
  assert property (@(posedge clk) book_rst || !settled || exact_a);

  p_rescan_exact_b :
  assert property (@(posedge clk) book_rst || !settled || exact_b);

`endif

  // The cutoff moves only when an insert meets a full array.
  logic cut_valid_last;
  logic [31:0] cut_key_last;
  logic full_last;
  always @(posedge clk) begin
    cut_valid_last <= cut_valid;
    cut_key_last <= cut_key;
    full_last <= entry_valid[Levels-1];
  end

  p_rescan_cut_full :
  assert property (@(posedge clk)
      !started || book_rst || !cut_valid || (cut_valid_last && cut_key == cut_key_last) || full_last);

  // Two T3 decisions never meet in one cycle.
  p_one_t3 :
  assert property (@(posedge clk) book_rst || !(at4 && at5));

`ifdef COVER
  // The depth reaches a full lap with the tracked order collected, its
  // changes on either side of its visit, and a fill of its price.
  logic track_before;  // a tracked change in the walk phase before its lap ended
  logic track_counted;  // a tracked change counted by the scan
  always @(posedge clk) begin
    if (book_rst || state == 4'd0) begin
      track_before  <= 1'b0;
      track_counted <= 1'b0;
    end else begin
      if (track_t3 && (state == StateWalk || state == StateCam) && !u_rescan.scanned)
        track_before <= 1'b1;
      if (track_t3 && u_rescan.change_valid) track_counted <= 1'b1;
    end
  end

  c_lap_end_tracked :
  cover property (@(posedge clk) !book_rst && lap_end && (want_a || want_b) && !cut_a && !cut_b);
  c_lap_end_changed_before :
  cover property (@(posedge clk) !book_rst && lap_end && (want_a || want_b) && track_before);
  c_lap_end_changed_after :
  cover property (@(posedge clk) !book_rst && lap_end && (want_a || want_b) && track_counted);
  c_walk_bucket :
  cover property (@(posedge clk)
      !book_rst && tracking && collect_idle && t_seen && !t_in_cam && (want_a || want_b));
  c_cam_same_cycle :
  cover property (@(posedge clk) !book_rst && track_t3 && t_in_cam && u_rescan.cam_read);
  c_fill_tracked :
  cover property (@(posedge clk)
      !book_rst && fill_pop && ((want_a && u_rescan.head_key == key_a) ||
                   (want_b && u_rescan.head_key == key_b)));
  c_fill_after_change :
  cover property (@(posedge clk)
      !book_rst && fill_pop && track_counted && ((want_a && u_rescan.head_key == key_a) ||
                                    (want_b && u_rescan.head_key == key_b)));
`endif

endmodule
