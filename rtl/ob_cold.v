// Cold book path: row RAMs, row forwarding, one side datapath and the records.
`include "ob_defs.vh"

module ob_cold (
    input  wire                  clk,
    input  wire                  book_rst,
    input  wire                  phase,
    input  wire                  iss_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The operation buses are shared by every unit, and this one takes only
    // the fields it needs.
    input  wire [  `OB_OP_W-1:0] iss_op,
    input  wire                  dec_valid,
    input  wire [  `OB_OP_W-1:0] dec_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ `OB_DEC_W-1:0] dec_info,
    output wire                  res_valid,
    output wire [`OB_DREC_W-1:0] res_depth,
    output wire                  res_bbo_valid,
    output wire [`OB_BREC_W-1:0] res_bbo,
    output wire                  fault_valid,
    output wire [          15:0] fault_inst,
    output wire                  init_done
);

  localparam integer ROW_W = `OB_ROW_W;
  localparam integer SIDE_W = `OB_SIDE_W;
  localparam integer LVL_W = `OB_LVL_W;
  localparam integer INST_W = `OB_INST_W;
  localparam integer LAST_PUB = (`OB_PUB - 1) * `OB_LVL_W;
  localparam [`OB_LEVEL_W:0] PUB_LEVELS = `OB_PUB;

  // Forwarding sources, one-hot: side result in T5, row registers of T6 and
  // T7, then the RAM read data of bid bank 0, bid bank 1, ask bank 0, ask bank 1.
  localparam integer SRC_T5 = 0;
  localparam integer SRC_T6 = 1;
  localparam integer SRC_T7 = 2;
  localparam integer SRC_BID0 = 3;
  localparam integer SRC_BID1 = 4;
  localparam integer SRC_ASK0 = 5;
  localparam integer SRC_ASK1 = 6;
  localparam integer SRCS = 7;

  localparam integer GROUP_LEVELS = 2;
  localparam integer SEL_GROUPS = (`OB_LEVELS + GROUP_LEVELS - 1) / GROUP_LEVELS;

  // AND-OR PICKERS
  function [LVL_W-1:0] pick_level;
    input [SRCS-1:0] sel;
    input [LVL_W-1:0] src0;
    input [LVL_W-1:0] src1;
    input [LVL_W-1:0] src2;
    input [LVL_W-1:0] src3;
    input [LVL_W-1:0] src4;
    input [LVL_W-1:0] src5;
    input [LVL_W-1:0] src6;
    begin
      pick_level = ({LVL_W{sel[0]}} & src0) | ({LVL_W{sel[1]}} & src1) |
          ({LVL_W{sel[2]}} & src2) | ({LVL_W{sel[3]}} & src3) |
          ({LVL_W{sel[4]}} & src4) | ({LVL_W{sel[5]}} & src5) | ({LVL_W{sel[6]}} & src6);
    end
  endfunction

  function [SIDE_W-1:0] pick_state;
    input [4:0] sel;
    input [SIDE_W-1:0] src0;
    input [SIDE_W-1:0] src1;
    input [SIDE_W-1:0] src2;
    input [SIDE_W-1:0] src3;
    input [SIDE_W-1:0] src4;
    begin
      pick_state = ({SIDE_W{sel[0]}} & src0) | ({SIDE_W{sel[1]}} & src1) |
          ({SIDE_W{sel[2]}} & src2) | ({SIDE_W{sel[3]}} & src3) | ({SIDE_W{sel[4]}} & src4);
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  wire [      15:0] iss_inst = iss_op[`OB_OP_INST];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      15:0] dec_inst = dec_op[`OB_OP_INST];

  // ROW READ PLACEMENT (T1, T2)
  reg               t1_use_reg;
  reg  [INST_W-1:0] t1_inst_reg;
  reg               t2_use_reg;
  reg  [INST_W-1:0] t2_inst_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      t1_use_reg <= 1'b0;
      t2_use_reg <= 1'b0;
    end else begin
      t1_use_reg <= iss_valid && iss_op[`OB_OP_USE_ROW];
      t2_use_reg <= t1_use_reg;
    end
  end

  always @(posedge clk) begin
    t1_inst_reg <= iss_inst[INST_W-1:0];
    t2_inst_reg <= t1_inst_reg;
  end

  // The row ports are registered in ob_cold_rows, so the read is placed one
  // cycle early for the next phase, which is always the inverse of this one.
  wire phase_next = ~phase;
  wire t1_use_next = iss_valid && iss_op[`OB_OP_USE_ROW];
  wire [INST_W-1:0] t1_inst_next = iss_inst[INST_W-1:0];

  wire read_t1_next = t1_use_next && (phase_next == t1_inst_next[0]);
  wire read_t2_next = t1_use_reg && (phase_next == t1_inst_reg[0]);

  wire rd_valid_next = read_t1_next || read_t2_next;
  wire [INST_W-1:0] rd_inst_next = read_t1_next ? t1_inst_next : t1_inst_reg;

  // STAGE TAGS (T4 to T7)
  reg s4_use_reg;
  reg s4_mod_bid_reg;
  reg s4_mod_ask_reg;
  reg s4_clr_reg;
  reg [INST_W-1:0] s4_inst_reg;
  reg s5_use_reg;
  reg s5_mod_bid_reg;
  reg s5_mod_ask_reg;
  reg s5_clr_reg;
  reg [INST_W-1:0] s5_inst_reg;
  reg s6_use_reg;
  reg s6_mod_bid_reg;
  reg s6_mod_ask_reg;
  reg [INST_W-1:0] s6_inst_reg;

  // FORWARD SELECT (T2)
  // The operation in T2 meets the ones now in T4, T5 and T6 when it reaches
  // A1 in T3. The one-hot selects are registered here, so the A1 mux is only
  // an AND-OR behind flops and the tag compares stay off the row path.
  wire match_t4 = t2_use_reg && s4_use_reg && (s4_inst_reg == t2_inst_reg);
  wire match_t5 = t2_use_reg && s5_use_reg && (s5_inst_reg == t2_inst_reg);
  wire match_t6 = t2_use_reg && s6_use_reg && (s6_inst_reg == t2_inst_reg);

  // Neighbouring stages always hold different row banks, so only the
  // operations in T4 and T6 can both match, and the younger one in T4 wins.
  wire bid_hit_t4 = match_t4 && s4_mod_bid_reg;
  wire bid_hit_t5 = match_t5 && s5_mod_bid_reg;
  wire bid_hit_t6 = match_t6 && s6_mod_bid_reg && !bid_hit_t4;
  wire bid_hit_ram = !bid_hit_t4 && !bid_hit_t5 && !bid_hit_t6;

  wire ask_hit_t4 = match_t4 && s4_mod_ask_reg;
  wire ask_hit_t5 = match_t5 && s5_mod_ask_reg;
  wire ask_hit_t6 = match_t6 && s6_mod_ask_reg && !ask_hit_t4;
  wire ask_hit_ram = !ask_hit_t4 && !ask_hit_t5 && !ask_hit_t6;

  wire state_hit_t4 = match_t4;
  wire state_hit_t5 = match_t5;
  wire state_hit_t6 = match_t6 && !match_t4;
  wire state_hit_ram = !match_t4 && !match_t5 && !match_t6;

  wire bank_t2 = t2_inst_reg[0];

  // A clear in T5 forwards as an empty row, which is no source selected.
  wire [SRCS-1:0] bid_sel_next;
  assign bid_sel_next[SRC_T5]   = bid_hit_t4 && !s4_clr_reg;
  assign bid_sel_next[SRC_T6]   = bid_hit_t5;
  assign bid_sel_next[SRC_T7]   = bid_hit_t6;
  assign bid_sel_next[SRC_BID0] = bid_hit_ram && !bank_t2;
  assign bid_sel_next[SRC_BID1] = bid_hit_ram && bank_t2;
  assign bid_sel_next[SRC_ASK0] = 1'b0;
  assign bid_sel_next[SRC_ASK1] = 1'b0;

  wire [SRCS-1:0] ask_sel_next;
  assign ask_sel_next[SRC_T5]   = ask_hit_t4 && !s4_clr_reg;
  assign ask_sel_next[SRC_T6]   = ask_hit_t5;
  assign ask_sel_next[SRC_T7]   = ask_hit_t6;
  assign ask_sel_next[SRC_BID0] = 1'b0;
  assign ask_sel_next[SRC_BID1] = 1'b0;
  assign ask_sel_next[SRC_ASK0] = ask_hit_ram && !bank_t2;
  assign ask_sel_next[SRC_ASK1] = ask_hit_ram && bank_t2;

  wire [4:0] state_sel_next = {
    state_hit_ram && bank_t2, state_hit_ram && !bank_t2, state_hit_t6, state_hit_t5, state_hit_t4
  };

  reg [SRCS-1:0] bid_sel_reg;
  reg [SRCS-1:0] ask_sel_reg;
  reg [4:0] state_sel_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      bid_sel_reg   <= {SRCS{1'b0}};
      ask_sel_reg   <= {SRCS{1'b0}};
      state_sel_reg <= 5'd0;
    end else begin
      bid_sel_reg   <= bid_sel_next;
      ask_sel_reg   <= ask_sel_next;
      state_sel_reg <= state_sel_next;
    end
  end

  // ROW STORE
  wire                wr_valid_next;
  wire [  INST_W-1:0] wr_inst_next;
  wire                wr_bid_row_en_next;
  wire                wr_ask_row_en_next;
  wire [   ROW_W-1:0] wr_row;
  wire [  SIDE_W-1:0] wr_bid_state;
  wire [  SIDE_W-1:0] wr_ask_state;
  wire [ 2*ROW_W-1:0] rd_bid_row;
  wire [ 2*ROW_W-1:0] rd_ask_row;
  wire [2*SIDE_W-1:0] rd_bid_state;
  wire [2*SIDE_W-1:0] rd_ask_state;

  ob_cold_rows u_rows (
      .clk               (clk),
      .book_rst          (book_rst),
      .rd_valid_next     (rd_valid_next),
      .rd_inst_next      (rd_inst_next),
      .wr_valid_next     (wr_valid_next),
      .wr_inst_next      (wr_inst_next),
      .wr_bid_row_en_next(wr_bid_row_en_next),
      .wr_ask_row_en_next(wr_ask_row_en_next),
      .wr_row            (wr_row),
      .wr_bid_state      (wr_bid_state),
      .wr_ask_state      (wr_ask_state),
      .rd_bid_row        (rd_bid_row),
      .rd_ask_row        (rd_ask_row),
      .rd_bid_state      (rd_bid_state),
      .rd_ask_state      (rd_ask_state),
      .init_done         (init_done)
  );

  // A row read in T1 is taken in T3 straight from the RAM output, which holds
  // until the next read of that RAM. A T2 write to the same bank leaves it alone.
  wire [ROW_W-1:0] rd_bid0 = rd_bid_row[0+:ROW_W];
  wire [ROW_W-1:0] rd_bid1 = rd_bid_row[ROW_W+:ROW_W];
  wire [ROW_W-1:0] rd_ask0 = rd_ask_row[0+:ROW_W];
  wire [ROW_W-1:0] rd_ask1 = rd_ask_row[ROW_W+:ROW_W];

  // RESULT REGISTERS OF T6 AND T7
  wire [ROW_W-1:0] side_out_row;
  wire [SIDE_W-1:0] side_out_state;
  reg [ROW_W-1:0] row_t6_reg;
  reg [ROW_W-1:0] row_t7_reg;
  reg [SIDE_W-1:0] s6_bid_state_reg;
  reg [SIDE_W-1:0] s6_ask_state_reg;
  reg [SIDE_W-1:0] s7_bid_state_reg;
  reg [SIDE_W-1:0] s7_ask_state_reg;
  wire [SIDE_W-1:0] res_bid_state;
  wire [SIDE_W-1:0] res_ask_state;

  // A1 (T3)
  wire dec_use = dec_valid && dec_op[`OB_OP_USE_ROW];
  wire [3:0] dec_type = dec_op[`OB_OP_TYPE];
  wire [3:0] dec_rej = dec_info[`OB_DEC_REJ];
  wire dec_side = dec_info[`OB_DEC_SIDE];
  wire dec_accept = dec_use && (dec_rej == `OB_R_NONE);
  wire dec_clear_type = (dec_type == `OB_T_CLEAR) || (dec_type == `OB_T_SNAP_BEGIN);
  wire dec_info_type = (dec_type == `OB_T_SNAP_END) || (dec_type == `OB_T_EPOCH);
  wire dec_clr = dec_accept && dec_clear_type;
  wire dec_act = dec_accept && !dec_clear_type && !dec_info_type;

  // A1 ROW SELECT
  // Every pair of levels has its own copy of the select flops, so the side
  // mux and the AND-OR sit behind a small fan-out. The copies are marked keep
  // because synthesis would merge them otherwise.
  wire [ROW_W-1:0] act_row;

  genvar group;
  genvar level;
  generate
    for (group = 0; group < SEL_GROUPS; group = group + 1) begin : g_act_group
      reg [SRCS-1:0] bid_sel_copy_reg;
      reg [SRCS-1:0] ask_sel_copy_reg;

      (* keep *)
      always @(posedge clk) begin
        if (book_rst) begin
          bid_sel_copy_reg <= {SRCS{1'b0}};
          ask_sel_copy_reg <= {SRCS{1'b0}};
        end else begin
          bid_sel_copy_reg <= bid_sel_next;
          ask_sel_copy_reg <= ask_sel_next;
        end
      end

      wire [SRCS-1:0] act_sel = dec_side ? ask_sel_copy_reg : bid_sel_copy_reg;

      for (
          level = group * GROUP_LEVELS;
          level < `OB_LEVELS && level < (group + 1) * GROUP_LEVELS;
          level = level + 1
      ) begin : g_act_level
        assign act_row[level*LVL_W+:LVL_W] = pick_level(
            act_sel,
            side_out_row[level*LVL_W+:LVL_W],
            row_t6_reg[level*LVL_W+:LVL_W],
            row_t7_reg[level*LVL_W+:LVL_W],
            rd_bid0[level*LVL_W+:LVL_W],
            rd_bid1[level*LVL_W+:LVL_W],
            rd_ask0[level*LVL_W+:LVL_W],
            rd_ask1[level*LVL_W+:LVL_W]
        );
      end
    end
  endgenerate

  wire [LVL_W-1:0] bid_best_in = pick_level(
      bid_sel_reg,
      side_out_row[0+:LVL_W],
      row_t6_reg[0+:LVL_W],
      row_t7_reg[0+:LVL_W],
      rd_bid0[0+:LVL_W],
      rd_bid1[0+:LVL_W],
      rd_ask0[0+:LVL_W],
      rd_ask1[0+:LVL_W]
  );
  wire [LVL_W-1:0] ask_best_in = pick_level(
      ask_sel_reg,
      side_out_row[0+:LVL_W],
      row_t6_reg[0+:LVL_W],
      row_t7_reg[0+:LVL_W],
      rd_bid0[0+:LVL_W],
      rd_bid1[0+:LVL_W],
      rd_ask0[0+:LVL_W],
      rd_ask1[0+:LVL_W]
  );
  // Only the count of the last published level is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LVL_W-1:0] bid_last_in = pick_level(
      bid_sel_reg,
      side_out_row[LAST_PUB+:LVL_W],
      row_t6_reg[LAST_PUB+:LVL_W],
      row_t7_reg[LAST_PUB+:LVL_W],
      rd_bid0[LAST_PUB+:LVL_W],
      rd_bid1[LAST_PUB+:LVL_W],
      rd_ask0[LAST_PUB+:LVL_W],
      rd_ask1[LAST_PUB+:LVL_W]
  );
  wire [LVL_W-1:0] ask_last_in = pick_level(
      ask_sel_reg,
      side_out_row[LAST_PUB+:LVL_W],
      row_t6_reg[LAST_PUB+:LVL_W],
      row_t7_reg[LAST_PUB+:LVL_W],
      rd_bid0[LAST_PUB+:LVL_W],
      rd_bid1[LAST_PUB+:LVL_W],
      rd_ask0[LAST_PUB+:LVL_W],
      rd_ask1[LAST_PUB+:LVL_W]
  );
  /* verilator lint_on UNUSEDSIGNAL */

  wire [SIDE_W-1:0] bid_state_in = pick_state(
      state_sel_reg,
      res_bid_state,
      s6_bid_state_reg,
      s7_bid_state_reg,
      rd_bid_state[0+:SIDE_W],
      rd_bid_state[SIDE_W+:SIDE_W]
  );
  wire [SIDE_W-1:0] ask_state_in = pick_state(
      state_sel_reg,
      res_ask_state,
      s6_ask_state_reg,
      s7_ask_state_reg,
      rd_ask_state[0+:SIDE_W],
      rd_ask_state[SIDE_W+:SIDE_W]
  );

  wire bid_dinc_in = (bid_last_in[`OB_LVL_COUNT] == 16'd0) &&
      (bid_state_in[`OB_SIDE_BCNT] != {`OB_BCNT_W{1'b0}});
  wire ask_dinc_in = (ask_last_in[`OB_LVL_COUNT] == 16'd0) &&
      (ask_state_in[`OB_SIDE_BCNT] != {`OB_BCNT_W{1'b0}});

  // SIDE DATAPATH (A1 to A3)
  wire side_out_valid;
  wire [`OB_CHG_W-1:0] side_out_chg0;
  wire [`OB_CHG_W-1:0] side_out_chg1;
  wire [`OB_CHG_W-1:0] side_out_chg2;
  wire [`OB_LEVEL_W:0] side_out_kept;
  wire side_out_fault;

  ob_side u_side (
      .clk         (clk),
      .book_rst    (book_rst),
      .in_valid    (dec_act),
      .in_side     (dec_side),
      .in_clear    (1'b0),
      .in_row      (act_row),
      .in_state    (dec_side ? ask_state_in : bid_state_in),
      .in_sub_v    (dec_info[`OB_DEC_SUB_V]),
      .in_sub_price(dec_info[`OB_DEC_SUB_PRICE]),
      .in_sub_qty  (dec_info[`OB_DEC_SUB_QTY]),
      .in_sub_cnt  (dec_info[`OB_DEC_SUB_CNT]),
      .in_add_v    (dec_info[`OB_DEC_ADD_V]),
      .in_add_price(dec_info[`OB_DEC_ADD_PRICE]),
      .in_add_qty  (dec_info[`OB_DEC_ADD_QTY]),
      .in_add_cnt  (dec_info[`OB_DEC_ADD_CNT]),
      .out_valid   (side_out_valid),
      .out_row     (side_out_row),
      .out_state   (side_out_state),
      .out_chg0    (side_out_chg0),
      .out_chg1    (side_out_chg1),
      .out_chg2    (side_out_chg2),
      .out_kept    (side_out_kept),
      .out_fault   (side_out_fault)
  );

  // OPERATION PIPE (T4, T5)
  reg              s4_msg_reg;
  reg              s4_act_reg;
  reg              s4_fault_reg;
  reg              s4_side_reg;
  reg              s4_stale_reg;
  reg [       3:0] s4_type_reg;
  reg [       3:0] s4_rej_reg;
  reg [       3:0] s4_chan_reg;
  reg [      15:0] s4_inst16_reg;
  reg [      15:0] s4_epoch_reg;
  reg [      31:0] s4_seq_reg;
  reg [SIDE_W-1:0] s4_bid_state_reg;
  reg [SIDE_W-1:0] s4_ask_state_reg;
  reg [ LVL_W-1:0] s4_bid_best_reg;
  reg [ LVL_W-1:0] s4_ask_best_reg;
  reg              s4_bid_dinc_reg;
  reg              s4_ask_dinc_reg;

  reg              s5_msg_reg;
  reg              s5_act_reg;
  reg              s5_fault_reg;
  reg              s5_side_reg;
  reg              s5_stale_reg;
  reg [       3:0] s5_type_reg;
  reg [       3:0] s5_rej_reg;
  reg [       3:0] s5_chan_reg;
  reg [      15:0] s5_inst16_reg;
  reg [      15:0] s5_epoch_reg;
  reg [      31:0] s5_seq_reg;
  reg [SIDE_W-1:0] s5_bid_state_reg;
  reg [SIDE_W-1:0] s5_ask_state_reg;
  reg [ LVL_W-1:0] s5_bid_best_reg;
  reg [ LVL_W-1:0] s5_ask_best_reg;
  reg              s5_bid_dinc_reg;
  reg              s5_ask_dinc_reg;
  reg              s5_crossed_reg;
  reg              s5_locked_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      s4_msg_reg     <= 1'b0;
      s4_use_reg     <= 1'b0;
      s4_act_reg     <= 1'b0;
      s4_clr_reg     <= 1'b0;
      s4_mod_bid_reg <= 1'b0;
      s4_mod_ask_reg <= 1'b0;
      s4_fault_reg   <= 1'b0;
      s5_msg_reg     <= 1'b0;
      s5_use_reg     <= 1'b0;
      s5_act_reg     <= 1'b0;
      s5_clr_reg     <= 1'b0;
      s5_mod_bid_reg <= 1'b0;
      s5_mod_ask_reg <= 1'b0;
      s5_fault_reg   <= 1'b0;
    end else begin
      s4_msg_reg     <= dec_valid && dec_op[`OB_OP_IS_MSG];
      s4_use_reg     <= dec_use;
      s4_act_reg     <= dec_act;
      s4_clr_reg     <= dec_clr;
      s4_mod_bid_reg <= dec_clr || (dec_act && !dec_side);
      s4_mod_ask_reg <= dec_clr || (dec_act && dec_side);
      s4_fault_reg   <= dec_valid && dec_info[`OB_DEC_FAULT];
      s5_msg_reg     <= s4_msg_reg;
      s5_use_reg     <= s4_use_reg;
      s5_act_reg     <= s4_act_reg;
      s5_clr_reg     <= s4_clr_reg;
      s5_mod_bid_reg <= s4_mod_bid_reg;
      s5_mod_ask_reg <= s4_mod_ask_reg;
      s5_fault_reg   <= s4_fault_reg;
    end
  end

  always @(posedge clk) begin
    s4_inst_reg      <= dec_inst[INST_W-1:0];
    s4_side_reg      <= dec_side;
    s4_stale_reg     <= dec_op[`OB_OP_STALE];
    s4_type_reg      <= dec_type;
    s4_rej_reg       <= dec_rej;
    s4_chan_reg      <= dec_op[`OB_OP_CHAN];
    s4_inst16_reg    <= dec_inst;
    s4_epoch_reg     <= dec_op[`OB_OP_EPOCH];
    s4_seq_reg       <= dec_op[`OB_OP_SEQ];
    s4_bid_state_reg <= bid_state_in;
    s4_ask_state_reg <= ask_state_in;
    s4_bid_best_reg  <= bid_best_in;
    s4_ask_best_reg  <= ask_best_in;
    s4_bid_dinc_reg  <= bid_dinc_in;
    s4_ask_dinc_reg  <= ask_dinc_in;

    s5_inst_reg      <= s4_inst_reg;
    s5_side_reg      <= s4_side_reg;
    s5_stale_reg     <= s4_stale_reg;
    s5_type_reg      <= s4_type_reg;
    s5_rej_reg       <= s4_rej_reg;
    s5_chan_reg      <= s4_chan_reg;
    s5_inst16_reg    <= s4_inst16_reg;
    s5_epoch_reg     <= s4_epoch_reg;
    s5_seq_reg       <= s4_seq_reg;
    s5_bid_state_reg <= s4_bid_state_reg;
    s5_ask_state_reg <= s4_ask_state_reg;
    s5_bid_best_reg  <= s4_bid_best_reg;
    s5_ask_best_reg  <= s4_ask_best_reg;
    s5_bid_dinc_reg  <= s4_bid_dinc_reg;
    s5_ask_dinc_reg  <= s4_ask_dinc_reg;
  end

  // Old crossed and locked are taken in T4, out of the A1 cycle.
  wire s4_bid_v = (s4_bid_best_reg[`OB_LVL_COUNT] != 16'd0);
  wire s4_ask_v = (s4_ask_best_reg[`OB_LVL_COUNT] != 16'd0);
  wire [31:0] s4_bid_price = s4_bid_best_reg[`OB_LVL_PRICE];
  wire [31:0] s4_ask_price = s4_ask_best_reg[`OB_LVL_PRICE];

  always @(posedge clk) begin
    s5_crossed_reg <= s4_bid_v && s4_ask_v && (s4_bid_price > s4_ask_price);
    s5_locked_reg  <= s4_bid_v && s4_ask_v && (s4_bid_price == s4_ask_price);
  end

  // RESULT (T5)
  wire acted_bid = s5_act_reg && !s5_side_reg;
  wire acted_ask = s5_act_reg && s5_side_reg;
  wire side_dinc = (side_out_kept < PUB_LEVELS) &&
      (side_out_state[`OB_SIDE_BCNT] != {`OB_BCNT_W{1'b0}});

  localparam [SIDE_W-1:0] CLEAR_MASK = {{(SIDE_W - 1) {1'b0}}, 1'b1} << `OB_SIDE_PSTALE;

  reg [SIDE_W-1:0] new_bid_state;
  reg [SIDE_W-1:0] new_ask_state;
  reg [ LVL_W-1:0] new_bid_best;
  reg [ LVL_W-1:0] new_ask_best;
  reg              new_bid_dinc;
  reg              new_ask_dinc;

  always @(*) begin
    if (s5_clr_reg) begin
      new_bid_state = s5_bid_state_reg & CLEAR_MASK;
      new_bid_best  = {LVL_W{1'b0}};
      new_bid_dinc  = 1'b0;
    end else if (acted_bid) begin
      new_bid_state = side_out_state;
      new_bid_best  = side_out_row[0+:LVL_W];
      new_bid_dinc  = side_dinc;
    end else begin
      new_bid_state = s5_bid_state_reg;
      new_bid_best  = s5_bid_best_reg;
      new_bid_dinc  = s5_bid_dinc_reg;
    end
  end

  always @(*) begin
    if (s5_clr_reg) begin
      new_ask_state = s5_ask_state_reg & CLEAR_MASK;
      new_ask_best  = {LVL_W{1'b0}};
      new_ask_dinc  = 1'b0;
    end else if (acted_ask) begin
      new_ask_state = side_out_state;
      new_ask_best  = side_out_row[0+:LVL_W];
      new_ask_dinc  = side_dinc;
    end else begin
      new_ask_state = s5_ask_state_reg;
      new_ask_best  = s5_ask_best_reg;
      new_ask_dinc  = s5_ask_dinc_reg;
    end
  end

  wire new_stale = s5_stale_reg || new_bid_state[`OB_SIDE_FAULT] || new_ask_state[`OB_SIDE_FAULT];
  wire published = s5_msg_reg && s5_use_reg && (s5_rej_reg == `OB_R_NONE);

  // The bid state keeps the stale bit of the last m_bbo state in PSTALE.
  reg [SIDE_W-1:0] bid_state_pstale;
  always @(*) begin
    bid_state_pstale = new_bid_state;
    if (published) begin
      bid_state_pstale[`OB_SIDE_PSTALE] = new_stale;
    end
  end

  assign res_bid_state = bid_state_pstale;
  assign res_ask_state = new_ask_state;

  // T6 AND T7 REGISTERS
  always @(posedge clk) begin
    if (book_rst) begin
      s6_use_reg     <= 1'b0;
      s6_mod_bid_reg <= 1'b0;
      s6_mod_ask_reg <= 1'b0;
    end else begin
      s6_use_reg     <= s5_use_reg;
      s6_mod_bid_reg <= s5_mod_bid_reg;
      s6_mod_ask_reg <= s5_mod_ask_reg;
    end
  end

  always @(posedge clk) begin
    s6_inst_reg      <= s5_inst_reg;
    s6_bid_state_reg <= res_bid_state;
    s6_ask_state_reg <= res_ask_state;
    s7_bid_state_reg <= s6_bid_state_reg;
    s7_ask_state_reg <= s6_ask_state_reg;
  end

  // A clear loads an empty row, so T6 and T7 need no separate clear flag.
  always @(posedge clk) begin
    if (s5_clr_reg) begin
      row_t6_reg <= {ROW_W{1'b0}};
    end else if (s5_act_reg) begin
      row_t6_reg <= side_out_row;
    end
    if (s6_mod_bid_reg || s6_mod_ask_reg) begin
      row_t7_reg <= row_t6_reg;
    end
  end

  // ROW WRITE (T5 or T6)
  // Placed one cycle early like the read, from the operations about to enter T5 and T6.
  wire write_t5_next = s4_use_reg && (phase_next != s4_inst_reg[0]);
  wire write_t6_next = s5_use_reg && (phase_next != s5_inst_reg[0]);

  assign wr_valid_next = write_t5_next || write_t6_next;
  assign wr_inst_next = write_t5_next ? s4_inst_reg : s5_inst_reg;
  assign wr_bid_row_en_next = write_t5_next ? s4_mod_bid_reg : s5_mod_bid_reg;
  assign wr_ask_row_en_next = write_t5_next ? s4_mod_ask_reg : s5_mod_ask_reg;

  reg write_t5_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      write_t5_reg <= 1'b0;
    end else begin
      write_t5_reg <= write_t5_next;
    end
  end

  wire write_t5 = write_t5_reg;

  assign wr_row = write_t5 ? (s5_clr_reg ? {ROW_W{1'b0}} : side_out_row) : row_t6_reg;
  assign wr_bid_state = write_t5 ? res_bid_state : s6_bid_state_reg;
  assign wr_ask_state = write_t5 ? res_ask_state : s6_ask_state_reg;

  // RECORDS
  ob_cold_record u_record (
      .clk           (clk),
      .book_rst      (book_rst),
      .in_msg        (s5_msg_reg),
      .in_row_op     (s5_use_reg),
      .in_dec_fault  (s5_fault_reg),
      .in_type       (s5_type_reg),
      .in_reason     (s5_rej_reg),
      .in_chan       (s5_chan_reg),
      .in_inst       (s5_inst16_reg),
      .in_epoch      (s5_epoch_reg),
      .in_seq        (s5_seq_reg),
      .in_side       (s5_side_reg),
      .in_level_v    (side_out_valid),
      .in_chg0       (side_out_chg0),
      .in_chg1       (side_out_chg1),
      .in_chg2       (side_out_chg2),
      .in_side_fault (side_out_valid && side_out_fault),
      .in_old_bid    (s5_bid_best_reg),
      .in_old_ask    (s5_ask_best_reg),
      .in_old_crossed(s5_crossed_reg),
      .in_old_locked (s5_locked_reg),
      .in_old_dinc   (s5_bid_dinc_reg || s5_ask_dinc_reg),
      .in_old_stale  (s5_bid_state_reg[`OB_SIDE_PSTALE]),
      .in_new_bid    (new_bid_best),
      .in_new_ask    (new_ask_best),
      .in_new_dinc   (new_bid_dinc || new_ask_dinc),
      .in_new_stale  (new_stale),
      .res_valid     (res_valid),
      .res_depth     (res_depth),
      .res_bbo_valid (res_bbo_valid),
      .res_bbo       (res_bbo),
      .fault_valid   (fault_valid),
      .fault_inst    (fault_inst)
  );

endmodule
