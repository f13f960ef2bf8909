// Cold book path: row RAMs, row forwarding, one side datapath and the records.
`include "ob_defs.vh"

module ob_cold (
    input  wire                  clk,
    input  wire                  book_rst,
    input  wire                    phase,
    input  wire                    iss_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The operation buses are shared by every unit, and this one takes only
    // the fields it needs.
    input  wire [    `OB_OP_W-1:0] iss_op,
    input  wire                    bk_valid,
    input  wire [    `OB_OP_W-1:0] bk_op,
    // Decision bits that the book path does not know pass it untouched.
    input  wire [   `OB_DEC_W-1:0] bk_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    fill_append,
    input  wire [            31:0] fill_price,
    input  wire [            31:0] fill_qty,
    input  wire [            15:0] fill_cnt,
    input  wire                    fill_over,
    input  wire                    fill_end,
    output wire                    res_valid,
    output wire                    res_none,
    output wire [  `OB_DREC_W-1:0] res_depth,
    output wire                    res_bbo_valid,
    output wire [  `OB_BREC_W-1:0] res_bbo,
    output wire                    fault_valid,
    output wire [            15:0] fault_inst,
    output wire [ `OB_CAUSES-1:0] fault_cause,
    output wire                    rpt_valid,
    output wire [  `OB_INST_W-1:0] rpt_inst,
    output wire                    rpt_side,
    output wire                    rpt_acted,
    output wire                    rpt_request,
    output wire [   `OB_LEVEL_W:0] rpt_kept,
    output wire                    rpt_beyond,
    output wire [            31:0] rpt_bound,
    output wire                    rpt_fill,
    output wire                    rpt_fill_done,
    output wire                    load_valid,
    output wire [`OB_ENGINE_W-1:0] load_engine,
    output wire [   `OB_ROW_W-1:0] load_bid_row,
    output wire [   `OB_ROW_W-1:0] load_ask_row,
    output wire [  `OB_SIDE_W-1:0] load_bid_state,
    output wire [  `OB_SIDE_W-1:0] load_ask_state,
    input  wire                    unload_valid,
    input  wire [   `OB_ROW_W-1:0] unload_bid_row,
    input  wire [   `OB_ROW_W-1:0] unload_ask_row,
    input  wire [  `OB_SIDE_W-1:0] unload_bid_state,
    input  wire [  `OB_SIDE_W-1:0] unload_ask_state,
    output wire                    init_done
);

  localparam integer ROW_W = `OB_ROW_W;
  localparam integer SIDE_W = `OB_SIDE_W;
  localparam integer LVL_W = `OB_LVL_W;
  localparam integer INST_W = `OB_INST_W;
  localparam integer PATH_LSB = (0 ? `OB_OP_PATH);
  localparam integer LAST_PUB = (`OB_PUB - 1) * `OB_LVL_W;
  localparam [`OB_LEVEL_W:0] PUB_LEVELS = `OB_PUB;

  // Forwarding sources, one-hot: side result in B0+2, row registers of B0+3
  // and B0+4, then the RAM read data of bid bank 0, bid bank 1, ask bank 0,
  // ask bank 1.
  localparam integer SRC_B2 = 0;
  localparam integer SRC_B3 = 1;
  localparam integer SRC_B4 = 2;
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

  // OPERATION CLASSES
  // Rows are used by cold messages and by copies. A message on an engine
  // passes the cold path without touching it.
  /* verilator lint_off UNUSEDSIGNAL */
  function row_user;
    input [`OB_OP_W-1:0] op;
    begin
      row_user = op[`OB_OP_USE_ROW] && (!op[`OB_OP_IS_MSG] || (op[`OB_OP_PATH] == `OB_PATH_COLD));
    end
  endfunction

  wire [15:0] iss_inst = iss_op[`OB_OP_INST];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] bk_inst = bk_op[`OB_OP_INST];

  // FRAME TRACKING (F+1 TO F+3)
  reg               f1_use_reg;
  reg  [INST_W-1:0] f1_inst_reg;
  reg               f2_use_reg;
  reg  [INST_W-1:0] f2_inst_reg;
  reg               f3_use_reg;
  reg  [INST_W-1:0] f3_inst_reg;

  wire iss_use = iss_valid && row_user(iss_op);

  always @(posedge clk) begin
    if (book_rst) begin
      f1_use_reg <= 1'b0;
      f2_use_reg <= 1'b0;
      f3_use_reg <= 1'b0;
    end else begin
      f1_use_reg <= iss_use;
      f2_use_reg <= f1_use_reg;
      f3_use_reg <= f2_use_reg;
    end
  end

  always @(posedge clk) begin
    f1_inst_reg <= iss_inst[INST_W-1:0];
    f2_inst_reg <= f1_inst_reg;
    f3_inst_reg <= f2_inst_reg;
  end

  // ROW READ PLACEMENT (F+2, F+3)
  // The row port controls are registered twice before the access, once in
  // ob_cold_rows and once in the RAM wrappers, so the read is placed two
  // cycles early from the operations about to enter F+1 and F+2. The phase
  // only toggles, so the phase of the access is the phase now.
  wire read_f2_early = iss_use && (phase == iss_inst[0]);
  wire read_f3_early = f1_use_reg && (phase == f1_inst_reg[0]);

  wire rd_valid_early = read_f2_early || read_f3_early;
  wire [INST_W-1:0] rd_inst_early = read_f2_early ? iss_inst[INST_W-1:0] : f1_inst_reg;

  // STAGE TAGS (B0+1 TO B0+4)
  reg b1_use_reg;
  reg b1_write_reg;
  reg b1_copy_reg;
  reg b1_unbind_reg;
  reg b1_mod_bid_reg;
  reg b1_mod_ask_reg;
  reg b1_clr_reg;
  reg [INST_W-1:0] b1_inst_reg;
  reg b2_use_reg;
  reg b2_write_reg;
  reg b2_copy_reg;
  reg b2_unbind_reg;
  reg b2_mod_bid_reg;
  reg b2_mod_ask_reg;
  reg b2_clr_reg;
  reg [INST_W-1:0] b2_inst_reg;
  reg b3_use_reg;
  reg b3_copy_reg;
  reg b3_mod_bid_reg;
  reg b3_mod_ask_reg;
  reg [INST_W-1:0] b3_inst_reg;

  // FORWARD SELECT (F+3)
  // The operation in F+3 meets the ones now in B0+1, B0+2 and B0+3 when it
  // reaches A1 in B0. The one-hot selects are registered here, so the A1 mux
  // is only an AND-OR behind flops and the tag compares stay off the row
  // path. A copy never forwards, because its instrument has nothing else in
  // flight.
  wire match_b1 = f3_use_reg && b1_use_reg && !b1_copy_reg && (b1_inst_reg == f3_inst_reg);
  wire match_b2 = f3_use_reg && b2_use_reg && !b2_copy_reg && (b2_inst_reg == f3_inst_reg);
  wire match_b3 = f3_use_reg && b3_use_reg && !b3_copy_reg && (b3_inst_reg == f3_inst_reg);

  // Neighbouring stages always hold different row banks, so only the
  // operations in B0+1 and B0+3 can both match, and the younger one wins.
  wire bid_hit_b1 = match_b1 && b1_mod_bid_reg;
  wire bid_hit_b2 = match_b2 && b2_mod_bid_reg;
  wire bid_hit_b3 = match_b3 && b3_mod_bid_reg && !bid_hit_b1;
  wire bid_hit_ram = !bid_hit_b1 && !bid_hit_b2 && !bid_hit_b3;

  wire ask_hit_b1 = match_b1 && b1_mod_ask_reg;
  wire ask_hit_b2 = match_b2 && b2_mod_ask_reg;
  wire ask_hit_b3 = match_b3 && b3_mod_ask_reg && !ask_hit_b1;
  wire ask_hit_ram = !ask_hit_b1 && !ask_hit_b2 && !ask_hit_b3;

  wire state_hit_b1 = match_b1;
  wire state_hit_b2 = match_b2;
  wire state_hit_b3 = match_b3 && !match_b1;
  wire state_hit_ram = !match_b1 && !match_b2 && !match_b3;

  wire bank_f3 = f3_inst_reg[0];

  // A clear in B0+2 forwards as an empty row, which is no source selected.
  wire [SRCS-1:0] bid_sel_next;
  assign bid_sel_next[SRC_B2]   = bid_hit_b1 && !b1_clr_reg;
  assign bid_sel_next[SRC_B3]   = bid_hit_b2;
  assign bid_sel_next[SRC_B4]   = bid_hit_b3;
  assign bid_sel_next[SRC_BID0] = bid_hit_ram && !bank_f3;
  assign bid_sel_next[SRC_BID1] = bid_hit_ram && bank_f3;
  assign bid_sel_next[SRC_ASK0] = 1'b0;
  assign bid_sel_next[SRC_ASK1] = 1'b0;

  wire [SRCS-1:0] ask_sel_next;
  assign ask_sel_next[SRC_B2]   = ask_hit_b1 && !b1_clr_reg;
  assign ask_sel_next[SRC_B3]   = ask_hit_b2;
  assign ask_sel_next[SRC_B4]   = ask_hit_b3;
  assign ask_sel_next[SRC_BID0] = 1'b0;
  assign ask_sel_next[SRC_BID1] = 1'b0;
  assign ask_sel_next[SRC_ASK0] = ask_hit_ram && !bank_f3;
  assign ask_sel_next[SRC_ASK1] = ask_hit_ram && bank_f3;

  wire [4:0] state_sel_next = {
    state_hit_ram && bank_f3, state_hit_ram && !bank_f3, state_hit_b3, state_hit_b2, state_hit_b1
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
  wire                wr_valid_early;
  wire [  INST_W-1:0] wr_inst_early;
  wire                wr_bid_row_en_early;
  wire                wr_ask_row_en_early;
  wire [   ROW_W-1:0] wr_bid_row;
  wire [   ROW_W-1:0] wr_ask_row;
  wire [  SIDE_W-1:0] wr_bid_state;
  wire [  SIDE_W-1:0] wr_ask_state;
  wire [ 2*ROW_W-1:0] rd_bid_row;
  wire [ 2*ROW_W-1:0] rd_ask_row;
  wire [2*SIDE_W-1:0] rd_bid_state;
  wire [2*SIDE_W-1:0] rd_ask_state;

  ob_cold_rows u_rows (
      .clk                (clk),
      .book_rst           (book_rst),
      .rd_valid_early     (rd_valid_early),
      .rd_inst_early      (rd_inst_early),
      .wr_valid_early     (wr_valid_early),
      .wr_inst_early      (wr_inst_early),
      .wr_bid_row_en_early(wr_bid_row_en_early),
      .wr_ask_row_en_early(wr_ask_row_en_early),
      .wr_bid_row         (wr_bid_row),
      .wr_ask_row         (wr_ask_row),
      .wr_bid_state       (wr_bid_state),
      .wr_ask_state       (wr_ask_state),
      .rd_bid_row         (rd_bid_row),
      .rd_ask_row         (rd_ask_row),
      .rd_bid_state       (rd_bid_state),
      .rd_ask_state       (rd_ask_state),
      .init_done          (init_done)
  );

  // A row read in F+2 is taken in B0 straight from the RAM output, which holds
  // until the next read of that RAM. A write to the same bank in F+3 leaves it
  // alone.
  wire [ROW_W-1:0] rd_bid0 = rd_bid_row[0+:ROW_W];
  wire [ROW_W-1:0] rd_bid1 = rd_bid_row[ROW_W+:ROW_W];
  wire [ROW_W-1:0] rd_ask0 = rd_ask_row[0+:ROW_W];
  wire [ROW_W-1:0] rd_ask1 = rd_ask_row[ROW_W+:ROW_W];

  // RESULT REGISTERS OF B0+3 AND B0+4
  wire [ROW_W-1:0] side_out_row;
  wire [SIDE_W-1:0] side_out_state;
  reg [ROW_W-1:0] row_b3_reg;
  reg [ROW_W-1:0] row_b4_reg;
  reg [SIDE_W-1:0] b3_bid_state_reg;
  reg [SIDE_W-1:0] b3_ask_state_reg;
  reg [SIDE_W-1:0] b4_bid_state_reg;
  reg [SIDE_W-1:0] b4_ask_state_reg;
  wire [SIDE_W-1:0] res_bid_state;
  wire [SIDE_W-1:0] res_ask_state;

  // A1 (B0)
  wire bk_use = bk_valid && row_user(bk_op);
  wire bk_msg = bk_valid && bk_op[`OB_OP_IS_MSG] && (bk_op[`OB_OP_PATH] == `OB_PATH_COLD);
  wire bk_copy = bk_use && !bk_op[`OB_OP_IS_MSG] && (bk_op[`OB_OP_KIND] == `OB_K_COPY);
  wire [3:0] bk_type = bk_op[`OB_OP_TYPE];
  wire bk_bind = bk_copy && (bk_type == `OB_COPY_BIND);
  wire bk_unbind = bk_copy && (bk_type == `OB_COPY_UNBIND);
  wire [3:0] bk_rej = bk_info[`OB_DEC_REJ];
  wire bk_side = bk_info[`OB_DEC_SIDE];
  wire bk_accept = bk_use && bk_msg && (bk_rej == `OB_R_NONE);
  wire bk_clear_type = (bk_type == `OB_T_CLEAR) || (bk_type == `OB_T_SNAP_BEGIN);
  wire bk_info_type = (bk_type == `OB_T_SNAP_END) || (bk_type == `OB_T_EPOCH);
  wire bk_clr = bk_accept && bk_clear_type;

  // A fill names its side in the decision, which ob_otab copies from the
  // operation for every operation without table work.
  wire bk_fill = bk_use && !bk_op[`OB_OP_IS_MSG] && (bk_op[`OB_OP_KIND] == `OB_K_FILL);
  wire bk_act = (bk_accept && !bk_clear_type && !bk_info_type) || bk_fill;
  wire bk_write = (bk_use && bk_msg) || bk_unbind || bk_fill;
  wire bk_mod_bid = bk_clr || (bk_act && !bk_side);
  wire bk_mod_ask = bk_clr || (bk_act && bk_side);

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

      wire [SRCS-1:0] act_sel = bk_side ? ask_sel_copy_reg : bid_sel_copy_reg;

      for (
          level = group * GROUP_LEVELS;
          level < `OB_LEVELS && level < (group + 1) * GROUP_LEVELS;
          level = level + 1
      ) begin : g_act_level
        assign act_row[level*LVL_W+:LVL_W] = pick_level(
            act_sel,
            side_out_row[level*LVL_W+:LVL_W],
            row_b3_reg[level*LVL_W+:LVL_W],
            row_b4_reg[level*LVL_W+:LVL_W],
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
      row_b3_reg[0+:LVL_W],
      row_b4_reg[0+:LVL_W],
      rd_bid0[0+:LVL_W],
      rd_bid1[0+:LVL_W],
      rd_ask0[0+:LVL_W],
      rd_ask1[0+:LVL_W]
  );
  wire [LVL_W-1:0] ask_best_in = pick_level(
      ask_sel_reg,
      side_out_row[0+:LVL_W],
      row_b3_reg[0+:LVL_W],
      row_b4_reg[0+:LVL_W],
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
      row_b3_reg[LAST_PUB+:LVL_W],
      row_b4_reg[LAST_PUB+:LVL_W],
      rd_bid0[LAST_PUB+:LVL_W],
      rd_bid1[LAST_PUB+:LVL_W],
      rd_ask0[LAST_PUB+:LVL_W],
      rd_ask1[LAST_PUB+:LVL_W]
  );
  wire [LVL_W-1:0] ask_last_in = pick_level(
      ask_sel_reg,
      side_out_row[LAST_PUB+:LVL_W],
      row_b3_reg[LAST_PUB+:LVL_W],
      row_b4_reg[LAST_PUB+:LVL_W],
      rd_bid0[LAST_PUB+:LVL_W],
      rd_bid1[LAST_PUB+:LVL_W],
      rd_ask0[LAST_PUB+:LVL_W],
      rd_ask1[LAST_PUB+:LVL_W]
  );
  /* verilator lint_on UNUSEDSIGNAL */

  wire [SIDE_W-1:0] bid_state_in = pick_state(
      state_sel_reg,
      res_bid_state,
      b3_bid_state_reg,
      b4_bid_state_reg,
      rd_bid_state[0+:SIDE_W],
      rd_bid_state[SIDE_W+:SIDE_W]
  );
  wire [SIDE_W-1:0] ask_state_in = pick_state(
      state_sel_reg,
      res_ask_state,
      b3_ask_state_reg,
      b4_ask_state_reg,
      rd_ask_state[0+:SIDE_W],
      rd_ask_state[SIDE_W+:SIDE_W]
  );

  wire bid_dinc_in = (bid_last_in[`OB_LVL_COUNT] == 16'd0) &&
      (bid_state_in[`OB_SIDE_BCNT] != {`OB_BCNT_W{1'b0}});
  wire ask_dinc_in = (ask_last_in[`OB_LVL_COUNT] == 16'd0) &&
      (ask_state_in[`OB_SIDE_BCNT] != {`OB_BCNT_W{1'b0}});

  // SIDE DATAPATH (A1 TO A3)
  wire side_out_valid;
  wire [`OB_CHG_W-1:0] side_out_chg0;
  wire [`OB_CHG_W-1:0] side_out_chg1;
  wire [`OB_CHG_W-1:0] side_out_chg2;
  wire [`OB_LEVEL_W:0] side_out_kept;
  wire side_out_fault;
  wire [`OB_CAUSES-1:0] side_out_fault_cause;
  // Only the request and fill bits feed the design. The beyond changes are
  // read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`OB_SRPT_W-1:0] side_out_report;
  /* verilator lint_on UNUSEDSIGNAL */

  ob_side u_side (
      .clk           (clk),
      .book_rst      (book_rst),
      .in_valid      (bk_act),
      .in_side       (bk_side),
      .in_clear      (1'b0),
      .in_row        (act_row),
      .in_state      (bk_side ? ask_state_in : bid_state_in),
      .in_sub_v      (bk_info[`OB_DEC_SUB_V]),
      .in_sub_price  (bk_info[`OB_DEC_SUB_PRICE]),
      .in_sub_qty    (bk_info[`OB_DEC_SUB_QTY]),
      .in_sub_cnt    (bk_info[`OB_DEC_SUB_CNT]),
      .in_add_v      (bk_info[`OB_DEC_ADD_V]),
      .in_add_price  (bk_info[`OB_DEC_ADD_PRICE]),
      .in_add_qty    (bk_info[`OB_DEC_ADD_QTY]),
      .in_add_cnt    (bk_info[`OB_DEC_ADD_CNT]),
      .in_fill       (bk_fill),
      .in_fill_append(fill_append),
      .in_fill_end   (fill_end),
      .in_fill_price (fill_price),
      .in_fill_qty   (fill_qty),
      .in_fill_cnt   (fill_cnt),
      .in_fill_over  (fill_over),
      .out_valid     (side_out_valid),
      .out_row       (side_out_row),
      .out_state     (side_out_state),
      .out_chg0      (side_out_chg0),
      .out_chg1      (side_out_chg1),
      .out_chg2      (side_out_chg2),
      .out_kept      (side_out_kept),
      .out_fault     (side_out_fault),
      .out_fault_cause(side_out_fault_cause),
      .out_report    (side_out_report)
  );

  // COPY TO AN ENGINE (B0 TO B0+1)
  // The rows come straight from the RAM, because a copy issues only once its
  // instrument has nothing in flight.
  reg load_valid_reg;
  reg [`OB_ENGINE_W-1:0] load_engine_reg;
  reg [ROW_W-1:0] load_bid_row_reg;
  reg [ROW_W-1:0] load_ask_row_reg;
  reg [SIDE_W-1:0] load_bid_state_reg;
  reg [SIDE_W-1:0] load_ask_state_reg;
  wire bk_bank = bk_inst[0];
  wire [`OB_ENGINE_W-1:0] bk_engine = bk_op[PATH_LSB+:`OB_ENGINE_W] - 1'b1;

  always @(posedge clk) begin
    if (book_rst) begin
      load_valid_reg <= 1'b0;
    end else begin
      load_valid_reg <= bk_bind;
    end
  end

  always @(posedge clk) begin
    if (bk_bind) begin
      load_engine_reg    <= bk_engine;
      load_bid_row_reg   <= bk_bank ? rd_bid1 : rd_bid0;
      load_ask_row_reg   <= bk_bank ? rd_ask1 : rd_ask0;
      load_bid_state_reg <= bk_bank ? rd_bid_state[SIDE_W+:SIDE_W] : rd_bid_state[0+:SIDE_W];
      load_ask_state_reg <= bk_bank ? rd_ask_state[SIDE_W+:SIDE_W] : rd_ask_state[0+:SIDE_W];
    end
  end

  assign load_valid = load_valid_reg;
  assign load_engine = load_engine_reg;
  assign load_bid_row = load_bid_row_reg;
  assign load_ask_row = load_ask_row_reg;
  assign load_bid_state = load_bid_state_reg;
  assign load_ask_state = load_ask_state_reg;

  // COPY FROM AN ENGINE (B0+1 TO B0+3)
  // The engine answers in B0+1. The rows are held here for the write in
  // B0+2 or B0+3, and one copy at most is in flight.
  reg [ROW_W-1:0] unbind_bid_row_reg;
  reg [ROW_W-1:0] unbind_ask_row_reg;
  reg [SIDE_W-1:0] unbind_bid_state_reg;
  reg [SIDE_W-1:0] unbind_ask_state_reg;

  always @(posedge clk) begin
    if (unload_valid) begin
      unbind_bid_row_reg   <= unload_bid_row;
      unbind_ask_row_reg   <= unload_ask_row;
      unbind_bid_state_reg <= unload_bid_state;
      unbind_ask_state_reg <= unload_ask_state;
    end
  end

  // OPERATION PIPE (B0+1, B0+2)
  reg              b1_msg_reg;
  reg              b1_fill_reg;
  reg              b1_act_reg;
  reg              b1_fault_reg;
  reg              b1_side_reg;
  reg              b1_stale_reg;
  reg [       3:0] b1_type_reg;
  reg [       3:0] b1_rej_reg;
  reg [       3:0] b1_chan_reg;
  reg [      15:0] b1_inst16_reg;
  reg [      15:0] b1_epoch_reg;
  reg [      31:0] b1_seq_reg;
  reg [SIDE_W-1:0] b1_bid_state_reg;
  reg [SIDE_W-1:0] b1_ask_state_reg;
  reg [ LVL_W-1:0] b1_bid_best_reg;
  reg [ LVL_W-1:0] b1_ask_best_reg;
  reg              b1_bid_dinc_reg;
  reg              b1_ask_dinc_reg;

  reg              b2_msg_reg;
  reg              b2_fill_reg;
  reg              b2_act_reg;
  reg              b2_fault_reg;
  reg              b2_side_reg;
  reg              b2_stale_reg;
  reg [       3:0] b2_type_reg;
  reg [       3:0] b2_rej_reg;
  reg [       3:0] b2_chan_reg;
  reg [      15:0] b2_inst16_reg;
  reg [      15:0] b2_epoch_reg;
  reg [      31:0] b2_seq_reg;
  reg [SIDE_W-1:0] b2_bid_state_reg;
  reg [SIDE_W-1:0] b2_ask_state_reg;
  reg [ LVL_W-1:0] b2_bid_best_reg;
  reg [ LVL_W-1:0] b2_ask_best_reg;
  reg              b2_bid_dinc_reg;
  reg              b2_ask_dinc_reg;
  reg              b2_crossed_reg;
  reg              b2_locked_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      b1_msg_reg     <= 1'b0;
      b1_fill_reg    <= 1'b0;
      b1_use_reg     <= 1'b0;
      b1_write_reg   <= 1'b0;
      b1_copy_reg    <= 1'b0;
      b1_unbind_reg  <= 1'b0;
      b1_act_reg     <= 1'b0;
      b1_clr_reg     <= 1'b0;
      b1_mod_bid_reg <= 1'b0;
      b1_mod_ask_reg <= 1'b0;
      b1_fault_reg   <= 1'b0;
      b2_msg_reg     <= 1'b0;
      b2_fill_reg    <= 1'b0;
      b2_use_reg     <= 1'b0;
      b2_write_reg   <= 1'b0;
      b2_copy_reg    <= 1'b0;
      b2_unbind_reg  <= 1'b0;
      b2_act_reg     <= 1'b0;
      b2_clr_reg     <= 1'b0;
      b2_mod_bid_reg <= 1'b0;
      b2_mod_ask_reg <= 1'b0;
      b2_fault_reg   <= 1'b0;
    end else begin
      b1_msg_reg     <= bk_msg;
      b1_fill_reg    <= bk_fill;
      b1_use_reg     <= bk_use;
      b1_write_reg   <= bk_write;
      b1_copy_reg    <= bk_copy;
      b1_unbind_reg  <= bk_unbind;
      b1_act_reg     <= bk_act;
      b1_clr_reg     <= bk_clr;
      b1_mod_bid_reg <= bk_mod_bid;
      b1_mod_ask_reg <= bk_mod_ask;
      b1_fault_reg   <= bk_msg && bk_info[`OB_DEC_FAULT];
      b2_msg_reg     <= b1_msg_reg;
      b2_fill_reg    <= b1_fill_reg;
      b2_use_reg     <= b1_use_reg;
      b2_write_reg   <= b1_write_reg;
      b2_copy_reg    <= b1_copy_reg;
      b2_unbind_reg  <= b1_unbind_reg;
      b2_act_reg     <= b1_act_reg;
      b2_clr_reg     <= b1_clr_reg;
      b2_mod_bid_reg <= b1_mod_bid_reg;
      b2_mod_ask_reg <= b1_mod_ask_reg;
      b2_fault_reg   <= b1_fault_reg;
    end
  end

  always @(posedge clk) begin
    b1_inst_reg      <= bk_inst[INST_W-1:0];
    b1_side_reg      <= bk_side;
    b1_stale_reg     <= bk_op[`OB_OP_STALE];
    b1_type_reg      <= bk_type;
    b1_rej_reg       <= bk_rej;
    b1_chan_reg      <= bk_op[`OB_OP_CHAN];
    b1_inst16_reg    <= bk_inst;
    b1_epoch_reg     <= bk_op[`OB_OP_EPOCH];
    b1_seq_reg       <= bk_op[`OB_OP_SEQ];
    b1_bid_state_reg <= bid_state_in;
    b1_ask_state_reg <= ask_state_in;
    b1_bid_best_reg  <= bid_best_in;
    b1_ask_best_reg  <= ask_best_in;
    b1_bid_dinc_reg  <= bid_dinc_in;
    b1_ask_dinc_reg  <= ask_dinc_in;

    b2_inst_reg      <= b1_inst_reg;
    b2_side_reg      <= b1_side_reg;
    b2_stale_reg     <= b1_stale_reg;
    b2_type_reg      <= b1_type_reg;
    b2_rej_reg       <= b1_rej_reg;
    b2_chan_reg      <= b1_chan_reg;
    b2_inst16_reg    <= b1_inst16_reg;
    b2_epoch_reg     <= b1_epoch_reg;
    b2_seq_reg       <= b1_seq_reg;
    b2_bid_state_reg <= b1_bid_state_reg;
    b2_ask_state_reg <= b1_ask_state_reg;
    b2_bid_best_reg  <= b1_bid_best_reg;
    b2_ask_best_reg  <= b1_ask_best_reg;
    b2_bid_dinc_reg  <= b1_bid_dinc_reg;
    b2_ask_dinc_reg  <= b1_ask_dinc_reg;
  end

  // Old crossed and locked are taken in B0+1, out of the A1 cycle.
  wire b1_bid_v = (b1_bid_best_reg[`OB_LVL_COUNT] != 16'd0);
  wire b1_ask_v = (b1_ask_best_reg[`OB_LVL_COUNT] != 16'd0);
  wire [31:0] b1_bid_price = b1_bid_best_reg[`OB_LVL_PRICE];
  wire [31:0] b1_ask_price = b1_ask_best_reg[`OB_LVL_PRICE];

  always @(posedge clk) begin
    b2_crossed_reg <= b1_bid_v && b1_ask_v && (b1_bid_price > b1_ask_price);
    b2_locked_reg  <= b1_bid_v && b1_ask_v && (b1_bid_price == b1_ask_price);
  end

  // RESULT (B0+2)
  wire acted_bid = b2_act_reg && !b2_side_reg;
  wire acted_ask = b2_act_reg && b2_side_reg;
  wire side_dinc = (side_out_kept < PUB_LEVELS) &&
      (side_out_state[`OB_SIDE_BCNT] != {`OB_BCNT_W{1'b0}});

  localparam [SIDE_W-1:0] CLEAR_MASK = {{(SIDE_W - 1) {1'b0}}, 1'b1} << `OB_SIDE_PSTALE;

  // A key found twice in the order table faults the side of the decision,
  // rejected ADD included, so the state is written for every row message.
  wire double_key = b2_fault_reg && b2_use_reg && !b2_clr_reg;
  wire double_bid = double_key && !b2_side_reg;
  wire double_ask = double_key && b2_side_reg;

  reg [SIDE_W-1:0] new_bid_state;
  reg [SIDE_W-1:0] new_ask_state;
  reg [ LVL_W-1:0] new_bid_best;
  reg [ LVL_W-1:0] new_ask_best;
  reg              new_bid_dinc;
  reg              new_ask_dinc;

  always @(*) begin
    if (b2_clr_reg) begin
      new_bid_state = b2_bid_state_reg & CLEAR_MASK;
      new_bid_best  = {LVL_W{1'b0}};
      new_bid_dinc  = 1'b0;
    end else if (acted_bid) begin
      new_bid_state = side_out_state;
      new_bid_best  = side_out_row[0+:LVL_W];
      new_bid_dinc  = side_dinc;
    end else begin
      new_bid_state = b2_bid_state_reg;
      new_bid_best  = b2_bid_best_reg;
      new_bid_dinc  = b2_bid_dinc_reg;
    end
    if (double_bid) begin
      new_bid_state[`OB_SIDE_FAULT] = 1'b1;
    end
  end

  always @(*) begin
    if (b2_clr_reg) begin
      new_ask_state = b2_ask_state_reg & CLEAR_MASK;
      new_ask_best  = {LVL_W{1'b0}};
      new_ask_dinc  = 1'b0;
    end else if (acted_ask) begin
      new_ask_state = side_out_state;
      new_ask_best  = side_out_row[0+:LVL_W];
      new_ask_dinc  = side_dinc;
    end else begin
      new_ask_state = b2_ask_state_reg;
      new_ask_best  = b2_ask_best_reg;
      new_ask_dinc  = b2_ask_dinc_reg;
    end
    if (double_ask) begin
      new_ask_state[`OB_SIDE_FAULT] = 1'b1;
    end
  end

  // A fill keeps the stale bit of the last m_bbo state unless it faults a side.
  wire old_stale = b2_fill_reg ? b2_bid_state_reg[`OB_SIDE_PSTALE] : b2_stale_reg;
  wire new_stale = old_stale || new_bid_state[`OB_SIDE_FAULT] || new_ask_state[`OB_SIDE_FAULT];
  wire published = (b2_msg_reg && b2_use_reg && (b2_rej_reg == `OB_R_NONE)) || b2_fill_reg;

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

  // B0+3 AND B0+4 REGISTERS
  always @(posedge clk) begin
    if (book_rst) begin
      b3_use_reg     <= 1'b0;
      b3_copy_reg    <= 1'b0;
      b3_mod_bid_reg <= 1'b0;
      b3_mod_ask_reg <= 1'b0;
    end else begin
      b3_use_reg     <= b2_use_reg;
      b3_copy_reg    <= b2_copy_reg;
      b3_mod_bid_reg <= b2_mod_bid_reg;
      b3_mod_ask_reg <= b2_mod_ask_reg;
    end
  end

  always @(posedge clk) begin
    b3_inst_reg      <= b2_inst_reg;
    b3_bid_state_reg <= res_bid_state;
    b3_ask_state_reg <= res_ask_state;
    b4_bid_state_reg <= b3_bid_state_reg;
    b4_ask_state_reg <= b3_ask_state_reg;
  end

  // A clear loads an empty row, so B0+3 and B0+4 need no separate clear flag.
  always @(posedge clk) begin
    if (b2_clr_reg) begin
      row_b3_reg <= {ROW_W{1'b0}};
    end else if (b2_act_reg) begin
      row_b3_reg <= side_out_row;
    end
    if (b3_mod_bid_reg || b3_mod_ask_reg) begin
      row_b4_reg <= row_b3_reg;
    end
  end

  // ROW WRITE (B0+2 or B0+3)
  // Placed two cycles early like the read, from the operations about to
  // enter B0+1 and B0+2. A copy from an engine writes both rows.
  wire write_b2_early = bk_write && (phase != bk_inst[0]);
  wire write_b3_early = b1_write_reg && (phase != b1_inst_reg[0]);

  assign wr_valid_early = write_b2_early || write_b3_early;
  assign wr_inst_early = write_b2_early ? bk_inst[INST_W-1:0] : b1_inst_reg;
  assign wr_bid_row_en_early = write_b2_early ? (bk_mod_bid || bk_unbind) :
      (b1_mod_bid_reg || b1_unbind_reg);
  assign wr_ask_row_en_early = write_b2_early ? (bk_mod_ask || bk_unbind) :
      (b1_mod_ask_reg || b1_unbind_reg);

  // The write data is chosen in the cycle of the access, from the placement
  // one cycle early.
  wire write_b2_next = b1_write_reg && (phase == b1_inst_reg[0]);
  wire write_b3_next = b2_write_reg && (phase == b2_inst_reg[0]);

  reg write_b2_reg;
  reg write_unbind_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      write_b2_reg     <= 1'b0;
      write_unbind_reg <= 1'b0;
    end else begin
      write_b2_reg     <= write_b2_next;
      write_unbind_reg <= write_b2_next ? b1_unbind_reg : (write_b3_next && b2_unbind_reg);
    end
  end

  wire [ROW_W-1:0] book_row = write_b2_reg ? (b2_clr_reg ? {ROW_W{1'b0}} : side_out_row) :
      row_b3_reg;

  assign wr_bid_row = write_unbind_reg ? unbind_bid_row_reg : book_row;
  assign wr_ask_row = write_unbind_reg ? unbind_ask_row_reg : book_row;
  assign wr_bid_state = write_unbind_reg ? unbind_bid_state_reg :
      (write_b2_reg ? res_bid_state : b3_bid_state_reg);
  assign wr_ask_state = write_unbind_reg ? unbind_ask_state_reg :
      (write_b2_reg ? res_ask_state : b3_ask_state_reg);

  // RECORDS
  ob_cold_record u_record (
      .clk           (clk),
      .book_rst      (book_rst),
      .in_msg        (b2_msg_reg),
      .in_row_op     (b2_use_reg),
      .in_fill       (b2_fill_reg),
      .in_filled     (side_out_report[`OB_SRPT_FILLED]),
      .in_dec_fault  (b2_fault_reg),
      .in_type       (b2_type_reg),
      .in_reason     (b2_rej_reg),
      .in_chan       (b2_chan_reg),
      .in_inst       (b2_inst16_reg),
      .in_epoch      (b2_epoch_reg),
      .in_seq        (b2_seq_reg),
      .in_side       (b2_side_reg),
      .in_level_v    (side_out_valid),
      .in_chg0       (side_out_chg0),
      .in_chg1       (side_out_chg1),
      .in_chg2       (side_out_chg2),
      .in_side_fault (side_out_valid && side_out_fault),
      .in_side_cause (side_out_valid ? side_out_fault_cause : {`OB_CAUSES{1'b0}}),
      .in_old_bid    (b2_bid_best_reg),
      .in_old_ask    (b2_ask_best_reg),
      .in_old_crossed(b2_crossed_reg),
      .in_old_locked (b2_locked_reg),
      .in_old_dinc   (b2_bid_dinc_reg || b2_ask_dinc_reg),
      .in_old_stale  (b2_bid_state_reg[`OB_SIDE_PSTALE]),
      .in_new_bid    (new_bid_best),
      .in_new_ask    (new_ask_best),
      .in_new_dinc   (new_bid_dinc || new_ask_dinc),
      .in_new_stale  (new_stale),
      .res_valid     (res_valid),
      .res_none      (res_none),
      .res_depth     (res_depth),
      .res_bbo_valid (res_bbo_valid),
      .res_bbo       (res_bbo),
      .fault_valid   (fault_valid),
      .fault_inst    (fault_inst),
      .fault_cause   (fault_cause)
  );

  // REPORT TO THE RESCAN (B0+3)
  ob_side_report u_report (
      .clk           (clk),
      .book_rst      (book_rst),
      .in_valid      (b2_msg_reg || b2_fill_reg),
      .in_inst       (b2_inst_reg),
      .in_side       (b2_side_reg),
      .in_fill       (b2_fill_reg),
      .in_acted      (side_out_valid),
      .in_kept       (side_out_kept),
      .in_state      (side_out_state),
      .in_request    (side_out_report[`OB_SRPT_REQUEST]),
      .in_filled     (side_out_report[`OB_SRPT_FILLED]),
      .rpt_valid     (rpt_valid),
      .rpt_inst      (rpt_inst),
      .rpt_side      (rpt_side),
      .rpt_acted     (rpt_acted),
      .rpt_request   (rpt_request),
      .rpt_kept      (rpt_kept),
      .rpt_beyond    (rpt_beyond),
      .rpt_bound     (rpt_bound),
      .rpt_fill      (rpt_fill),
      .rpt_fill_done (rpt_fill_done)
  );

endmodule
