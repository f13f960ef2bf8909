// Check stage C0 to C2: directory read, reject checks and operation build.
`include "ob_defs.vh"

module ob_check (
    input  wire                              clk,
    input  wire                              book_rst,
    input  wire [                      15:0] cfg_inst_count,
    // FIFO head
    input  wire                              head_valid,
    output wire                              head_ready,
    input  wire [                       3:0] head_type,
    input  wire [                       3:0] head_chan,
    input  wire [                      31:0] head_seq,
    input  wire [                      15:0] head_inst,
    input  wire                              head_side,
    input  wire [                      63:0] head_id,
    input  wire [                      31:0] head_price,
    input  wire [                      31:0] head_qty,
    input  wire [                      15:0] head_epoch,
    input  wire [          `OB_BUCKET_W-1:0] head_bucket,
    input  wire                              head_gap,
    input  wire [                       3:0] head_rej,
    input  wire [            `OB_WAIT_W-1:0] head_wait,
    // directory and instrument state
    output wire                              dir_rd_valid,
    output wire [            `OB_INST_W-1:0] dir_rd_inst,
    // The tick size itself and the hot bit are not needed by the checks.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             `OB_DIR_W-1:0] dir_rd_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [             `OB_INC_W-1:0] st_inc,
    input  wire                              st_stale,
    input  wire                              st_snap_open,
    input  wire                              st_dirty,
    input  wire [             `OB_INC_W-1:0] st_base,
    input  wire                              dir_rd_hold,
    output wire                              dir_rd_pending,
    output wire                              epoch_flip,
    output wire                              st_upd_valid,
    output wire [            `OB_INST_W-1:0] st_upd_inst,
    output wire                              st_upd_open,
    output wire                              st_upd_close,
    output wire                              st_upd_adv_inc,
    output wire                              st_upd_mark,
    output wire                              st_upd_fresh,
    output wire                              gap_valid,
    output wire [                       3:0] gap_chan,
    // engine binding and migration
    input  wire [           `OB_ENGINES-1:0] bind_valid,
    input  wire [`OB_ENGINES*`OB_INST_W-1:0] bind_inst,
    input  wire                              bind_busy,
    input  wire                              park_valid,
    input  wire [            `OB_INST_W-1:0] park_inst,
    input  wire [                       3:0] park_path,
    // issue queue
    output wire                              chk_valid,
    output wire [              `OB_OP_W-1:0] chk_op,
    output wire                              chk_park,
    input  wire                              chk_ready,
    output wire                              chk_next_valid,
    output wire [                      15:0] chk_next_inst,
    output wire                              chk_next_hot,
    output wire                              chk_next_bank,
    output wire                              chk_wait_valid,
    output wire [            `OB_INST_W-1:0] chk_wait_inst,
    output wire [                      15:0] epoch_cur
);

  localparam [`OB_INC_W-1:0] INC_ONE = {{(`OB_INC_W - 1) {1'b0}}, 1'b1};
  localparam integer HOLD_W = 1 + 4 + 32 + 32 + 5 + 32 + 32 + `OB_INC_W + 3;

  // CARRY-SAVE ADDITION
  // Eight 32-bit rows reduced modulo 2^32 by four levels of full adders,
  // returned as {carry, sum}.
  function [31:0] majority;
    input [31:0] a;
    input [31:0] b;
    input [31:0] c;
    begin
      majority = (a & b) | (a & c) | (b & c);
    end
  endfunction

  function [63:0] carry_save8;
    input [255:0] rows;
    reg [31:0] sum1;
    reg [31:0] carry1;
    reg [31:0] sum2;
    reg [31:0] carry2;
    reg [31:0] sum3;
    reg [31:0] carry3;
    reg [31:0] sum4;
    reg [31:0] carry4;
    reg [31:0] sum5;
    reg [31:0] carry5;
    reg [31:0] sum6;
    reg [31:0] carry6;
    begin
      sum1 = rows[0+:32] ^ rows[32+:32] ^ rows[64+:32];
      carry1 = majority(rows[0+:32], rows[32+:32], rows[64+:32]) << 1;
      sum2 = rows[96+:32] ^ rows[128+:32] ^ rows[160+:32];
      carry2 = majority(rows[96+:32], rows[128+:32], rows[160+:32]) << 1;
      sum3 = sum1 ^ carry1 ^ sum2;
      carry3 = majority(sum1, carry1, sum2) << 1;
      sum4 = carry2 ^ rows[192+:32] ^ rows[224+:32];
      carry4 = majority(carry2, rows[192+:32], rows[224+:32]) << 1;
      sum5 = sum3 ^ carry3 ^ sum4;
      carry5 = majority(sum3, carry3, sum4) << 1;
      sum6 = sum5 ^ carry5 ^ carry4;
      carry6 = majority(sum5, carry5, carry4) << 1;
      carry_save8 = {carry6, sum6};
    end
  endfunction

  // C0: FIFO READ AND DIRECTORY READ
  reg                     c0_valid_reg;
  reg  [             3:0] c0_type_reg;
  reg  [             3:0] c0_chan_reg;
  reg  [            31:0] c0_seq_reg;
  reg  [            15:0] c0_inst_reg;
  reg                     c0_side_reg;
  reg  [            63:0] c0_id_reg;
  reg  [            31:0] c0_price_reg;
  reg  [            31:0] c0_qty_reg;
  reg  [            15:0] c0_epoch_reg;
  reg  [`OB_BUCKET_W-1:0] c0_bucket_reg;
  reg                     c0_gap_reg;
  reg  [             3:0] c0_rej_reg;
  reg  [            15:0] epoch_cur_reg;

  reg                     c1_valid_reg;
  wire                    c1_leave;

  // The head moves every cycle that C1 moves. The message behind reads the
  // directory and its state in the cycle the one ahead leaves C1, and ob_idir
  // applies the update of that cycle to the read, so back-to-back messages of
  // one instrument need no bubble. A command of the directory that needs a
  // RAM port holds the read for one cycle.
  wire                    c1_free = !c1_valid_reg || c1_leave;
  wire                    c0_advance = c0_valid_reg && c1_free && !dir_rd_hold;
  assign head_ready = (!c0_valid_reg || c0_advance) && !bind_busy;
  wire c0_load = head_valid && head_ready;

  wire c0_is_epoch = c0_type_reg == `OB_T_EPOCH;
  wire c0_epoch_take = c0_is_epoch && (c0_rej_reg == `OB_R_NONE);
  wire c0_out_of_range = (c0_inst_reg >= cfg_inst_count) || (c0_inst_reg[15:`OB_INST_W] != 0);
  wire [15:0] c0_op_epoch = c0_epoch_take ? c0_epoch_reg : epoch_cur_reg;

  // An EPOCH reads no entry, so its flip never meets a directory read
  assign dir_rd_valid = c0_advance && !c0_is_epoch;
  assign dir_rd_inst  = c0_inst_reg[`OB_INST_W-1:0];
  assign epoch_flip   = c0_advance && c0_epoch_take;
  assign epoch_cur    = epoch_cur_reg;

  // A directory command waits for a cycle in which C0 is empty, so it takes
  // the RAM port without holding a message back.
  assign dir_rd_pending = c0_valid_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      c0_valid_reg  <= 1'b0;
      epoch_cur_reg <= 16'd0;
    end else begin
      if (c0_load) begin
        c0_valid_reg <= 1'b1;
      end else if (c0_advance) begin
        c0_valid_reg <= 1'b0;
      end
      if (epoch_flip) begin
        epoch_cur_reg <= c0_epoch_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (c0_load) begin
      c0_type_reg <= head_type;
      c0_chan_reg <= head_chan;
      c0_seq_reg <= head_seq;
      c0_inst_reg <= head_inst;
      c0_side_reg <= head_side;
      c0_id_reg <= head_id;
      c0_price_reg <= head_price;
      c0_qty_reg <= head_qty;
      c0_epoch_reg <= head_epoch;
      c0_bucket_reg <= head_bucket;
      c0_gap_reg <= head_gap;
      c0_rej_reg <= head_rej;
    end
  end

  // C1: DECODE, STATE AND BAND CHECKS
  reg c1_first_reg;  // first cycle in C1, directory data live
  reg [3:0] c1_type_reg;
  reg [3:0] c1_chan_reg;
  reg [31:0] c1_seq_reg;
  reg [15:0] c1_inst_reg;
  reg c1_side_reg;
  reg [63:0] c1_id_reg;
  reg [31:0] c1_price_reg;
  reg [31:0] c1_qty_reg;
  reg [15:0] c1_epoch_reg;
  reg [`OB_BUCKET_W-1:0] c1_bucket_reg;
  reg c1_gap_reg;
  reg [3:0] c1_rej_reg;
  reg c1_range_reg;
  reg [HOLD_W-1:0] c1_hold_reg;

  reg c2_valid_reg;

  // Directory data is valid only in the first C1 cycle and is held for a
  // message that waits in C1.
  wire [HOLD_W-1:0] c1_live = {
    dir_rd_entry[`OB_DIR_EN],
    dir_rd_entry[`OB_DIR_CHAN],
    dir_rd_entry[`OB_DIR_BAND_LO],
    dir_rd_entry[`OB_DIR_BAND_HI],
    dir_rd_entry[`OB_DIR_SHIFT],
    dir_rd_entry[`OB_DIR_INV],
    dir_rd_entry[`OB_DIR_LIMIT],
    st_inc,
    st_stale,
    st_snap_open,
    st_dirty
  };
  wire [HOLD_W-1:0] c1_view = c1_first_reg ? c1_live : c1_hold_reg;

  wire c1_enable;
  // Only the low OB_CHAN_W bits name a channel, as in the channel map.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] c1_dir_chan;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] c1_band_lo;
  wire [31:0] c1_band_hi;
  wire [4:0] c1_shift;
  wire [31:0] c1_inverse;
  wire [31:0] c1_limit;
  wire [`OB_INC_W-1:0] c1_inc;
  wire c1_stale_now;
  wire c1_snap_now;
  wire c1_dirty_now;  // gap or DISABLED mark since the latest SNAP_BEGIN

  assign {c1_enable, c1_dir_chan, c1_band_lo, c1_band_hi, c1_shift, c1_inverse, c1_limit,
          c1_inc, c1_stale_now, c1_snap_now, c1_dirty_now} = c1_view;

  // type decode
  wire c1_is_add = c1_type_reg == `OB_T_ADD;
  wire c1_is_modify = c1_type_reg == `OB_T_MODIFY;
  wire c1_is_execute = c1_type_reg == `OB_T_EXECUTE;
  wire c1_is_cancel = c1_type_reg == `OB_T_CANCEL;
  wire c1_is_delete = c1_type_reg == `OB_T_DELETE;
  wire c1_is_clear = c1_type_reg == `OB_T_CLEAR;
  wire c1_is_begin = c1_type_reg == `OB_T_SNAP_BEGIN;
  wire c1_is_level = c1_type_reg == `OB_T_SNAP_LEVEL;
  wire c1_is_end = c1_type_reg == `OB_T_SNAP_END;
  wire c1_is_epoch = c1_type_reg == `OB_T_EPOCH;

  wire c1_priced = c1_is_add || c1_is_modify || c1_is_level;
  wire c1_qty_checked = c1_priced || c1_is_execute || c1_is_cancel;
  wire c1_otab_type = c1_priced || c1_is_execute || c1_is_cancel || c1_is_delete;
  wire c1_row_type = c1_otab_type || c1_is_clear || c1_is_begin || c1_is_end;

  // rejects known in C1, in priority order
  wire c1_bad_inst = !c1_is_epoch && c1_range_reg;
  wire c1_disabled = !c1_is_epoch && !c1_enable;
  wire c1_snap_bad = (c1_is_level || c1_is_end) && !c1_snap_now;
  wire c1_band_bad = c1_priced && ((c1_price_reg < c1_band_lo) || (c1_price_reg > c1_band_hi));

  reg [3:0] c1_rej;
  always @* begin
    if (c1_rej_reg != `OB_R_NONE) begin
      c1_rej = c1_rej_reg;
    end else if (c1_bad_inst) begin
      c1_rej = `OB_R_BAD_INST;
    end else if (c1_disabled) begin
      c1_rej = `OB_R_DISABLED;
    end else if (c1_snap_bad) begin
      c1_rej = `OB_R_SNAP_STATE;
    end else if (c1_band_bad) begin
      c1_rej = `OB_R_PRICE_BAND;
    end else begin
      c1_rej = `OB_R_NONE;
    end
  end

  // Acceptance of CLEAR, SNAP_BEGIN and SNAP_END is final here because no
  // later check applies to them. They are decoded apart from the priority
  // chain to keep the band compares off the state update.
  wire c1_uses_state = !c1_is_epoch && !c1_range_reg;
  wire c1_early_ok = (c1_rej_reg == `OB_R_NONE) && c1_uses_state;
  wire c1_take_clear = c1_early_ok && c1_enable && (c1_is_clear || c1_is_begin);
  wire c1_take_begin = c1_early_ok && c1_enable && c1_is_begin;
  wire c1_take_end = c1_early_ok && c1_enable && c1_is_end && c1_snap_now;
  wire c1_mark = c1_early_ok && !c1_enable;

  // STALE AND SNAPSHOT AFTER THE MESSAGE
  // The gap of the message marks before its own effect, so a gap carried by
  // a SNAP_END makes its snapshot unclean and one carried by a SNAP_BEGIN
  // does not.
  wire c1_gap_self = c1_gap_reg && (c1_dir_chan[`OB_CHAN_W-1:0] == c1_chan_reg[`OB_CHAN_W-1:0]);
  wire c1_clean = !c1_dirty_now && !c1_gap_self;
  wire c1_fresh = c1_take_end && c1_clean;
  wire c1_stale_after = (c1_stale_now || c1_gap_self || c1_mark) && !c1_fresh;
  wire c1_snap_after = c1_take_begin || (c1_snap_now && !c1_take_end);
  wire c1_op_stale = c1_uses_state && (c1_stale_after || c1_snap_after);
  wire [`OB_INC_W-1:0] c1_op_inc = !c1_uses_state ? {`OB_INC_W{1'b0}} :
                                   c1_take_clear ? c1_inc + INC_ONE : c1_inc;

  // tick multiply, first half
  // One partial product row per inverse bit, at its weight modulo 2^32. The
  // eight rows of each inverse byte are reduced to a sum and a carry row, and
  // no carry propagates before C2.
  wire [31:0] c1_low_mask = ~(32'hFFFF_FFFF << c1_shift);
  wire c1_tick_low = (c1_price_reg & c1_low_mask) != 32'd0;
  wire [31:0] c1_reduced = c1_price_reg >> c1_shift;
  wire [32*32-1:0] c1_rows;

  genvar row;
  generate
    for (row = 0; row < 32; row = row + 1) begin : g_row
      assign c1_rows[32*row+:32] = c1_inverse[row] ? (c1_reduced << row) : 32'd0;
    end
  endgenerate

  wire [63:0] c1_term0 = carry_save8(c1_rows[0+:256]);
  wire [63:0] c1_term1 = carry_save8(c1_rows[256+:256]);
  wire [63:0] c1_term2 = carry_save8(c1_rows[512+:256]);
  wire [63:0] c1_term3 = carry_save8(c1_rows[768+:256]);

  // C1 EXIT AND STATE UPDATE
  // A CLEAR or SNAP_BEGIN waits in C1 while its instrument would come back to
  // its oldest unretired incarnation. st_base follows a retirement while the
  // read is held, so the wait ends without a new directory read.
  wire c2_free = !c2_valid_reg || chk_ready;
  wire c1_wrap_wait = c1_take_clear && ((c1_inc + INC_ONE) == st_base);
  assign c1_leave = c1_valid_reg && c2_free && !c1_wrap_wait;

  assign st_upd_valid = c1_leave && (c1_take_clear || c1_take_end || c1_mark);
  assign st_upd_inst = c1_inst_reg[`OB_INST_W-1:0];
  assign st_upd_open = st_upd_valid && c1_take_begin;
  assign st_upd_close = st_upd_valid && c1_take_end;
  assign st_upd_adv_inc = st_upd_valid && c1_take_clear;
  assign st_upd_mark = st_upd_valid && c1_mark;
  assign st_upd_fresh = st_upd_valid && c1_fresh;

  assign gap_valid = c1_leave && c1_gap_reg;
  assign gap_chan = c1_chan_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      c1_valid_reg <= 1'b0;
      c1_first_reg <= 1'b0;
    end else begin
      if (c0_advance) begin
        c1_valid_reg <= 1'b1;
      end else if (c1_leave) begin
        c1_valid_reg <= 1'b0;
      end
      c1_first_reg <= c0_advance;
    end
  end

  always @(posedge clk) begin
    if (c0_advance) begin
      c1_type_reg <= c0_type_reg;
      c1_chan_reg <= c0_chan_reg;
      c1_seq_reg <= c0_seq_reg;
      c1_inst_reg <= c0_inst_reg;
      c1_side_reg <= c0_side_reg;
      c1_id_reg <= c0_id_reg;
      c1_price_reg <= c0_price_reg;
      c1_qty_reg <= c0_qty_reg;
      c1_epoch_reg <= c0_op_epoch;
      c1_bucket_reg <= c0_bucket_reg;
      c1_gap_reg <= c0_gap_reg;
      c1_rej_reg <= c0_rej_reg;
      c1_range_reg <= c0_out_of_range;
    end
    c1_hold_reg <= c1_view;
  end

  // C2: TICK COMPARE AND OPERATION
  reg [             3:0] c2_type_reg;
  reg [             3:0] c2_chan_reg;
  reg [            31:0] c2_seq_reg;
  reg [            15:0] c2_inst_reg;
  reg                    c2_side_reg;
  reg [            63:0] c2_id_reg;
  reg [            31:0] c2_price_reg;
  reg [            31:0] c2_qty_reg;
  reg [            15:0] c2_epoch_reg;
  reg [`OB_BUCKET_W-1:0] c2_bucket_reg;
  reg                    c2_gap_reg;
  reg [             3:0] c2_rej_reg;
  reg                    c2_stale_reg;
  reg [   `OB_INC_W-1:0] c2_inc_reg;
  reg                    c2_priced_reg;
  reg                    c2_qty_zero_reg;
  reg                    c2_otab_type_reg;
  reg                    c2_row_type_reg;
  reg                    c2_range_reg;
  reg                    c2_tick_low_reg;
  reg [            31:0] c2_limit_reg;
  reg [            63:0] c2_term0_reg;  // carry and sum rows of an inverse byte
  reg [            63:0] c2_term1_reg;
  reg [            63:0] c2_term2_reg;
  reg [            63:0] c2_term3_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      c2_valid_reg <= 1'b0;
    end else if (c1_leave) begin
      c2_valid_reg <= 1'b1;
    end else if (chk_ready) begin
      c2_valid_reg <= 1'b0;
    end
  end

  // STAGE WAITS
  // Each stage adds the cycles it holds a message to the wait from the
  // FIFO, so the issue stage can tell a message that kept its latency
  // margin from one that lost it on the way.
  reg [`OB_WAIT_W-1:0] c0_wait_reg;
  reg [`OB_WAIT_W-1:0] c1_wait_reg;
  reg [`OB_WAIT_W-1:0] c2_wait_reg;

  function [`OB_WAIT_W-1:0] wait_step;
    input [`OB_WAIT_W-1:0] waited;
    begin
      wait_step = (waited == {`OB_WAIT_W{1'b1}}) ? waited : waited + 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    if (c0_load) begin
      c0_wait_reg <= head_wait;
    end else if (c0_valid_reg && !c0_advance) begin
      c0_wait_reg <= wait_step(c0_wait_reg);
    end
    if (c0_advance) begin
      c1_wait_reg <= c0_wait_reg;
    end else if (c1_valid_reg && !c1_leave) begin
      c1_wait_reg <= wait_step(c1_wait_reg);
    end
    if (c1_leave) begin
      c2_wait_reg <= c1_wait_reg;
    end else if (c2_valid_reg && !chk_ready) begin
      c2_wait_reg <= wait_step(c2_wait_reg);
    end
  end

  always @(posedge clk) begin
    if (c1_leave) begin
      c2_type_reg <= c1_type_reg;
      c2_chan_reg <= c1_chan_reg;
      c2_seq_reg <= c1_seq_reg;
      c2_inst_reg <= c1_inst_reg;
      c2_side_reg <= c1_side_reg;
      c2_id_reg <= c1_id_reg;
      c2_price_reg <= c1_price_reg;
      c2_qty_reg <= c1_qty_reg;
      c2_epoch_reg <= c1_epoch_reg;
      c2_bucket_reg <= c1_bucket_reg;
      c2_gap_reg <= c1_gap_reg;
      c2_rej_reg <= c1_rej;
      c2_stale_reg <= c1_op_stale;
      c2_inc_reg <= c1_op_inc;
      c2_priced_reg <= c1_priced;
      c2_qty_zero_reg <= c1_qty_checked && (c1_qty_reg == 32'd0);
      c2_otab_type_reg <= c1_otab_type;
      c2_row_type_reg <= c1_row_type;
      c2_range_reg <= c1_range_reg;
      c2_tick_low_reg <= c1_tick_low;
      c2_limit_reg <= c1_limit;
      c2_term0_reg <= c1_term0;
      c2_term1_reg <= c1_term1;
      c2_term2_reg <= c1_term2;
      c2_term3_reg <= c1_term3;
    end
  end

  // tick multiply, second half
  wire [63:0] c2_pair = carry_save8({c2_term3_reg, c2_term2_reg, c2_term1_reg, c2_term0_reg});
  wire [31:0] c2_sum = c2_pair[31:0];
  wire [31:0] c2_carry = c2_pair[63:32];

  // The product is c2_sum + c2_carry modulo 2^32. With w the carry out of
  // that sum, the product exceeds the limit exactly when c2_sum + c2_carry +
  // ~limit reaches (1 + w) * 2^32, so two carry chains side by side take the
  // place of an adder and a compare behind it. Only the carries out are used.
  wire [31:0] c2_not_limit = ~c2_limit_reg;
  wire [31:0] c2_over_sum = c2_sum ^ c2_carry ^ c2_not_limit;
  wire [31:0] c2_over_carry = majority(c2_sum, c2_carry, c2_not_limit);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] c2_total = {1'b0, c2_sum} + {1'b0, c2_carry};
  wire [33:0] c2_over = {2'b00, c2_over_sum} + {1'b0, c2_over_carry, 1'b0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire c2_product_high = c2_total[32] ? c2_over[33] : (c2_over[33:32] != 2'b00);
  wire c2_tick_bad = c2_priced_reg && (c2_tick_low_reg || c2_product_high);

  reg [3:0] c2_rej;
  always @* begin
    if (c2_rej_reg != `OB_R_NONE) begin
      c2_rej = c2_rej_reg;
    end else if (c2_tick_bad) begin
      c2_rej = `OB_R_TICK;
    end else if (c2_qty_zero_reg) begin
      c2_rej = `OB_R_BAD_QTY;
    end else begin
      c2_rej = `OB_R_NONE;
    end
  end

  // Table and row use leave out the tick reject, so the tick product does not
  // reach the issue pick in its own cycle. A TICK-rejected message reads its
  // bucket and row and passes them as a bubble, like a reject found later.
  wire c2_use_ok = (c2_rej_reg == `OB_R_NONE) && !c2_qty_zero_reg;

  // PATH
  // Taken from the binding table, so a binding changed by a copy ahead of
  // the operation is seen. An operation of the migrating instrument is
  // parked from the start of its migration to the marked point and carries
  // the path it will be replayed on. EPOCH and out-of-range messages belong
  // to no instrument and are never parked.
  wire c2_owned = !c2_range_reg && (c2_type_reg != `OB_T_EPOCH);
  wire c2_park = park_valid && c2_owned && (c2_inst_reg[`OB_INST_W-1:0] == park_inst);

  // The binding compare is registered from the instrument that C2 holds in
  // the next cycle, so the issue pick does not wait for it. The table changes
  // only when a copy is taken, and the copy's instrument is parked from its
  // start until well after that, so a compare one cycle old is never used.
  wire [`OB_INST_W-1:0] c2_inst_next = c1_leave ? c1_inst_reg[`OB_INST_W-1:0] :
      c2_inst_reg[`OB_INST_W-1:0];
  reg [`OB_ENGINES-1:0] c2_bound_next;
  reg [`OB_ENGINES-1:0] c2_bound_reg;
  integer bound_engine;

  always @* begin
    for (bound_engine = 0; bound_engine < `OB_ENGINES; bound_engine = bound_engine + 1) begin
      c2_bound_next[bound_engine] = bind_valid[bound_engine] &&
          (bind_inst[bound_engine*`OB_INST_W+:`OB_INST_W] == c2_inst_next);
    end
  end

  always @(posedge clk) begin
    if (book_rst) begin
      c2_bound_reg <= {`OB_ENGINES{1'b0}};
    end else begin
      c2_bound_reg <= c2_bound_next;
    end
  end

  reg [3:0] c2_path;
  integer engine;
  always @* begin
    c2_path = `OB_PATH_COLD;
    for (engine = `OB_ENGINES - 1; engine >= 0; engine = engine - 1) begin
      if (c2_bound_reg[engine]) begin
        c2_path = engine[3:0] + 4'd1;
      end
    end
    if (c2_park) begin
      c2_path = park_path;
    end
    if (!c2_owned) begin
      c2_path = `OB_PATH_COLD;
    end
  end

  wire c2_cold = c2_path == `OB_PATH_COLD;

  // Kind stays zero for a message.
  reg [`OB_OP_W-1:0] c2_op;
  always @* begin
    c2_op = {`OB_OP_W{1'b0}};
    c2_op[`OB_OP_TYPE] = c2_type_reg;
    c2_op[`OB_OP_REJ] = c2_rej;
    c2_op[`OB_OP_IS_MSG] = 1'b1;
    c2_op[`OB_OP_STALE] = c2_stale_reg;
    c2_op[`OB_OP_SIDE] = c2_side_reg;
    c2_op[`OB_OP_INC] = c2_inc_reg;
    c2_op[`OB_OP_INST] = c2_inst_reg;
    c2_op[`OB_OP_BUCKET] = {{(16 - `OB_BUCKET_W) {1'b0}}, c2_bucket_reg};
    c2_op[`OB_OP_CHAN] = c2_chan_reg;
    c2_op[`OB_OP_PATH] = c2_path;
    c2_op[`OB_OP_USE_OTAB] = c2_use_ok && c2_otab_type_reg;
    c2_op[`OB_OP_USE_ROW] = c2_use_ok && c2_row_type_reg && c2_cold;
    c2_op[`OB_OP_GAP] = c2_gap_reg;
    c2_op[`OB_OP_WAIT] = c2_wait_reg;
    c2_op[`OB_OP_EPOCH] = c2_epoch_reg;
    c2_op[`OB_OP_SEQ] = c2_seq_reg;
    c2_op[`OB_OP_ID] = c2_id_reg;
    c2_op[`OB_OP_PRICE] = c2_price_reg;
    c2_op[`OB_OP_QTY] = c2_qty_reg;
  end

  assign chk_valid = c2_valid_reg;
  assign chk_op = c2_op;
  assign chk_park = c2_park;

  // Operation that C2 takes next, for the fill rule of the issue stage
  assign chk_next_valid = c1_valid_reg;
  assign chk_next_inst = c1_inst_reg;

  // C1 ENGINE LOOKAHEAD
  // The issue stage keeps spare work off the lookup that an engine message
  // in C1 will want in its first frame. The path is read from the binding a
  // cycle early and the C1 rejects are left out, so the guess errs towards
  // an engine read. It is given only while C0 is empty, as at the rated
  // input, because behind a FIFO backlog no latency limit applies and held
  // visits only turn urgent sooner.
  wire c1_owned = !c1_range_reg && !c1_is_epoch;
  reg c1_bound;
  integer c1_engine;
  always @* begin
    c1_bound = 1'b0;
    for (c1_engine = 0; c1_engine < `OB_ENGINES; c1_engine = c1_engine + 1) begin
      if (bind_valid[c1_engine] && (bind_inst[c1_engine*`OB_INST_W+:`OB_INST_W] ==
                                    c1_inst_reg[`OB_INST_W-1:0])) begin
        c1_bound = 1'b1;
      end
    end
  end

  wire c1_parked = park_valid && (c1_inst_reg[`OB_INST_W-1:0] == park_inst);
  assign chk_next_hot = c1_valid_reg && !c0_valid_reg && c1_owned && c1_bound && !c1_parked &&
      c1_otab_type && (c1_rej_reg == `OB_R_NONE);
  assign chk_next_bank = c1_bucket_reg[0];

  // Instrument held in C2, for the migration start
  assign chk_wait_valid = c2_valid_reg && c2_owned && !chk_ready;
  assign chk_wait_inst = c2_inst_reg[`OB_INST_W-1:0];

endmodule
