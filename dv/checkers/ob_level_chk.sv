// Level conservation checker, bound at the top level.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_level_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  book_rst,
    // book bus of ob_otab
    input logic                  bk_valid,
    input logic [  `OB_OP_W-1:0] bk_op,
    input logic [ `OB_DEC_W-1:0] bk_info,
    // results of the book path
    input logic                  res_valid,
    input logic                  res_none,
    input logic [`OB_DREC_W-1:0] res_depth,
    input logic                  fault_valid,
    input logic [          15:0] fault_inst,
    // faults of the engines, two cycles after their operation's book stage
    input logic                  hfault_valid,
    input logic [          15:0] hfault_inst,
    // results of the engines, two cycles after their book stage
    input logic                  hres_valid,
    input logic [`OB_DREC_W-1:0] hres_depth,
    // table writes of ob_otab, with the decision of the same operation
    input logic                            dec_valid,
    input logic [            `OB_OP_W-1:0] dec_op,
    input logic [           `OB_DEC_W-1:0] dec_info,
    input logic                            bucket_we,
    input logic [`OB_WAYS*`OB_SLOT_W-1:0] bucket_old,   // RAM row before the write
    input logic [`OB_WAYS*`OB_SLOT_W-1:0] bucket_new,
    input logic                            cam_we,
    input logic [           `OB_CAM_W-1:0] cam_index,
    input logic [          `OB_SLOT_W-1:0] cam_slot,
    input logic                            cam_kill,
    input logic [          `OB_SLOT_INST] cam_kill_inst
);

  localparam int KeyW = 16 + 1 + 32;  // instrument, side, price
  localparam int Changes = 3;

  typedef logic [KeyW-1:0] key_t;

  typedef struct {
    logic                 fill;
    logic                 side;
    logic [15:0]          inst;
    logic [31:0]          seq;
    logic [3:0]           msg_type;
    logic [3:0]           reason;
    logic [`OB_DEC_W-1:0] info;
  } decision_t;

  wire              rst = !rst_n || book_rst;

  // MODEL STATE
  // Sums of the live orders per (instrument, side, price). A cold operation
  // is applied in the cycle its record leaves the book path, so later
  // decisions of the same instrument that are still in flight are not yet
  // counted. An engine's decisions are applied at their book stage, which
  // keeps the sums exact for its records two cycles later and for a book
  // that moves back to the cold path. A fill moves orders between the beyond counters
  // and a kept level, so it changes no sum, and the level of its FILL record
  // must equal the live orders at its price.
  decision_t        pending                  [    $];
  longint           level_qty                [key_t];
  longint           level_count              [key_t];
  bit               faulted                  [logic   [15:0]];

  // TABLE MODEL
  // A slot is live when it is valid and carries the live incarnation of its
  // instrument, which moves at each committed CLEAR or SNAP_BEGIN. The CAM
  // entries are kept here from the write port, because the banked CAM
  // cannot be indexed from a bind.
  logic      [`OB_INC_W-1:0] live_inc  [logic [15:0]];
  logic      [`OB_SLOT_W-1:0] cam_model [logic [`OB_CAM_W-1:0]];
  longint           table_qty                [key_t];
  longint           table_count              [key_t];
  bit               table_bad;
  bit               inc_bad;
  logic      [15:0] table_inst;
  logic      [31:0] table_price;
  longint           table_seen_qty;
  longint           table_seen_count;

  // Results of the last record, held for one cycle for the assertions
  bit               orphan_bad;
  bit               pair_bad;
  bit               kind_bad;
  bit               side_bad;
  bit               sum_bad;
  bit               level_bad;
  logic      [15:0] bad_inst;
  logic      [31:0] bad_seq;
  logic      [31:0] bad_price;
  longint           bad_expected_qty;
  longint           bad_expected_count;
  longint           bad_seen_qty;
  longint           bad_seen_count;

  function automatic key_t make_key(input logic [15:0] inst, input logic side,
                                    input logic [31:0] price);
    return {inst, side, price};
  endfunction

  function automatic logic is_clear(input logic [3:0] msg_type);
    return msg_type == `OB_T_CLEAR || msg_type == `OB_T_SNAP_BEGIN;
  endfunction

  // MODEL UPDATES
  // The first key of the instrument is inserted before the walk, because
  // next() finds nothing from a key that is not in the array.
  task automatic empty_instrument(input logic [15:0] inst);
    key_t key;
    key_t doomed[$];
    key = make_key(inst, 1'b0, 32'd0);
    if (!level_count.exists(key)) level_count[key] = 0;
    do begin
      if (key[KeyW-1-:16] != inst) break;
      doomed.push_back(key);
    end while (level_count.next(
        key
    ) != 0);
    foreach (doomed[n]) begin
      level_count.delete(doomed[n]);
      if (level_qty.exists(doomed[n])) level_qty.delete(doomed[n]);
    end
    faulted.delete(inst);
  endtask

  task automatic add_to_level(input key_t key, input longint count, input longint qty);
    if (!level_count.exists(key)) begin
      level_count[key] = 0;
      level_qty[key]   = 0;
    end
    level_count[key] += count;
    level_qty[key] += qty;
  endtask

  // A level whose count and quantity disagree on being empty, or either
  // below zero, shows decisions that do not add up.
  task automatic settle_level(input key_t key, input logic [15:0] inst);
    if (!level_count.exists(key)) return;
    if (!faulted.exists(
            inst
        ) && (level_count[key] < 0 || level_qty[key] < 0 ||
              (level_count[key] == 0) != (level_qty[key] == 0))) begin
      sum_bad = 1'b1;
      bad_price = key[31:0];
      bad_seen_count = level_count[key];
      bad_seen_qty = level_qty[key];
    end
    if (level_count[key] <= 0) begin
      level_count.delete(key);
      level_qty.delete(key);
    end
  endtask

  task automatic apply_decision(input decision_t d);
    key_t sub_key;
    key_t add_key;
    logic side;
    side = d.info[`OB_DEC_SIDE];
    if (d.fill) return;
    if (d.info[`OB_DEC_FAULT]) faulted[d.inst] = 1'b1;
    if (d.reason != `OB_R_NONE) return;
    if (is_clear(d.msg_type)) begin
      empty_instrument(d.inst);
      return;
    end
    sub_key = make_key(d.inst, side, d.info[`OB_DEC_SUB_PRICE]);
    add_key = make_key(d.inst, side, d.info[`OB_DEC_ADD_PRICE]);
    if (d.info[`OB_DEC_SUB_V])
      add_to_level(sub_key, -longint'(d.info[`OB_DEC_SUB_CNT]), -longint'(d.info[`OB_DEC_SUB_QTY]));
    if (d.info[`OB_DEC_ADD_V])
      add_to_level(add_key, longint'(d.info[`OB_DEC_ADD_CNT]), longint'(d.info[`OB_DEC_ADD_QTY]));
    if (d.info[`OB_DEC_SUB_V]) settle_level(sub_key, d.inst);
    if (d.info[`OB_DEC_ADD_V]) settle_level(add_key, d.inst);
  endtask

  task automatic compare_changes(input decision_t d);
    logic side;
    side = res_depth[`OB_DREC_SIDE];
    if ((d.fill || d.info[`OB_DEC_SUB_V] || d.info[`OB_DEC_ADD_V]) && side != d.side)
      side_bad = 1'b1;
    compare_record(res_depth, d.inst);
  endtask

  task automatic compare_record(input logic [`OB_DREC_W-1:0] depth, input logic [15:0] inst);
    logic [`OB_CHG_W-1:0] change;
    logic side;
    key_t key;
    longint expected_qty;
    longint expected_count;
    side = depth[`OB_DREC_SIDE];
    for (int c = 0; c < Changes; c++) begin
      change = depth[`OB_DREC_CHG0+c*`OB_CHG_W+:`OB_CHG_W];
      if (change[`OB_CHG_OP] != `OB_CHG_NONE) begin
        key = make_key(inst, side, change[`OB_CHG_PRICE]);
        expected_qty = level_qty.exists(key) ? level_qty[key] : 0;
        expected_count = level_count.exists(key) ? level_count[key] : 0;
        if (change[`OB_CHG_OP] == `OB_CHG_DELETE ?
            (expected_count != 0 || change[`OB_CHG_COUNT] != '0 || change[`OB_CHG_QTY] != '0) :
            (expected_count == 0 || longint'(change[`OB_CHG_COUNT]) != expected_count ||
             longint'(change[`OB_CHG_QTY]) != expected_qty)) begin
          level_bad = 1'b1;
          bad_price = change[`OB_CHG_PRICE];
          bad_expected_qty = expected_qty;
          bad_expected_count = expected_count;
          bad_seen_qty = longint'(change[`OB_CHG_QTY]);
          bad_seen_count = longint'(change[`OB_CHG_COUNT]);
        end
      end
    end
  endtask

  function automatic logic slot_live(input logic [`OB_SLOT_W-1:0] slot);
    logic [15:0] inst;
    inst = 16'(slot[`OB_SLOT_INST]);
    return slot[`OB_SLOT_VALID] &&
        slot[`OB_SLOT_INC] == (live_inc.exists(inst) ? live_inc[inst] : '0);
  endfunction

  task automatic table_move(input logic [`OB_SLOT_W-1:0] slot, input longint sign);
    key_t key;
    if (!slot_live(slot)) return;
    key = make_key(16'(slot[`OB_SLOT_INST]), slot[`OB_SLOT_SIDE], slot[`OB_SLOT_PRICE]);
    if (!table_count.exists(key)) begin
      table_count[key] = 0;
      table_qty[key]   = 0;
    end
    table_count[key] += sign;
    table_qty[key] += sign * longint'(slot[`OB_SLOT_QTY]);
  endtask

  task automatic table_expect(input key_t key, input longint count, input longint qty);
    if (!table_count.exists(key)) begin
      table_count[key] = 0;
      table_qty[key]   = 0;
    end
    table_count[key] -= count;
    table_qty[key] -= qty;
  endtask

  // Every bucket and CAM write changes the live orders at each key by the
  // decision of its operation at that key, and by nothing elsewhere.
  task automatic check_table_write();
    key_t key;
    logic side;
    table_qty.delete();
    table_count.delete();
    if (bucket_we) begin
      for (int way = 0; way < `OB_WAYS; way++) begin
        table_move(bucket_old[way*`OB_SLOT_W+:`OB_SLOT_W], -1);
        table_move(bucket_new[way*`OB_SLOT_W+:`OB_SLOT_W], 1);
      end
    end
    if (cam_we) begin
      if (cam_model.exists(cam_index)) table_move(cam_model[cam_index], -1);
      table_move(cam_slot, 1);
    end
    if (dec_valid && dec_info[`OB_DEC_REJ] == `OB_R_NONE) begin
      side = dec_info[`OB_DEC_SIDE];
      if (dec_info[`OB_DEC_SUB_V])
        table_expect(make_key(dec_op[`OB_OP_INST], side, dec_info[`OB_DEC_SUB_PRICE]),
                     -longint'(dec_info[`OB_DEC_SUB_CNT]), -longint'(dec_info[`OB_DEC_SUB_QTY]));
      if (dec_info[`OB_DEC_ADD_V])
        table_expect(make_key(dec_op[`OB_OP_INST], side, dec_info[`OB_DEC_ADD_PRICE]),
                     longint'(dec_info[`OB_DEC_ADD_CNT]), longint'(dec_info[`OB_DEC_ADD_QTY]));
    end
    foreach (table_count[key]) begin
      if (!table_bad && (table_count[key] != 0 || table_qty[key] != 0) &&
          !(dec_valid && dec_info[`OB_DEC_FAULT])) begin
        table_bad = 1'b1;
        table_inst = key[KeyW-1-:16];
        table_price = key[31:0];
        table_seen_count = table_count[key];
        table_seen_qty = table_qty[key];
      end
    end
  endtask

  // The CAM model takes the write ahead of a kill, as the CAM does, and the
  // commit of a CLEAR or SNAP_BEGIN moves the live incarnation. Every other
  // accepted message carries the live incarnation of its instrument, which
  // the proof of the table takes as its input rule. An EPOCH keeps the
  // instrument field of its beat but belongs to no instrument, so it is left
  // out.
  task automatic update_table_model();
    logic [15:0] inst;
    inst = dec_op[`OB_OP_INST];
    if (dec_valid && dec_op[`OB_OP_IS_MSG] && dec_op[`OB_OP_REJ] == `OB_R_NONE &&
        !is_clear(dec_op[`OB_OP_TYPE]) && dec_op[`OB_OP_TYPE] != `OB_T_EPOCH &&
        dec_op[`OB_OP_INC] != (live_inc.exists(inst) ? live_inc[inst] : '0)) begin
      inc_bad = 1'b1;
      table_inst = inst;
    end
    if (cam_we) cam_model[cam_index] = cam_slot;
    if (cam_kill) begin
      foreach (cam_model[index]) begin
        if (!(cam_we && index == cam_index) && cam_model[index][`OB_SLOT_INST] == cam_kill_inst)
          cam_model[index][`OB_SLOT_VALID] = 1'b0;
      end
    end
    if (dec_valid && dec_op[`OB_OP_IS_MSG] && dec_op[`OB_OP_REJ] == `OB_R_NONE &&
        is_clear(dec_op[`OB_OP_TYPE]))
      live_inc[dec_op[`OB_OP_INST]] = dec_op[`OB_OP_INC];
  endtask

  // verilator lint_off BLKSEQ
  // The model is procedural testbench code updated in clock order, so its
  // state is written with blocking assignments.
  always @(posedge clk) begin
    decision_t d;
    bit trusted;
    logic [2:0] kind;
    orphan_bad = 1'b0;
    pair_bad = 1'b0;
    kind_bad = 1'b0;
    side_bad = 1'b0;
    sum_bad = 1'b0;
    level_bad = 1'b0;
    table_bad = 1'b0;
    inc_bad = 1'b0;
    if (rst) begin
      pending.delete();
      level_qty.delete();
      level_count.delete();
      faulted.delete();
      live_inc.delete();
      cam_model.delete();
    end else begin
      // TABLE WRITES
      check_table_write();
      update_table_model();

      // FAULTS OF THE ENGINES
      // A faulted side keeps its fault through an unbind, so its levels are
      // no longer compared once it is back on the cold path. The fault is
      // taken ahead of this cycle's book-stage operations, because a CLEAR
      // of the instrument two cycles behind the faulting one meets it here.
      if (hfault_valid) faulted[hfault_inst] = 1'b1;

      // RESULTS OF THE COLD PATH
      if (res_valid || res_none) begin
        kind = res_depth[`OB_DREC_KIND];
        if (pending.size() == 0) begin
          orphan_bad = 1'b1;
          bad_inst = res_depth[`OB_DREC_INST];
          bad_seq = res_depth[`OB_DREC_SEQ];
        end else begin
          d = pending.pop_front();
          bad_inst = d.inst;
          bad_seq = d.seq;
          if (res_none) begin
            // a fill that appended nothing leaves no record
            if (!d.fill) pair_bad = 1'b1;
          end else begin
            if (res_depth[`OB_DREC_INST] != d.inst || res_depth[`OB_DREC_SEQ] != d.seq)
              pair_bad = 1'b1;
            if (d.fill ? kind != `OB_KIND_FILL :
                (kind == `OB_KIND_REJECT) != (d.reason != `OB_R_NONE) ||
                kind == `OB_KIND_FILL || res_depth[`OB_DREC_REASON] != d.reason)
              kind_bad = 1'b1;
            if (fault_valid) faulted[fault_inst] = 1'b1;
            apply_decision(d);
            trusted = !pair_bad && !faulted.exists(d.inst);
            if (trusted && (kind == `OB_KIND_LEVEL || kind == `OB_KIND_FILL)) begin
              compare_changes(d);
            end
          end
        end
      end

      // RESULTS OF THE ENGINES
      // The decisions of an engine are in the sums from their book stage, and
      // the next operation of the instrument comes no earlier than this cycle
      // and is taken below, so the sums are those after the record's own
      // operation.
      if (hres_valid && (hres_depth[`OB_DREC_KIND] == `OB_KIND_LEVEL ||
                         hres_depth[`OB_DREC_KIND] == `OB_KIND_FILL)) begin
        bad_inst = hres_depth[`OB_DREC_INST];
        bad_seq = hres_depth[`OB_DREC_SEQ];
        if (!faulted.exists(hres_depth[`OB_DREC_INST]))
          compare_record(hres_depth, hres_depth[`OB_DREC_INST]);
      end

      // OPERATIONS AT THE BOOK STAGE
      // One record of each message and fill, queued for the cold path and
      // applied at once for an engine.
      if (bk_valid && (bk_op[`OB_OP_IS_MSG] || bk_op[`OB_OP_KIND] == `OB_K_FILL)) begin
        d.fill = !bk_op[`OB_OP_IS_MSG];
        d.side = d.fill ? bk_op[`OB_OP_SIDE] : bk_info[`OB_DEC_SIDE];
        d.inst = bk_op[`OB_OP_INST];
        d.seq = d.fill ? 32'd0 : bk_op[`OB_OP_SEQ];
        d.msg_type = bk_op[`OB_OP_TYPE];
        d.reason = d.fill ? `OB_R_NONE : (bk_info[`OB_DEC_REJ] != `OB_R_NONE) ?
            bk_info[`OB_DEC_REJ] : bk_op[`OB_OP_REJ];
        d.info = bk_info;
        if (bk_op[`OB_OP_PATH] == `OB_PATH_COLD) pending.push_back(d);
        else apply_decision(d);
      end
    end
  end
  // verilator lint_on BLKSEQ

  // ASSERTIONS
  a_level_orphan :
  assert property (@(posedge clk) disable iff (rst) !orphan_bad)
  else
    $error(
        "ob_level_chk a_level_orphan: record for instrument %0d seq %0d has no decision",
        bad_inst,
        bad_seq
    );

  a_level_pair :
  assert property (@(posedge clk) disable iff (rst) !pair_bad)
  else
    $error(
        "ob_level_chk a_level_pair: record out of decision order at instrument %0d seq %0d",
        bad_inst,
        bad_seq
    );

  a_level_kind :
  assert property (@(posedge clk) disable iff (rst) !kind_bad)
  else
    $error(
        "ob_level_chk a_level_kind: kind or reason differs from the decision, inst %0d seq %0d",
        bad_inst,
        bad_seq
    );

  a_level_side :
  assert property (@(posedge clk) disable iff (rst) !side_bad)
  else
    $error(
        "ob_level_chk a_level_side: record side differs from the order, inst %0d seq %0d",
        bad_inst,
        bad_seq
    );

  a_level_sum :
  assert property (@(posedge clk) disable iff (rst) !sum_bad)
  else
    $error(
        "ob_level_chk a_level_sum: decisions take price %0d of instrument %0d to count %0d qty %0d",
        bad_price,
        bad_inst,
        bad_seen_count,
        bad_seen_qty
    );

  a_level_value :
  assert property (@(posedge clk) disable iff (rst) !level_bad)
  else
    $error(
        "ob_level_chk a_level_value: inst %0d seq %0d price %0d qty %0d count %0d, live %0d %0d",
        bad_inst,
        bad_seq,
        bad_price,
        bad_seen_qty,
        bad_seen_count,
        bad_expected_qty,
        bad_expected_count
    );

  a_level_table :
  assert property (@(posedge clk) disable iff (rst) !table_bad)
  else
    $error(
        "ob_level_chk a_level_table: table write moves inst %0d price %0d by count %0d qty %0d beyond its decision",
        table_inst,
        table_price,
        table_seen_count,
        table_seen_qty
    );

  a_level_inc :
  assert property (@(posedge clk) disable iff (rst) !inc_bad)
  else
    $error(
        "ob_level_chk a_level_inc: message of instrument %0d carries another incarnation than its live one",
        table_inst
    );

  // COVERAGE
  c_level_record :
  cover property (@(posedge clk) disable iff (rst)
      res_valid && res_depth[`OB_DREC_KIND] == `OB_KIND_LEVEL &&
      res_depth[`OB_DREC_CHG0+:2] != `OB_CHG_NONE);
  c_level_clear :
  cover property (@(posedge clk) disable iff (rst)
      res_valid && res_depth[`OB_DREC_KIND] == `OB_KIND_CLEAR);
  c_level_fill :
  cover property (@(posedge clk) disable iff (rst)
      res_valid && res_depth[`OB_DREC_KIND] == `OB_KIND_FILL);

endmodule

/* verilator lint_on UNUSEDSIGNAL */
