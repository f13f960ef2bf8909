// Order table: two-bank bucket read-modify-write with an overflow CAM.
`include "ob_defs.vh"

// Bounds of a range macro, for field widths
`define OB_OTAB_MSB(range) (1 ? range)
`define OB_OTAB_LSB(range) (0 ? range)

module ob_otab (
    input  wire                            clk,
    input  wire                            book_rst,
    input  wire                            phase,
    input  wire                            iss_valid,
    input  wire [            `OB_OP_W-1:0] iss_op,
    input  wire                            iss_next_valid,  // issue register inputs of ob_hzd
    input  wire [            `OB_OP_W-1:0] iss_next_op,
    input  wire [`OB_PURGE*`OB_INST_W-1:0] purge_inst,
    input  wire [    `OB_PURGE_MASK_W-1:0] purge_mask,
    output wire                            dec_valid,
    output wire [            `OB_OP_W-1:0] dec_op,
    output wire [           `OB_DEC_W-1:0] dec_info,
    output wire                            bk_valid,
    output wire [            `OB_OP_W-1:0] bk_op,
    output wire [           `OB_DEC_W-1:0] bk_info,
    output wire [             `OB_CAM_W:0] cam_used,
    output wire [         `OB_ORDER_W-1:0] way_count,
    output wire                            init_done,
    // rescan scan paths
    output wire [           `OB_CAM_W-1:0] dec_cam_index,
    output wire [ `OB_WAYS*`OB_SLOT_W-1:0] dec_image,
    input  wire [                     7:0] cam_rd_row,
    output wire [ `OB_WAYS*`OB_SLOT_W-1:0] cam_rd_image
);

  localparam integer WAYS = `OB_WAYS;
  localparam integer WAY_W = `OB_WAY_W;
  localparam integer SLOT_W = `OB_SLOT_W;
  localparam integer BUCKET_BITS = `OB_WAYS * `OB_SLOT_W;
  localparam integer ROWS = `OB_BANK_ROWS;
  localparam integer ROW_W = `OB_BANK_ROW_W;
  localparam integer PURGE = `OB_PURGE;
  localparam integer INST_W = `OB_INST_W;
  localparam integer INC_VALS = `OB_INC_VALS;
  localparam integer CAM_W = `OB_CAM_W;
  localparam integer SLOT_INST_W = `OB_OTAB_MSB(`OB_SLOT_INST) - `OB_OTAB_LSB(`OB_SLOT_INST) + 1;
  localparam integer OP_INST_LSB = `OB_OTAB_LSB(`OB_OP_INST);
  localparam integer SLOT_INST_LSB = `OB_OTAB_LSB(`OB_SLOT_INST);
  localparam integer ROW_LSB = `OB_OP_BANK + 1;

  integer way;
  integer image_way;

  // ISSUE FRAME (F)
  // A table operation reads its bank in F when phase equals the bank and in
  // F+1 otherwise. Any other operation takes F unless the late operation of
  // the previous frame holds it, so one operation at most enters the lookup
  // (T0) in a cycle and the lookup keeps issue order.
  wire iss_table;
  wire iss_late;
  reg late_valid_reg;
  reg [`OB_OP_W-1:0] late_op_reg;

  assign iss_table = iss_op[`OB_OP_USE_OTAB];
  assign iss_late = iss_valid && (iss_table ? (iss_op[`OB_OP_BANK] != phase) : late_valid_reg);

  always @(posedge clk) begin
    if (book_rst) begin
      late_valid_reg <= 1'b0;
    end else begin
      late_valid_reg <= iss_late;
    end
  end

  always @(posedge clk) begin
    if (iss_late) begin
      late_op_reg <= iss_op;
    end
  end

  // LOOKUP ENTRY (T0)
  wire rd_valid;
  wire [`OB_OP_W-1:0] rd_op;
  wire rd_touch;

  assign rd_valid = late_valid_reg || (iss_valid && !iss_late);
  assign rd_op = late_valid_reg ? late_op_reg : iss_op;
  assign rd_touch = rd_valid && rd_op[`OB_OP_USE_OTAB] &&
      (rd_op[`OB_OP_IS_MSG] || (rd_op[`OB_OP_KIND] == `OB_K_WALK));

  // LOOKUP ENTRY OF THE NEXT CYCLE
  // The same selection one cycle ahead, from the issue register inputs of
  // ob_hzd, for the bucket RAM port registers. The phase toggles every cycle
  // and is 0 in the first cycle after book_rst.
  wire phase_next = !book_rst && !phase;
  wire late_next = !book_rst && iss_late;
  wire next_table = iss_next_op[`OB_OP_USE_OTAB];
  wire next_late = iss_next_valid && (next_table ? (iss_next_op[`OB_OP_BANK] != phase_next) :
      late_next);
  wire rd_valid_next = late_next || (iss_next_valid && !next_late);
  // Only the fields of the lookup are needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`OB_OP_W-1:0] rd_op_next = late_next ? iss_op : iss_next_op;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rd_touch_next = rd_valid_next && rd_op_next[`OB_OP_USE_OTAB] &&
      (rd_op_next[`OB_OP_IS_MSG] || (rd_op_next[`OB_OP_KIND] == `OB_K_WALK));
  wire rd_bank_next = rd_op_next[`OB_OP_BANK];
  wire [ROW_W-1:0] rd_row_next = rd_op_next[ROW_LSB+:ROW_W];

  // INIT WALK
  reg init_busy_reg;
  reg init_done_reg;
  reg [ROW_W-1:0] init_row_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      init_busy_reg <= 1'b1;
      init_done_reg <= 1'b0;
      init_row_reg  <= {ROW_W{1'b0}};
    end else if (init_busy_reg) begin
      init_row_reg <= init_row_reg + 1'b1;
      if (init_row_reg == {ROW_W{1'b1}}) begin
        init_busy_reg <= 1'b0;
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  wire init_busy_next = book_rst || (init_busy_reg && (init_row_reg != {ROW_W{1'b1}}));
  wire [ROW_W-1:0] init_row_next = book_rst ? {ROW_W{1'b0}} :
      (init_busy_reg ? init_row_reg + 1'b1 : init_row_reg);

  // PIPELINE REGISTERS
  reg t1_valid_reg;
  reg t1_late_reg;
  reg t1_touch_reg;
  reg [`OB_OP_W-1:0] t1_op_reg;

  reg t2_valid_reg;
  reg t2_late_reg;
  reg t2_touch_reg;
  reg t2_commit_reg;
  reg [`OB_OP_W-1:0] t2_op_reg;
  reg [BUCKET_BITS-1:0] t2_bucket_reg;
  reg [WAYS-1:0] t2_free_reg;
  reg [WAYS-1:0] t2_dead_reg;
  reg t2_way_hit_reg;
  reg [WAY_W-1:0] t2_way_index_reg;
  reg t2_cam_hit_reg;
  reg [CAM_W-1:0] t2_cam_index_reg;
  reg [SLOT_W-1:0] t2_hit_slot_reg;

  reg dec_valid_reg;
  reg dec_late_reg;
  reg [`OB_OP_W-1:0] dec_op_reg;
  reg [`OB_DEC_W-1:0] dec_info_reg;
  reg t3_commit_reg;
  reg t3_we_reg;
  reg t3_bank_reg;
  reg [ROW_W-1:0] t3_row_reg;
  reg [BUCKET_BITS-1:0] t3_image_reg;
  reg t3_cam_we_reg;
  reg [CAM_W-1:0] t3_cam_index_reg;
  reg [SLOT_W-1:0] t3_cam_slot_reg;

  // BUCKET RAMS
  // The port controls are formed one cycle ahead and registered in the RAM
  // wrapper, one copy per group of eight macros, because a single driver of
  // the address of every macro of a bank misses the clock by far. Deep
  // macros keep the write data to four macro pins per bit. The write data
  // comes from the T3 register in the cycle of the write.
  localparam integer BANK_ROW_COST = 400;
  localparam integer BANK_GROUP = 8;

  wire [BUCKET_BITS-1:0] bank_rdata[0:1];
  wire bucket_we_next;
  wire [ROW_W-1:0] t2_row = t2_op_reg[ROW_LSB+:ROW_W];
  wire [BUCKET_BITS-1:0] ram_wdata = init_busy_reg ? {BUCKET_BITS{1'b0}} : t3_image_reg;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire read_en_next;
      wire write_en_next;
      wire ram_en_next;
      wire ram_we_next;
      wire [ROW_W-1:0] ram_addr_next;

      assign read_en_next = rd_touch_next && (rd_bank_next == bank);
      assign write_en_next = !book_rst && bucket_we_next && (t2_op_reg[`OB_OP_BANK] == bank);
      assign ram_en_next = init_busy_next || read_en_next || write_en_next;
      assign ram_we_next = init_busy_next || write_en_next;
      assign ram_addr_next = init_busy_next ? init_row_next :
          (write_en_next ? t2_row : rd_row_next);

      ob_ram_1rw #(
          .DEPTH   (ROWS),
          .WIDTH   (BUCKET_BITS),
          .ADDR_W  (ROW_W),
          .AHEAD   (1),
          .ROW_COST(BANK_ROW_COST),
          .GROUP   (BANK_GROUP)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en_next),
          .we   (ram_we_next),
          .addr (ram_addr_next),
          .wdata(ram_wdata),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // T1 BUCKET AND FORWARD
  // Only the op in T3 can hold a newer image than the RAM. Reads of one bank
  // are an even number of cycles apart, so the op in T2 uses the other bank
  // and every older op of this bank wrote before the read in T0.
  wire t1_bank;
  wire [ROW_W-1:0] t1_row;
  wire t1_forward;
  wire [BUCKET_BITS-1:0] t1_bucket;
  wire [`OB_SLOT_ID] t1_id;
  wire [`OB_SLOT_INST] t1_inst;
  wire [`OB_SLOT_INC] t1_inc;

  assign t1_bank = t1_op_reg[`OB_OP_BANK];
  assign t1_row = t1_op_reg[ROW_LSB+:ROW_W];
  assign t1_forward = t3_we_reg && (t3_bank_reg == t1_bank) && (t3_row_reg == t1_row);
  assign t1_bucket = t1_forward ? t3_image_reg : bank_rdata[t1_bank];
  assign t1_id = t1_op_reg[`OB_OP_ID];
  assign t1_inst = t1_op_reg[OP_INST_LSB+:SLOT_INST_W];
  assign t1_inc = t1_op_reg[`OB_OP_INC];

  // CAM KILL OF A COMMIT
  // A committed CLEAR or SNAP_BEGIN invalidates every CAM entry of its
  // instrument in T3. Its dead ways need nothing here, because the next
  // operation of the instrument finds them by its own incarnation.
  wire t2_commit_next;
  wire [`OB_SLOT_INST] t3_commit_inst;

  assign t2_commit_next = t1_valid_reg && t1_op_reg[`OB_OP_IS_MSG] &&
      (t1_op_reg[`OB_OP_REJ] == `OB_R_NONE) &&
      ((t1_op_reg[`OB_OP_TYPE] == `OB_T_CLEAR) || (t1_op_reg[`OB_OP_TYPE] == `OB_T_SNAP_BEGIN));
  assign t3_commit_inst = dec_op_reg[OP_INST_LSB+:SLOT_INST_W];

  // DEAD WAYS
  // A slot of the operation's own instrument with another incarnation is
  // dead, because every older operation of the instrument has passed the
  // table. Slots of other instruments are dead only while the purge table
  // holds their instrument with their incarnation in its mask.
  wire t1_own = t1_op_reg[`OB_OP_IS_MSG];

  // T1 WAY COMPARE
  integer purge_index;
  reg [INC_VALS-1:0] entry_mask;
  reg [SLOT_W-1:0] way_slot;
  reg [  WAYS-1:0] way_hit;
  reg [  WAYS-1:0] way_dead;
  reg [  WAYS-1:0] way_free;
  reg [ WAY_W-1:0] way_hit_index;
  reg [SLOT_W-1:0] way_hit_slot;

  always @* begin
    way_hit_index = {WAY_W{1'b0}};
    way_hit_slot  = {SLOT_W{1'b0}};
    for (way = 0; way < WAYS; way = way + 1) begin
      way_slot = t1_bucket[way*SLOT_W+:SLOT_W];
      way_hit[way] = way_slot[`OB_SLOT_VALID] && (way_slot[`OB_SLOT_ID] == t1_id) &&
          (way_slot[`OB_SLOT_INST] == t1_inst) && (way_slot[`OB_SLOT_INC] == t1_inc);
      way_dead[way] = way_slot[`OB_SLOT_VALID] && t1_own &&
          (way_slot[`OB_SLOT_INST] == t1_inst) && (way_slot[`OB_SLOT_INC] != t1_inc);
      for (purge_index = 0; purge_index < PURGE; purge_index = purge_index + 1) begin
        entry_mask = purge_mask[purge_index*INC_VALS+:INC_VALS];
        if ((way_slot[SLOT_INST_LSB+:INST_W] == purge_inst[purge_index*INST_W+:INST_W]) &&
            entry_mask[way_slot[`OB_SLOT_INC]]) begin
          way_dead[way] = 1'b1;
        end
      end
      way_free[way] = !way_slot[`OB_SLOT_VALID] || way_dead[way];
      if (way_hit[way]) begin
        way_hit_index = way_hit_index | way[WAY_W-1:0];
        way_hit_slot  = way_hit_slot | way_slot;
      end
    end
  end

  // CAM
  wire cam_hit;
  wire [CAM_W-1:0] cam_hit_index;
  wire [SLOT_W-1:0] cam_hit_slot;
  wire cam_free_any;
  wire [CAM_W-1:0] cam_free_index;

  ob_cam u_cam (
      .clk       (clk),
      .book_rst  (book_rst),
      .look_id   (t1_id),
      .look_inst (t1_inst),
      .look_inc  (t1_inc),
      .hit_any   (cam_hit),
      .hit_index (cam_hit_index),
      .hit_slot  (cam_hit_slot),
      .free_any  (cam_free_any),
      .free_index(cam_free_index),
      .wr_valid  (t3_cam_we_reg),
      .wr_index  (t3_cam_index_reg),
      .wr_slot   (t3_cam_slot_reg),
      .kill_valid(t3_commit_reg),
      .kill_inst (t3_commit_inst),
      .rd_row    (cam_rd_row),
      .rd_image  (cam_rd_image),
      .used      (cam_used)
  );

  // T1 TO T2
  always @(posedge clk) begin
    if (book_rst) begin
      t1_valid_reg  <= 1'b0;
      t1_late_reg   <= 1'b0;
      t1_touch_reg  <= 1'b0;
      t2_valid_reg  <= 1'b0;
      t2_late_reg   <= 1'b0;
      t2_touch_reg  <= 1'b0;
      t2_commit_reg <= 1'b0;
    end else begin
      t1_valid_reg  <= rd_valid;
      t1_late_reg   <= late_valid_reg;
      t1_touch_reg  <= rd_touch;
      t2_valid_reg  <= t1_valid_reg;
      t2_late_reg   <= t1_late_reg;
      t2_touch_reg  <= t1_touch_reg;
      t2_commit_reg <= t2_commit_next;
    end
  end

  always @(posedge clk) begin
    t1_op_reg        <= rd_op;
    t2_op_reg        <= t1_op_reg;
    t2_bucket_reg    <= t1_bucket;
    t2_free_reg      <= way_free;
    t2_dead_reg      <= way_dead;
    t2_way_hit_reg   <= |way_hit;
    t2_way_index_reg <= way_hit_index;
    t2_cam_hit_reg   <= cam_hit;
    t2_cam_index_reg <= cam_hit_index;
    t2_hit_slot_reg  <= (|way_hit) ? way_hit_slot : cam_hit_slot;
  end

  // T2 FIRST FREE WAY
  wire free_way_any;
  wire [WAY_W-1:0] free_way_index;

  // Only the index of the free way is needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WAYS-1:0] free_way_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  ob_daisy #(
      .WIDTH  (WAYS),
      .INDEX_W(WAY_W)
  ) u_free_way (
      .req  (t2_free_reg),
      .grant(free_way_grant),
      .index(free_way_index),
      .any  (free_way_any)
  );

  // T2 OPERATION FIELDS
  wire [3:0] op_type;
  wire order_op;
  wire walk_op;
  wire hit;
  wire [`OB_SLOT_QTY] remaining;
  wire [`OB_SLOT_QTY] op_qty;
  wire [`OB_SLOT_PRICE] op_price;
  wire [`OB_SLOT_QTY] remaining_after;
  wire qty_above;
  wire qty_equal;

  assign op_type = t2_op_reg[`OB_OP_TYPE];
  assign order_op = t2_touch_reg && t2_op_reg[`OB_OP_IS_MSG] &&
      (t2_op_reg[`OB_OP_REJ] == `OB_R_NONE);
  assign walk_op = t2_touch_reg && !t2_op_reg[`OB_OP_IS_MSG];
  assign hit = t2_way_hit_reg || t2_cam_hit_reg;
  assign remaining = t2_hit_slot_reg[`OB_SLOT_QTY];
  assign op_qty = t2_op_reg[`OB_OP_QTY];
  assign op_price = t2_op_reg[`OB_OP_PRICE];
  assign remaining_after = remaining - op_qty;
  assign qty_above = op_qty > remaining;
  assign qty_equal = op_qty == remaining;

  // T2 DECISION
  reg [`OB_DEC_W-1:0] dec_info_next;
  reg [SLOT_W-1:0] new_slot;
  reg slot_write;
  reg slot_in_way;
  reg [WAY_W-1:0] slot_way;

  always @* begin
    dec_info_next = {`OB_DEC_W{1'b0}};
    dec_info_next[`OB_DEC_REJ] = t2_op_reg[`OB_OP_REJ];
    dec_info_next[`OB_DEC_SIDE] = t2_op_reg[`OB_OP_SIDE];
    new_slot = t2_hit_slot_reg;
    slot_write = 1'b0;
    slot_in_way = t2_way_hit_reg;
    slot_way = t2_way_index_reg;

    // A key found in a way and in the CAM is an integrity fault. The way
    // copy decides, and the book path marks its side faulted.
    if (order_op) begin
      dec_info_next[`OB_DEC_FAULT] = t2_way_hit_reg && t2_cam_hit_reg;
      case (op_type)
        `OB_T_ADD, `OB_T_SNAP_LEVEL: begin
          new_slot = {SLOT_W{1'b0}};
          new_slot[`OB_SLOT_VALID] = 1'b1;
          new_slot[`OB_SLOT_INC] = t2_op_reg[`OB_OP_INC];
          new_slot[`OB_SLOT_ID] = t2_op_reg[`OB_OP_ID];
          new_slot[`OB_SLOT_INST] = t2_op_reg[OP_INST_LSB+:SLOT_INST_W];
          new_slot[`OB_SLOT_SIDE] = t2_op_reg[`OB_OP_SIDE];
          new_slot[`OB_SLOT_PRICE] = op_price;
          new_slot[`OB_SLOT_QTY] = op_qty;
          slot_in_way = free_way_any;
          slot_way = free_way_index;
          if (hit) begin
            dec_info_next[`OB_DEC_REJ] = `OB_R_DUP_ORDER;
            if (t2_way_hit_reg && t2_cam_hit_reg) begin
              dec_info_next[`OB_DEC_SIDE] = t2_hit_slot_reg[`OB_SLOT_SIDE];
            end
          end else if (free_way_any || cam_free_any) begin
            slot_write = 1'b1;
            dec_info_next[`OB_DEC_ADD_V] = 1'b1;
            dec_info_next[`OB_DEC_ADD_CNT] = 1'b1;
            dec_info_next[`OB_DEC_ADD_PRICE] = op_price;
            dec_info_next[`OB_DEC_ADD_QTY] = op_qty;
          end else begin
            dec_info_next[`OB_DEC_REJ] = `OB_R_TABLE_FULL;
          end
        end

        `OB_T_MODIFY: begin
          if (!hit) begin
            dec_info_next[`OB_DEC_REJ] = `OB_R_UNKNOWN;
          end else begin
            slot_write = 1'b1;
            new_slot[`OB_SLOT_PRICE] = op_price;
            new_slot[`OB_SLOT_QTY] = op_qty;
            dec_info_next[`OB_DEC_SIDE] = t2_hit_slot_reg[`OB_SLOT_SIDE];
            dec_info_next[`OB_DEC_SUB_V] = 1'b1;
            dec_info_next[`OB_DEC_SUB_CNT] = 1'b1;
            dec_info_next[`OB_DEC_SUB_PRICE] = t2_hit_slot_reg[`OB_SLOT_PRICE];
            dec_info_next[`OB_DEC_SUB_QTY] = remaining;
            dec_info_next[`OB_DEC_ADD_V] = 1'b1;
            dec_info_next[`OB_DEC_ADD_CNT] = 1'b1;
            dec_info_next[`OB_DEC_ADD_PRICE] = op_price;
            dec_info_next[`OB_DEC_ADD_QTY] = op_qty;
          end
        end

        `OB_T_EXECUTE, `OB_T_CANCEL: begin
          if (!hit) begin
            dec_info_next[`OB_DEC_REJ] = `OB_R_UNKNOWN;
          end else if (qty_above) begin
            dec_info_next[`OB_DEC_SIDE] = t2_hit_slot_reg[`OB_SLOT_SIDE];
            dec_info_next[`OB_DEC_REJ]  = `OB_R_BAD_QTY;
          end else begin
            slot_write = 1'b1;
            new_slot[`OB_SLOT_VALID] = !qty_equal;
            new_slot[`OB_SLOT_QTY] = remaining_after;
            dec_info_next[`OB_DEC_SIDE] = t2_hit_slot_reg[`OB_SLOT_SIDE];
            dec_info_next[`OB_DEC_SUB_V] = 1'b1;
            dec_info_next[`OB_DEC_SUB_CNT] = qty_equal;
            dec_info_next[`OB_DEC_SUB_PRICE] = t2_hit_slot_reg[`OB_SLOT_PRICE];
            dec_info_next[`OB_DEC_SUB_QTY] = op_qty;
          end
        end

        `OB_T_DELETE: begin
          if (!hit) begin
            dec_info_next[`OB_DEC_REJ] = `OB_R_UNKNOWN;
          end else begin
            slot_write = 1'b1;
            new_slot[`OB_SLOT_VALID] = 1'b0;
            dec_info_next[`OB_DEC_SIDE] = t2_hit_slot_reg[`OB_SLOT_SIDE];
            dec_info_next[`OB_DEC_SUB_V] = 1'b1;
            dec_info_next[`OB_DEC_SUB_CNT] = 1'b1;
            dec_info_next[`OB_DEC_SUB_PRICE] = t2_hit_slot_reg[`OB_SLOT_PRICE];
            dec_info_next[`OB_DEC_SUB_QTY] = remaining;
          end
        end

        default: begin
        end
      endcase
    end

    // RESCAN LOCATION
    // The order's slot is a CAM entry, for the scanned-location rule.
    dec_info_next[`OB_DEC_IN_CAM] = slot_write && !slot_in_way;
  end

  // T2 WRITE IMAGE
  // Every bucket write also drops the dead slots, not only a walk visit.
  reg [BUCKET_BITS-1:0] image_next;
  reg [SLOT_W-1:0] image_slot;
  wire cam_we_next;

  always @* begin
    for (image_way = 0; image_way < WAYS; image_way = image_way + 1) begin
      image_slot = t2_bucket_reg[image_way*SLOT_W+:SLOT_W];
      if (t2_dead_reg[image_way]) begin
        image_slot[`OB_SLOT_VALID] = 1'b0;
      end
      if (slot_write && slot_in_way && (slot_way == image_way[WAY_W-1:0])) begin
        image_slot = new_slot;
      end
      image_next[image_way*SLOT_W+:SLOT_W] = image_slot;
    end
  end

  assign bucket_we_next = walk_op || (slot_write && slot_in_way);
  assign cam_we_next = slot_write && !slot_in_way;

  // T2 TO T3
  always @(posedge clk) begin
    if (book_rst) begin
      dec_valid_reg <= 1'b0;
      dec_late_reg  <= 1'b0;
      t3_commit_reg <= 1'b0;
      t3_we_reg     <= 1'b0;
      t3_cam_we_reg <= 1'b0;
    end else begin
      dec_valid_reg <= t2_valid_reg;
      dec_late_reg  <= t2_late_reg;
      t3_commit_reg <= t2_commit_reg;
      t3_we_reg     <= bucket_we_next;
      t3_cam_we_reg <= cam_we_next;
    end
  end

  always @(posedge clk) begin
    dec_op_reg       <= t2_op_reg;
    dec_info_reg     <= dec_info_next;
    t3_bank_reg      <= t2_op_reg[`OB_OP_BANK];
    t3_row_reg       <= t2_op_reg[ROW_LSB+:ROW_W];
    t3_image_reg     <= image_next;
    t3_cam_index_reg <= t2_cam_hit_reg ? t2_cam_index_reg : cam_free_index;
    t3_cam_slot_reg  <= new_slot;
  end

  // WAY COUNT
  // Ways that hold an order, moved by every bucket write by the ways it
  // fills less the ways it empties. The bucket in T2 is the one the write
  // replaces, because only T3 can hold a newer image and T1 forwards it.
  localparam integer ORDER_W = `OB_ORDER_W;
  reg [WAYS-1:0] t3_before_reg;
  reg [ORDER_W-1:0] way_count_reg;
  reg [ORDER_W-1:0] ways_before;
  reg [ORDER_W-1:0] ways_after;
  integer count_way;
  integer before_way;

  always @(posedge clk) begin
    for (before_way = 0; before_way < WAYS; before_way = before_way + 1) begin
      t3_before_reg[before_way] <= t2_bucket_reg[before_way*SLOT_W+`OB_SLOT_VALID];
    end
  end

  always @* begin
    ways_before = {ORDER_W{1'b0}};
    ways_after  = {ORDER_W{1'b0}};
    for (count_way = 0; count_way < WAYS; count_way = count_way + 1) begin
      ways_before = ways_before + {{(ORDER_W - 1) {1'b0}}, t3_before_reg[count_way]};
      ways_after = ways_after + {{(ORDER_W - 1) {1'b0}}, t3_image_reg[count_way*SLOT_W+`OB_SLOT_VALID]};
    end
  end

  always @(posedge clk) begin
    if (book_rst) begin
      way_count_reg <= {ORDER_W{1'b0}};
    end else if (t3_we_reg) begin
      way_count_reg <= way_count_reg + ways_after - ways_before;
    end
  end

  assign way_count = way_count_reg;

  assign dec_valid = dec_valid_reg;
  assign dec_op = dec_op_reg;
  assign dec_info = dec_info_reg;

  // RESCAN VIEW OF T3
  // The CAM entry and the bucket image written in T3, which for a walk
  // visit is the bucket with its dead slots dropped.
  assign dec_cam_index = t3_cam_index_reg;
  assign dec_image = t3_image_reg;

  // BOOK BUS (B0 = F+4)
  // An operation read in F leaves the decision register one cycle before
  // B0 and takes one more register here. A late one is still deciding in
  // T2 then, and both never meet because each frame carries one operation.
  reg bk_valid_reg;
  reg [`OB_OP_W-1:0] bk_op_reg;
  reg [`OB_DEC_W-1:0] bk_info_reg;
  wire bk_from_t2 = t2_valid_reg && t2_late_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      bk_valid_reg <= 1'b0;
    end else begin
      bk_valid_reg <= bk_from_t2 || (dec_valid_reg && !dec_late_reg);
    end
  end

  always @(posedge clk) begin
    bk_op_reg   <= bk_from_t2 ? t2_op_reg : dec_op_reg;
    bk_info_reg <= bk_from_t2 ? dec_info_next : dec_info_reg;
  end

  assign bk_valid = bk_valid_reg;
  assign bk_op = bk_op_reg;
  assign bk_info = bk_info_reg;

endmodule

`undef OB_OTAB_MSB
`undef OB_OTAB_LSB
