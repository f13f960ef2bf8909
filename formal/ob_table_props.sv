// Proof wrapper of the order table's live quantity at one price.
`include "ob_defs.vh"

module ob_table_props (
    input logic                            clk,
    input logic                            book_rst,
    input logic                            iss_next_valid,
    input logic [            `OB_OP_W-1:0] iss_next_op,
    input logic [`OB_PURGE*`OB_INST_W-1:0] purge_inst,
    input logic [    `OB_PURGE_MASK_W-1:0] purge_mask,
    input logic [                     7:0] cam_rd_row,
    // symbolic key, held for the whole run
    input logic [                    15:0] key_inst,
    input logic                            key_side,
    input logic [                    31:0] key_price,
    input logic [           `OB_INC_W-1:0] key_inc,
    input logic [         `OB_BUCKET_W-1:0] hash_key
);

  localparam int Ways = `OB_WAYS;
  localparam int SlotW = `OB_SLOT_W;
  localparam int Rows = `OB_BANK_ROWS;
  localparam int CamEntries = `OB_CAM;
  localparam int BucketW = `OB_BUCKET_W;
  localparam int IncVals = `OB_INC_VALS;

  // PHASE
  logic phase;
  always @(posedge clk) begin
    if (book_rst) phase <= 1'b0;
    else phase <= ~phase;
  end

  // ISSUE REGISTER
  logic                iss_valid;
  logic [`OB_OP_W-1:0] iss_op;
  always @(posedge clk) begin
    iss_valid <= !book_rst && iss_next_valid;
    if (iss_next_valid) iss_op <= iss_next_op;
  end

  // DESIGN
  logic                           dec_valid;
  logic [           `OB_OP_W-1:0] dec_op;
  logic [          `OB_DEC_W-1:0] dec_info;
  logic                           bk_valid;
  logic [           `OB_OP_W-1:0] bk_op;
  logic [          `OB_DEC_W-1:0] bk_info;
  logic [            `OB_CAM_W:0] cam_used;
  logic [        `OB_ORDER_W-1:0] way_count;
  logic                           otab_init_done;
  logic [          `OB_CAM_W-1:0] dec_cam_index;
  logic [`OB_WAYS*`OB_SLOT_W-1:0] dec_image;
  logic [`OB_WAYS*`OB_SLOT_W-1:0] cam_rd_image;

  ob_otab u_otab (
      .clk           (clk),
      .book_rst      (book_rst),
      .phase         (phase),
      .iss_valid     (iss_valid),
      .iss_op        (iss_op),
      .iss_next_valid(!book_rst && iss_next_valid),
      .iss_next_op   (iss_next_op),
      .purge_inst    (purge_inst),
      .purge_mask    (purge_mask),
      .dec_valid     (dec_valid),
      .dec_op        (dec_op),
      .dec_info      (dec_info),
      .bk_valid      (bk_valid),
      .bk_op         (bk_op),
      .bk_info       (bk_info),
      .cam_used      (cam_used),
      .way_count     (way_count),
      .init_done     (otab_init_done),
      .dec_cam_index (dec_cam_index),
      .dec_image     (dec_image),
      .cam_rd_row    (cam_rd_row),
      .cam_rd_image  (cam_rd_image)
  );

  // RESET
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  assume property (@(posedge clk) started || book_rst);

  wire idle = !started || book_rst;

  // SYMBOLIC KEY
  // One instrument, side, price and live incarnation per run, so a proof
  // for every run is a proof for every key.
  logic [15:0] key_inst_reg;
  logic key_side_reg;
  logic [31:0] key_price_reg;
  logic [`OB_INC_W-1:0] key_inc_reg;
  logic [BucketW-1:0] hash_key_reg;

  always @(posedge clk) begin
    key_inst_reg  <= key_inst;
    key_side_reg  <= key_side;
    key_price_reg <= key_price;
    key_inc_reg   <= key_inc;
    hash_key_reg  <= hash_key;
  end

  assume property (@(posedge clk)
      !started || (key_inst == key_inst_reg && key_side == key_side_reg &&
                   key_price == key_price_reg && key_inc == key_inc_reg &&
                   hash_key == hash_key_reg));
  assume property (@(posedge clk) key_inst < 16'(`OB_INST));

  // ISSUE RULES
  // The frame rules of ob_hzd, as in the path proof (ob_flow_chk and
  // ob_otab_chk assert them).
  logic late_prev;
  logic late_table_prev;
  logic late_bank_prev;
  logic owner_prev;
  logic [15:0] inst_prev;

  wire [15:0] iss_inst = iss_op[`OB_OP_INST];
  wire iss_table = iss_valid && iss_op[`OB_OP_USE_OTAB];
  wire iss_owner = iss_valid && (iss_op[`OB_OP_IS_MSG] || iss_op[`OB_OP_KIND] != `OB_K_WALK);
  wire read_now_table = iss_table && iss_op[`OB_OP_BANK] == phase;
  wire iss_late = iss_valid && (iss_op[`OB_OP_USE_OTAB] ? iss_op[`OB_OP_BANK] != phase : late_prev);

  always @(posedge clk) begin
    if (book_rst) begin
      late_prev <= 1'b0;
      late_table_prev <= 1'b0;
      owner_prev <= 1'b0;
    end else begin
      late_prev <= iss_late;
      late_table_prev <= iss_late && iss_table;
      owner_prev <= iss_owner;
    end
    late_bank_prev <= iss_op[`OB_OP_BANK];
    inst_prev <= iss_inst;
  end

  assume property (@(posedge clk) idle || !iss_valid || otab_init_done);
  assume property (@(posedge clk) idle || !(read_now_table && late_prev));
  assume property (@(posedge clk)
      idle || !(late_table_prev && read_now_table) || iss_op[`OB_OP_BANK] != late_bank_prev);
  assume property (@(posedge clk) idle || !(iss_owner && owner_prev) || iss_inst != inst_prev);
  assume property (@(posedge clk) !book_rst || !iss_valid);
  assume property (@(posedge clk) !iss_valid || iss_op[`OB_OP_IS_MSG] || iss_op[`OB_OP_KIND] != 2'd3);
  assume property (@(posedge clk)
      !iss_valid || iss_op[`OB_OP_IS_MSG] || iss_op[`OB_OP_KIND] != `OB_K_WALK ||
      iss_op[`OB_OP_USE_OTAB]);
  assume property (@(posedge clk)
      !iss_valid || iss_op[`OB_OP_IS_MSG] || iss_op[`OB_OP_KIND] == `OB_K_WALK ||
      !iss_op[`OB_OP_USE_OTAB]);

  // KEYS
  // ob_check gives every message an instrument below OB_INST and the bucket
  // of its key, and ob_hzd issues a message with the live incarnation of its
  // instrument. The hash is a fixed function of the key here, which is all
  // the table relies on. Walk visits name any bucket.
  function automatic logic [BucketW-1:0] bucket_of(input logic [63:0] id, input logic [15:0] inst);
    return id[BucketW-1:0] ^ id[2*BucketW-1:BucketW] ^ hash_key_reg ^ BucketW'(inst);
  endfunction

  wire iss_msg = iss_valid && iss_op[`OB_OP_IS_MSG];
  wire iss_order = iss_msg && iss_op[`OB_OP_REJ] == `OB_R_NONE;

  assume property (@(posedge clk)
      !iss_order || (iss_inst < 16'(`OB_INST) &&
                     iss_op[`OB_OP_BUCKET] == 16'(bucket_of(iss_op[`OB_OP_ID], iss_inst))));
  assume property (@(posedge clk)
      !iss_valid || iss_op[`OB_OP_IS_MSG] || (iss_op[`OB_OP_BUCKET] >> BucketW) == 16'd0);
  assume property (@(posedge clk)
      !iss_order || iss_inst != key_inst_reg || iss_op[`OB_OP_INC] == key_inc_reg);

  // SMALL KEYS
  // Order IDs below 16, in the operations and so in every valid slot.
`ifdef ID_SMALL
  localparam int IdBits = 4;

  assume property (@(posedge clk) !iss_order || (iss_op[`OB_OP_ID] >> IdBits) == 64'd0);
`endif

  // A CLEAR or SNAP_BEGIN of the key's instrument moves its live incarnation,
  // which this proof holds fixed. Such commits of the other instrument run.
  assume property (@(posedge clk)
      !iss_order || iss_inst != key_inst_reg ||
      (iss_op[`OB_OP_TYPE] != `OB_T_CLEAR && iss_op[`OB_OP_TYPE] != `OB_T_SNAP_BEGIN));

  // The purge table never holds the live incarnation of its instrument
  // (a_mask_live of ob_rebuild_chk).
  generate
    for (genvar entry = 0; entry < `OB_PURGE; entry++) begin : g_purge
      assume property (@(posedge clk)
          purge_inst[entry*`OB_INST_W+:`OB_INST_W] != key_inst_reg[`OB_INST_W-1:0] ||
          !purge_mask[entry*IncVals+key_inc_reg]);
    end
  endgenerate

  // TABLE CONTENTS
  logic [SlotW-1:0] way_slot[2][Rows][Ways];
  logic [SlotW-1:0] cam_slot[CamEntries];
  logic cam_valid[CamEntries];

  always_comb begin
    for (int row = 0; row < Rows; row++) begin
      for (int way = 0; way < Ways; way++) begin
        way_slot[0][row][way] = u_otab.g_bank[0].u_ram.g_flop.mem[row][way*SlotW+:SlotW];
        way_slot[1][row][way] = u_otab.g_bank[1].u_ram.g_flop.mem[row][way*SlotW+:SlotW];
      end
    end
    for (int entry = 0; entry < CamEntries; entry++) begin
      cam_slot[entry]  = u_otab.u_cam.g_bank[0].u_bank.slot_reg[entry];
      cam_valid[entry] = u_otab.u_cam.g_bank[0].u_bank.valid_reg[entry];
    end
  end

  function automatic logic at_key(input logic [SlotW-1:0] slot);
    return slot[`OB_SLOT_INST] == key_inst_reg[10:0] && slot[`OB_SLOT_SIDE] == key_side_reg &&
        slot[`OB_SLOT_PRICE] == key_price_reg && slot[`OB_SLOT_INC] == key_inc_reg;
  endfunction

  function automatic logic same_key(input logic [SlotW-1:0] a, input logic [SlotW-1:0] b);
    return a[`OB_SLOT_ID] == b[`OB_SLOT_ID] && a[`OB_SLOT_INST] == b[`OB_SLOT_INST] &&
        a[`OB_SLOT_INC] == b[`OB_SLOT_INC];
  endfunction

  // LIVE ORDERS AT THE KEY
  // Counted per bucket and per CAM entry, so that each sum is over four
  // slots at most. The table holds at the key the sum over the parts, so the
  // per-part properties below give the table's change as their sum.
  localparam int Parts = 2 * Rows + CamEntries;
  localparam int PartCountW = 3;
  localparam int PartQtyW = 34;

  logic [Parts-1:0][PartCountW-1:0] part_count;
  logic [Parts-1:0][PartQtyW-1:0] part_qty;

  always_comb begin
    for (int part = 0; part < Parts; part++) begin
      part_count[part] = '0;
      part_qty[part]   = '0;
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < Rows; row++) begin
        for (int way = 0; way < Ways; way++) begin
          if (way_slot[bank][row][way][`OB_SLOT_VALID] && at_key(way_slot[bank][row][way])) begin
            part_count[row*2+bank] = part_count[row*2+bank] + 1'b1;
            part_qty[row*2+bank] = part_qty[row*2+bank] +
                PartQtyW'(way_slot[bank][row][way][`OB_SLOT_QTY]);
          end
        end
      end
    end
    for (int entry = 0; entry < CamEntries; entry++) begin
      if (cam_valid[entry] && at_key(cam_slot[entry])) begin
        part_count[2*Rows+entry] = 1'b1;
        part_qty[2*Rows+entry]   = PartQtyW'(cam_slot[entry][`OB_SLOT_QTY]);
      end
    end
  end

  // DECISION AT THE KEY
  // The decision register holds the operation whose bucket and CAM writes
  // land at the end of this cycle. Its slot is in the CAM entry or the
  // bucket that the operation writes.
  wire dec_here = dec_valid && dec_info[`OB_DEC_REJ] == `OB_R_NONE &&
      dec_op[`OB_OP_INST] == key_inst_reg && dec_info[`OB_DEC_SIDE] == key_side_reg;
  wire dec_sub = dec_here && dec_info[`OB_DEC_SUB_V] && dec_info[`OB_DEC_SUB_PRICE] == key_price_reg;
  wire dec_add = dec_here && dec_info[`OB_DEC_ADD_V] && dec_info[`OB_DEC_ADD_PRICE] == key_price_reg;

  wire [PartCountW-1:0] count_change = (dec_add ? PartCountW'(dec_info[`OB_DEC_ADD_CNT]) : '0) -
      (dec_sub ? PartCountW'(dec_info[`OB_DEC_SUB_CNT]) : '0);
  wire [PartQtyW-1:0] qty_change = (dec_add ? PartQtyW'(dec_info[`OB_DEC_ADD_QTY]) : '0) -
      (dec_sub ? PartQtyW'(dec_info[`OB_DEC_SUB_QTY]) : '0);
  wire [$clog2(Parts)-1:0] dec_part = dec_info[`OB_DEC_IN_CAM] ?
      $clog2(Parts)'(2 * Rows + int'(u_otab.t3_cam_index_reg)) :
      $clog2(Parts)'({u_otab.t3_row_reg, u_otab.t3_bank_reg});

  logic [Parts-1:0][PartCountW-1:0] count_expected_reg;
  logic [Parts-1:0][PartQtyW-1:0] qty_expected_reg;
  logic checked_reg;

  always @(posedge clk) begin
    for (int part = 0; part < Parts; part++) begin
      count_expected_reg[part] <= part_count[part] + (dec_part == part ? count_change : '0);
      qty_expected_reg[part] <= part_qty[part] + (dec_part == part ? qty_change : '0);
    end
    checked_reg <= !idle && otab_init_done;
  end

  // KEY UNIQUENESS
  // A key is held by at most one valid way of its bucket and the CAM, so a
  // lookup finds one slot at most.
  logic unique_ways;
  logic unique_cam;

  always_comb begin
    unique_ways = 1'b1;
    unique_cam  = 1'b1;
    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < Rows; row++) begin
        for (int way = 0; way < Ways; way++) begin
          for (int other = way + 1; other < Ways; other++) begin
            if (way_slot[bank][row][way][`OB_SLOT_VALID] &&
                way_slot[bank][row][other][`OB_SLOT_VALID] &&
                same_key(way_slot[bank][row][way], way_slot[bank][row][other]))
              unique_ways = 1'b0;
          end
          for (int entry = 0; entry < CamEntries; entry++) begin
            if (way_slot[bank][row][way][`OB_SLOT_VALID] && cam_valid[entry] &&
                same_key(way_slot[bank][row][way], cam_slot[entry]) &&
                bucket_of(cam_slot[entry][`OB_SLOT_ID], 16'(cam_slot[entry][`OB_SLOT_INST])) ==
                BucketW'({row, bank[0]}))
              unique_cam = 1'b0;
          end
        end
      end
    end
    for (int entry = 0; entry < CamEntries; entry++) begin
      for (int other = entry + 1; other < CamEntries; other++) begin
        if (cam_valid[entry] && cam_valid[other] && same_key(cam_slot[entry], cam_slot[other]))
          unique_cam = 1'b0;
      end
    end
  end

  // HELPERS
  // A lookup reads its bank when the phase equals the bank, so each stage
  // of the pipeline holds a bank of known parity. These let the induction
  // drop states where an older write meets a read of its bank unforwarded.
  p_late_frame :
  assert property (@(posedge clk) idle || late_prev == u_otab.late_valid_reg);

  // Operations in the pipeline keep the rules they had at issue.
  function automatic logic op_kept(input logic [`OB_OP_W-1:0] op);
    logic [15:0] inst;
    inst = op[`OB_OP_INST];
    return !op[`OB_OP_IS_MSG] || op[`OB_OP_REJ] != `OB_R_NONE ||
        (inst < 16'(`OB_INST) && op[`OB_OP_BUCKET] == 16'(bucket_of(op[`OB_OP_ID], inst)) &&
`ifdef ID_SMALL
         (op[`OB_OP_ID] >> IdBits) == 64'd0 &&
`endif
         (inst != key_inst_reg || (op[`OB_OP_INC] == key_inc_reg &&
          op[`OB_OP_TYPE] != `OB_T_CLEAR && op[`OB_OP_TYPE] != `OB_T_SNAP_BEGIN)));
  endfunction

  p_touch_valid :
  assert property (@(posedge clk)
      idle || ((!u_otab.t1_touch_reg || u_otab.t1_valid_reg) &&
               (!u_otab.t2_touch_reg || u_otab.t2_valid_reg)));

  p_late_kept :
  assert property (@(posedge clk) idle || !u_otab.late_valid_reg || op_kept(u_otab.late_op_reg));

  p_t1_kept :
  assert property (@(posedge clk) idle || !u_otab.t1_valid_reg || op_kept(u_otab.t1_op_reg));

  p_t2_kept :
  assert property (@(posedge clk) idle || !u_otab.t2_valid_reg || op_kept(u_otab.t2_op_reg));

  p_t3_kept :
  assert property (@(posedge clk) idle || !u_otab.dec_valid_reg || op_kept(u_otab.dec_op_reg));

`ifdef ID_SMALL
  logic ids_small;

  always_comb begin
    ids_small = 1'b1;
    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < Rows; row++) begin
        for (int way = 0; way < Ways; way++) begin
          if (way_slot[bank][row][way][`OB_SLOT_VALID] &&
              (way_slot[bank][row][way][`OB_SLOT_ID] >> IdBits) != 64'd0)
            ids_small = 1'b0;
        end
      end
    end
    for (int entry = 0; entry < CamEntries; entry++) begin
      if (cam_valid[entry] && (cam_slot[entry][`OB_SLOT_ID] >> IdBits) != 64'd0) ids_small = 1'b0;
    end
  end

  p_ids_small :
  assert property (@(posedge clk) idle || !otab_init_done || ids_small);
`endif

  // The bucket a lookup reads and the slot it hits are those of the table:
  // in T1 the read data is the row as it stands, in T2 the registered
  // bucket is the row and a CAM hit is its entry, and every CAM write puts
  // the operation's own key into the entry.
  localparam int BucketBits = Ways * SlotW;
  localparam int RowW = `OB_BANK_ROW_W;

  logic [BucketBits-1:0] row_image[2][Rows];

  always_comb begin
    for (int row = 0; row < Rows; row++) begin
      row_image[0][row] = u_otab.g_bank[0].u_ram.g_flop.mem[row];
      row_image[1][row] = u_otab.g_bank[1].u_ram.g_flop.mem[row];
    end
  end

  wire t1_bank = u_otab.t1_op_reg[`OB_OP_BANK];
  wire [RowW-1:0] t1_row = u_otab.t1_op_reg[`OB_OP_BANK+1+:RowW];
  wire t2_bank = u_otab.t2_op_reg[`OB_OP_BANK];
  wire [RowW-1:0] t2_row = u_otab.t2_op_reg[`OB_OP_BANK+1+:RowW];
  wire [BucketBits-1:0] t1_rdata = t1_bank ? u_otab.g_bank[1].u_ram.rdata :
      u_otab.g_bank[0].u_ram.rdata;
  wire [SlotW-1:0] t2_cam_entry = u_otab.u_cam.g_bank[0].u_bank.slot_reg[u_otab.t2_cam_index_reg];
  wire t2_cam_valid = u_otab.u_cam.g_bank[0].u_bank.valid_reg[u_otab.t2_cam_index_reg];
  wire [SlotW-1:0] t2_hit = u_otab.t2_hit_slot_reg;

  // The bank ports carry the write of T3, the init walk or the read of the
  // lookup entry, whose controls were formed a cycle ahead.
  wire [1:0] port_en = {u_otab.g_bank[1].u_ram.port_en, u_otab.g_bank[0].u_ram.port_en};
  wire [1:0] port_we = {u_otab.g_bank[1].u_ram.port_we, u_otab.g_bank[0].u_ram.port_we};
  wire [RowW-1:0] port_addr[2];
  assign port_addr[0] = u_otab.g_bank[0].u_ram.port_addr;
  assign port_addr[1] = u_otab.g_bank[1].u_ram.port_addr;
  wire rd_bank = u_otab.rd_op[`OB_OP_BANK];
  wire [RowW-1:0] rd_row = u_otab.rd_op[`OB_OP_BANK+1+:RowW];

  generate
    for (genvar bank = 0; bank < 2; bank++) begin : g_port
      wire write_here = u_otab.t3_we_reg && u_otab.t3_bank_reg == bank;
      wire read_here = u_otab.rd_touch && rd_bank == bank;

      p_port_write :
      assert property (@(posedge clk)
          idle || (port_we[bank] == (u_otab.init_busy_reg || write_here) &&
                   (!port_we[bank] || port_en[bank]) &&
                   (!write_here || u_otab.init_busy_reg || port_addr[bank] == u_otab.t3_row_reg) &&
                   (!u_otab.init_busy_reg || port_addr[bank] == u_otab.init_row_reg)));

      p_port_read :
      assert property (@(posedge clk)
          idle || !otab_init_done || !read_here ||
          (port_en[bank] && !port_we[bank] && port_addr[bank] == rd_row));
    end
  endgenerate

  p_t1_read :
  assert property (@(posedge clk)
      idle || !otab_init_done || !u_otab.t1_touch_reg || u_otab.t1_forward ||
      t1_rdata == row_image[t1_bank][t1_row]);

  p_t2_bucket :
  assert property (@(posedge clk)
      idle || !otab_init_done || !u_otab.t2_touch_reg ||
      u_otab.t2_bucket_reg == row_image[t2_bank][t2_row]);

  p_t2_cam_hit :
  assert property (@(posedge clk)
      idle || !otab_init_done || !u_otab.t2_touch_reg || u_otab.t2_way_hit_reg ||
      !u_otab.t2_cam_hit_reg ||
      (t2_cam_valid && t2_cam_entry[SlotW-1:1] == t2_hit[SlotW-1:1]));

  p_t2_hit_key :
  assert property (@(posedge clk)
      idle || !u_otab.t2_touch_reg || !u_otab.t2_op_reg[`OB_OP_IS_MSG] ||
      !(u_otab.t2_way_hit_reg || u_otab.t2_cam_hit_reg) ||
      (t2_hit[`OB_SLOT_ID] == u_otab.t2_op_reg[`OB_OP_ID] &&
       t2_hit[`OB_SLOT_INST] == 11'(u_otab.t2_op_reg[`OB_OP_INST]) &&
       t2_hit[`OB_SLOT_INC] == u_otab.t2_op_reg[`OB_OP_INC]));

  // The registered compare results of T2 agree with its bucket and the CAM.
  logic [Ways-1:0] t2_match;
  logic [Ways-1:0] t2_valid_ways;
  logic [Ways-1:0] t2_live_dead;
  logic [CamEntries-1:0] t2_cam_match;
  logic [SlotW-1:0] t2_way_slot;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      t2_way_slot = u_otab.t2_bucket_reg[way*SlotW+:SlotW];
      t2_valid_ways[way] = t2_way_slot[`OB_SLOT_VALID];
      t2_match[way] = t2_way_slot[`OB_SLOT_VALID] &&
          t2_way_slot[`OB_SLOT_ID] == u_otab.t2_op_reg[`OB_OP_ID] &&
          t2_way_slot[`OB_SLOT_INST] == 11'(u_otab.t2_op_reg[`OB_OP_INST]) &&
          t2_way_slot[`OB_SLOT_INC] == u_otab.t2_op_reg[`OB_OP_INC];
      t2_live_dead[way] = u_otab.t2_dead_reg[way] && t2_way_slot[`OB_SLOT_VALID] &&
          t2_way_slot[`OB_SLOT_INST] == key_inst_reg[10:0] &&
          t2_way_slot[`OB_SLOT_INC] == key_inc_reg;
    end
    for (int entry = 0; entry < CamEntries; entry++) begin
      t2_cam_match[entry] = cam_valid[entry] &&
          cam_slot[entry][`OB_SLOT_ID] == u_otab.t2_op_reg[`OB_OP_ID] &&
          cam_slot[entry][`OB_SLOT_INST] == 11'(u_otab.t2_op_reg[`OB_OP_INST]) &&
          cam_slot[entry][`OB_SLOT_INC] == u_otab.t2_op_reg[`OB_OP_INC];
    end
  end

  wire t2_writes = u_otab.walk_op || u_otab.order_op;
  wire [SlotW-1:0] t2_indexed = u_otab.t2_bucket_reg[u_otab.t2_way_index_reg*SlotW+:SlotW];

  p_t2_compare :
  assert property (@(posedge clk)
      idle || !otab_init_done || !u_otab.t2_touch_reg ||
      (u_otab.t2_free_reg == (~t2_valid_ways | u_otab.t2_dead_reg) &&
       (!u_otab.t2_op_reg[`OB_OP_IS_MSG] ||
        (u_otab.t2_way_hit_reg == (|t2_match) && u_otab.t2_cam_hit_reg == (|t2_cam_match) &&
         (!u_otab.t2_way_hit_reg ||
          (t2_match[u_otab.t2_way_index_reg] && t2_indexed == t2_hit)))) &&
       (!t2_writes || t2_live_dead == '0)));

  // The commit registers belong to the operations beside them.
  function automatic logic op_commit(input logic [`OB_OP_W-1:0] op);
    return op[`OB_OP_IS_MSG] && op[`OB_OP_REJ] == `OB_R_NONE &&
        (op[`OB_OP_TYPE] == `OB_T_CLEAR || op[`OB_OP_TYPE] == `OB_T_SNAP_BEGIN);
  endfunction

  p_t3_place :
  assert property (@(posedge clk)
      idle || (u_otab.t3_bank_reg == u_otab.dec_op_reg[`OB_OP_BANK] &&
               u_otab.t3_row_reg == u_otab.dec_op_reg[`OB_OP_BANK+1+:RowW]));

  p_commit :
  assert property (@(posedge clk)
      idle || (u_otab.t2_commit_reg == (u_otab.t2_valid_reg && op_commit(u_otab.t2_op_reg)) &&
               u_otab.t3_commit_reg == (u_otab.dec_valid_reg && op_commit(u_otab.dec_op_reg))));

  p_t3_cam_key :
  assert property (@(posedge clk)
      idle || !u_otab.t3_cam_we_reg ||
      (u_otab.dec_valid_reg && u_otab.dec_op_reg[`OB_OP_IS_MSG] &&
       u_otab.dec_op_reg[`OB_OP_REJ] == `OB_R_NONE &&
       u_otab.t3_cam_slot_reg[`OB_SLOT_ID] == u_otab.dec_op_reg[`OB_OP_ID] &&
       u_otab.t3_cam_slot_reg[`OB_SLOT_INST] == 11'(u_otab.dec_op_reg[`OB_OP_INST]) &&
       u_otab.t3_cam_slot_reg[`OB_SLOT_INC] == u_otab.dec_op_reg[`OB_OP_INC]));

  p_init_state :
  assert property (@(posedge clk) idle || (u_otab.init_busy_reg != u_otab.init_done_reg));

  // The init walk has cleared every row below its own.
  logic init_rows_clear;

  always_comb begin
    init_rows_clear = 1'b1;
    for (int row = 0; row < Rows; row++) begin
      if (row < int'(u_otab.init_row_reg) &&
          (row_image[0][row] != '0 || row_image[1][row] != '0))
        init_rows_clear = 1'b0;
    end
  end

  p_init_rows :
  assert property (@(posedge clk) idle || !u_otab.init_busy_reg || init_rows_clear);

  // Nothing is in flight and the CAM is empty until the init walk ends.
  p_init_empty :
  assert property (@(posedge clk)
      idle || otab_init_done ||
      (!u_otab.late_valid_reg && !u_otab.t1_valid_reg && !u_otab.t2_valid_reg &&
       !u_otab.dec_valid_reg && !u_otab.t3_we_reg && !u_otab.t3_cam_we_reg &&
       u_otab.u_cam.g_bank[0].u_bank.valid_reg == '0));

  p_t1_bank :
  assert property (@(posedge clk)
      idle || !u_otab.t1_touch_reg || u_otab.t1_op_reg[`OB_OP_BANK] != phase);

  p_t2_bank :
  assert property (@(posedge clk)
      idle || !u_otab.t2_touch_reg || u_otab.t2_op_reg[`OB_OP_BANK] == phase);

  p_t3_bank :
  assert property (@(posedge clk)
      idle || !(u_otab.t3_we_reg || u_otab.t3_cam_we_reg) || u_otab.t3_bank_reg != phase);

  // PROPERTIES
  // Each bucket and CAM write moves the live count and quantity at the key
  // by exactly the decision of its operation, and by nothing otherwise.
  generate
    for (genvar part = 0; part < Parts; part++) begin : g_part
      p_table_count :
      assert property (@(posedge clk)
          idle || !checked_reg || part_count[part] == count_expected_reg[part]);

      p_table_qty :
      assert property (@(posedge clk)
          idle || !checked_reg || part_qty[part] == qty_expected_reg[part]);
    end
  endgenerate

  p_table_unique :
  assert property (@(posedge clk) idle || !otab_init_done || (unique_ways && unique_cam));

  p_table_no_fault :
  assert property (@(posedge clk) idle || !dec_valid || !dec_info[`OB_DEC_FAULT]);

endmodule
