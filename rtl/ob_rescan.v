// Rebuild rescan: request queue, scan of the CAM and the buckets, and fills.
`include "ob_defs.vh"

// Low bit of a field range from the shared definitions
`define OB_RESCAN_LOW(range) (0 ? range)

module ob_rescan (
    input  wire                              clk,
    input  wire                              book_rst,
    // cold path reports
    input  wire                              rpt_valid,
    input  wire [            `OB_INST_W-1:0] rpt_inst,
    input  wire                              rpt_side,
    input  wire                              rpt_acted,
    input  wire                              rpt_request,
    input  wire [             `OB_LEVEL_W:0] rpt_kept,
    input  wire                              rpt_beyond,
    input  wire [                      31:0] rpt_bound,
    input  wire                              rpt_fill,
    input  wire                              rpt_fill_done,
    // engine reports
    input  wire                              hrpt_valid,
    input  wire [            `OB_INST_W-1:0] hrpt_inst,
    input  wire                              hrpt_side,
    input  wire                              hrpt_acted,
    input  wire                              hrpt_request,
    input  wire [             `OB_LEVEL_W:0] hrpt_kept,
    input  wire                              hrpt_beyond,
    input  wire [                      31:0] hrpt_bound,
    input  wire                              hrpt_fill,
    input  wire                              hrpt_fill_done,
    // order table
    input  wire                              dec_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // A few fields of the decision and of the book bus matter here.
    input  wire [              `OB_OP_W-1:0] dec_op,
    input  wire [             `OB_DEC_W-1:0] dec_info,
    input  wire [             `OB_CAM_W-1:0] dec_cam_index,
    input  wire [   `OB_WAYS*`OB_SLOT_W-1:0] dec_image,
    input  wire                              bk_valid,
    input  wire [              `OB_OP_W-1:0] bk_op,
    input  wire [                      15:0] migr_inst,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                       7:0] cam_rd_row,
    input  wire [   `OB_WAYS*`OB_SLOT_W-1:0] cam_rd_image,
    input  wire [                       1:0] walk_req_ready,
    output wire [                       1:0] scan_walk,
    output wire                              walk_hold,
    // binding, migration and epoch
    input  wire [           `OB_ENGINES-1:0] bind_valid,
    input  wire [`OB_ENGINES*`OB_INST_W-1:0] bind_inst,
    input  wire                              migr_busy,
    input  wire [                      15:0] epoch_cur,
    // fill issue and book stage
    output wire                              fill_req_valid,
    output wire [              `OB_OP_W-1:0] fill_req_op,
    input  wire                              fill_req_ready,
    output wire                              fill_append,
    output wire [                      31:0] fill_price,
    output wire [                      31:0] fill_qty,
    output wire [                      15:0] fill_cnt,
    output wire                              fill_over,
    output wire                              fill_end,
    // status
    output wire                              rescan_busy,
    output wire [            `OB_INST_W+1:0] rescan_waiting,
    output wire [                      31:0] rescan_count,
    output wire [                      31:0] rescan_abort
);

  // SIZES AND FIELDS
  localparam integer INST_W = `OB_INST_W;
  localparam integer INC_W = `OB_INC_W;
  localparam integer LEVELS = `OB_LEVELS;
  localparam integer COUNT_W = `OB_LEVEL_W + 1;
  localparam integer ENGINES = `OB_ENGINES;
  localparam integer WAY_W = `OB_WAY_W;
  localparam integer CAM_ROWS = (`OB_CAM + `OB_WAYS - 1) / `OB_WAYS;
  localparam integer ROWS = `OB_BANK_ROWS;
  localparam integer ROW_W = `OB_BANK_ROW_W;
  localparam integer LAP_W = ROW_W + 1;
  localparam integer VISITS = 2;
  localparam integer FLIGHT_W = 4;
  localparam integer INST_LSB = `OB_RESCAN_LOW(`OB_OP_INST);
  localparam integer ROW_LSB = `OB_OP_BANK + 1;
  localparam integer TALLY_W = 2;

  localparam [COUNT_W-1:0] FULL = LEVELS[COUNT_W-1:0];
  localparam [COUNT_W-1:0] TRIGGER = `OB_PUB;
  localparam [7:0] CAM_LAST = CAM_ROWS[7:0] - 8'd1;
  localparam [LAP_W-1:0] LAP_DONE = ROWS[LAP_W-1:0];
  localparam [TALLY_W-1:0] TALLY_WAIT = 2'd3;  // cold report of the last fill, B0+3

  // STATES
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_PROBE = 4'd1;  // probe fill presented
  localparam [3:0] S_PROBE_BK = 4'd2;  // probe issued, book stage due
  localparam [3:0] S_PROBE_RPT = 4'd3;  // report of the probe due
  localparam [3:0] S_CAM = 4'd4;
  localparam [3:0] S_WALK = 4'd5;
  localparam [3:0] S_DRAIN = 4'd6;
  localparam [3:0] S_FILL = 4'd7;
  localparam [3:0] S_FINISH = 4'd8;  // a fill that only clears the flag is due

  function [31:0] side_key;
    input side;
    input [31:0] price;
    begin
      side_key = side ? ~price : price;
    end
  endfunction

  // STATE
  reg [3:0] state_reg;
  reg [INST_W-1:0] inst_reg;
  reg side_reg;
  reg [INC_W-1:0] inc_reg;
  reg [31:0] bound_key_reg;  // P in key order
  reg [COUNT_W-1:0] kept_reg;
  reg [COUNT_W-1:0] fills_left_reg;
  reg [7:0] cam_row_reg;
  reg [LAP_W-1:0] lap_reg[0:1];
  reg [ROW_W-1:0] start_reg[0:1];
  reg [FLIGHT_W-1:0] visit_flight_reg;  // walk visits taken, not yet at T3
  reg [FLIGHT_W-1:0] skip_reg;  // of those, visits taken before the walk phase
  reg fill_flight_reg;
  reg fill_stale_reg;  // the fill in flight belongs to an ended scan
  reg [31:0] count_reg;
  reg [31:0] abort_reg;
  reg appended_reg;  // a fill of this request appended a level
  reg [TALLY_W-1:0] tally_reg;  // cycles left until the request is counted
  reg [INC_W-1:0] inc_table_reg[0:(1<<INST_W)-1];

  wire tracking = (state_reg == S_CAM) || (state_reg == S_WALK) || (state_reg == S_DRAIN) ||
      (state_reg == S_FILL);

  // REQUEST QUEUE
  wire queue_valid;
  wire [INST_W-1:0] queue_inst;
  wire queue_side;
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_overflow;  // checked by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire tally_wait = (tally_reg != {TALLY_W{1'b0}});
  wire open_scan = (state_reg == S_IDLE) && queue_valid && !fill_flight_reg && !tally_wait;

  ob_rescan_queue u_queue (
      .clk       (clk),
      .book_rst  (book_rst),
      .req0_valid(rpt_valid && rpt_request),
      .req0_inst (rpt_inst),
      .req0_side (rpt_side),
      .req1_valid(hrpt_valid && hrpt_request),
      .req1_inst (hrpt_inst),
      .req1_side (hrpt_side),
      .head_valid(queue_valid),
      .head_inst (queue_inst),
      .head_side (queue_side),
      .head_pop  (open_scan),
      .waiting   (rescan_waiting),
      .overflow  (queue_overflow)
  );

  // REPORTS OF THE SIDE
  // Only a report that acted on the side carries its kept depth, beyond flag
  // and P. A reject, an EPOCH or a SNAP_END of the instrument reports its
  // header with those fields zero, which would otherwise read as a side
  // without beyond orders and end the scan.
  wire cold_mine = rpt_valid && (rpt_inst == inst_reg) && (rpt_side == side_reg);
  wire hot_mine = hrpt_valid && (hrpt_inst == inst_reg) && (hrpt_side == side_reg);
  wire cold_acted = cold_mine && rpt_acted;
  wire hot_acted = hot_mine && hrpt_acted;
  wire mine_any = cold_mine || hot_mine;
  wire mine_acted = cold_acted || hot_acted;
  wire [COUNT_W-1:0] mine_kept = cold_acted ? rpt_kept : hrpt_kept;
  wire mine_beyond = cold_acted ? rpt_beyond : hrpt_beyond;
  wire [31:0] mine_bound = cold_acted ? rpt_bound : hrpt_bound;
  wire mine_fill = cold_mine ? rpt_fill : hrpt_fill;
  wire mine_fill_done = cold_mine ? rpt_fill_done : hrpt_fill_done;
  wire probe_report = (state_reg == S_PROBE_RPT) && mine_any && mine_fill;
  wire probe_needed = mine_acted && (mine_kept < TRIGGER) && mine_beyond;
  wire side_done = tracking && mine_acted && ((mine_kept == FULL) || !mine_beyond);

  // DECISIONS AT T3
  wire [INST_W-1:0] dec_inst = dec_op[INST_LSB+:INST_W];
  wire dec_msg = dec_valid && dec_op[`OB_OP_IS_MSG] && (dec_info[`OB_DEC_REJ] == `OB_R_NONE);
  wire dec_clear = dec_msg &&
      ((dec_op[`OB_OP_TYPE] == `OB_T_CLEAR) || (dec_op[`OB_OP_TYPE] == `OB_T_SNAP_BEGIN));
  wire dec_visit = dec_valid && !dec_op[`OB_OP_IS_MSG] && (dec_op[`OB_OP_KIND] == `OB_K_WALK);
  wire dec_bank = dec_op[`OB_OP_BANK];
  wire [ROW_W-1:0] dec_row = dec_op[ROW_LSB+:ROW_W];
  wire dec_mine = dec_msg && (dec_inst == inst_reg) && (dec_info[`OB_DEC_SIDE] == side_reg) &&
      (dec_op[`OB_OP_INC] == inc_reg);
  wire abort_clear = dec_clear && (dec_inst == inst_reg) && (state_reg != S_IDLE) &&
      (state_reg != S_PROBE) && (state_reg != S_PROBE_BK);

  // CAM SCAN
  wire cam_read;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] dec_cam_wide = {{(16 - `OB_CAM_W) {1'b0}}, dec_cam_index};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] dec_cam_row = dec_cam_wide[WAY_W+:8];

  // SCANNED LOCATION
  // A change counts when the location of its order was scanned before its
  // T3 write. A CAM row read in this cycle sees the old entry, so it counts
  // as scanned for a write in this cycle.
  wire [LAP_W-1:0] dec_lap = lap_reg[dec_bank];
  wire [ROW_W-1:0] dec_offset = dec_row - start_reg[dec_bank];
  wire bucket_scanned = (dec_lap == LAP_DONE) ||
      ((dec_lap != {LAP_W{1'b0}}) && ({1'b0, dec_offset} < dec_lap));
  wire cam_scanned = (dec_cam_row < cam_row_reg) || (cam_read && (dec_cam_row == cam_row_reg));
  reg scanned;

  always @* begin
    case (state_reg)
      S_CAM:   scanned = dec_info[`OB_DEC_IN_CAM] && cam_scanned;
      S_WALK:  scanned = dec_info[`OB_DEC_IN_CAM] || bucket_scanned;
      default: scanned = 1'b1;
    endcase
  end

  // LIVE CHANGES
  // The side keeps beyond orders while the scan tracks it, so P alone gives
  // the region of every change.
  wire [31:0] sub_key = side_key(side_reg, dec_info[`OB_DEC_SUB_PRICE]);
  wire [31:0] add_key = side_key(side_reg, dec_info[`OB_DEC_ADD_PRICE]);
  wire change_sub = dec_info[`OB_DEC_SUB_V] && (sub_key < bound_key_reg);
  wire change_add = dec_info[`OB_DEC_ADD_V] && (add_key < bound_key_reg);
  wire change_valid = tracking && dec_mine && scanned && (change_sub || change_add) && !abort_clear;

  // WALK VISITS
  wire visit_taken = |walk_req_ready;
  wire visit_skip = dec_visit && (skip_reg != {FLIGHT_W{1'b0}});
  wire visit_collect = dec_visit && !visit_skip && (state_reg == S_WALK) &&
      (lap_reg[dec_bank] != LAP_DONE);
  wire [FLIGHT_W-1:0] collect_flight = visit_flight_reg - skip_reg;
  wire laps_done = (lap_reg[0] == LAP_DONE) && (lap_reg[1] == LAP_DONE);

  // COLLECT QUEUE
  wire [1:0] visit_count;
  wire change_waiting;
  wire collect_idle;
  wire emptied;
  /* verilator lint_off UNUSEDSIGNAL */
  wire collect_fault;  // checked by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire head_valid;
  wire [31:0] head_key;
  wire [31:0] head_qty;
  wire [15:0] head_cnt;
  wire head_over;
  wire [COUNT_W-1:0] array_count;
  wire fill_pop;
  wire scan_clear;

  assign cam_read   = (state_reg == S_CAM) && (visit_count != VISITS[1:0]);
  assign cam_rd_row = cam_row_reg;

  ob_rescan_collect u_collect (
      .clk             (clk),
      .book_rst        (book_rst),
      .clear           (scan_clear),
      .scan_inst       (inst_reg),
      .scan_inc        (inc_reg),
      .scan_side       (side_reg),
      .scan_bound_key  (bound_key_reg),
      .visit_valid     (cam_read || visit_collect),
      .visit_image     (cam_read ? cam_rd_image : dec_image),
      .change_valid    (change_valid),
      .change_sub_valid(change_sub),
      .change_sub_key  (sub_key),
      .change_sub_qty  (dec_info[`OB_DEC_SUB_QTY]),
      .change_sub_cnt  (dec_info[`OB_DEC_SUB_CNT]),
      .change_add_valid(change_add),
      .change_add_key  (add_key),
      .change_add_qty  (dec_info[`OB_DEC_ADD_QTY]),
      .change_add_cnt  (dec_info[`OB_DEC_ADD_CNT]),
      .pop             (fill_pop),
      .head_valid      (head_valid),
      .head_key        (head_key),
      .head_qty        (head_qty),
      .head_cnt        (head_cnt),
      .head_over       (head_over),
      .count           (array_count),
      .visit_count     (visit_count),
      .change_waiting  (change_waiting),
      .idle            (collect_idle),
      .emptied         (emptied),
      .fault           (collect_fault)
  );

  // Visits are held while a change waits, so the visits ahead of it drain,
  // and while the buffer and the visits in flight use every entry.
  assign walk_hold = (state_reg == S_WALK) &&
      (change_waiting ||
       (({{(FLIGHT_W - 2) {1'b0}}, visit_count} + collect_flight) >= VISITS[FLIGHT_W-1:0]));
  assign scan_walk = (state_reg == S_WALK) ? {lap_reg[1] != LAP_DONE, lap_reg[0] != LAP_DONE} :
      2'b00;

  // FILL ISSUE
  // One fill is in flight at a time. Its role is settled at its book stage
  // by the state then, so a scan that ends meanwhile turns it into the fill
  // that clears the flag, or into nothing once the scan is gone.
  reg [`OB_OP_W-1:0] fill_op;
  reg [3:0] fill_path;
  integer engine;

  always @* begin
    fill_path = `OB_PATH_COLD;
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin
      if (bind_valid[engine] && (bind_inst[engine*INST_W+:INST_W] == inst_reg)) begin
        fill_path = engine[3:0] + 4'd1;
      end
    end
    fill_op = {`OB_OP_W{1'b0}};
    fill_op[`OB_OP_IS_MSG] = 1'b0;
    fill_op[`OB_OP_KIND] = `OB_K_FILL;
    fill_op[`OB_OP_SIDE] = side_reg;
    fill_op[`OB_OP_INC] = (state_reg == S_PROBE) ? inc_table_reg[inst_reg] : inc_reg;
    fill_op[INST_LSB+:INST_W] = inst_reg;
    fill_op[`OB_OP_PATH] = fill_path;
    fill_op[`OB_OP_USE_OTAB] = 1'b0;
    fill_op[`OB_OP_USE_ROW] = (fill_path == `OB_PATH_COLD);
    fill_op[`OB_OP_EPOCH] = epoch_cur;
  end

  wire migrating = migr_busy && (migr_inst[INST_W-1:0] == inst_reg) &&
      (migr_inst[15:INST_W] == {(16 - INST_W) {1'b0}});
  wire fill_state = (state_reg == S_PROBE) || (state_reg == S_FILL) || (state_reg == S_FINISH);

  assign fill_req_valid = fill_state && !fill_flight_reg && !migrating;
  assign fill_req_op = fill_op;

  // FILL AT THE BOOK STAGE
  wire fill_at_book = bk_valid && !bk_op[`OB_OP_IS_MSG] && (bk_op[`OB_OP_KIND] == `OB_K_FILL) &&
      fill_flight_reg;
  wire fill_live = fill_at_book && !fill_stale_reg;
  wire fill_probe = fill_live && (state_reg == S_PROBE_BK);
  wire fill_level = fill_live && (state_reg == S_FILL) && !side_done;
  wire fill_last = fill_level && ((fills_left_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1}) ||
                                  (array_count <= {{(COUNT_W - 1) {1'b0}}, 1'b1}));
  wire fill_finish = fill_live && ((state_reg == S_FINISH) || ((state_reg == S_FILL) && side_done));

  assign fill_pop = fill_level && head_valid;
  assign fill_append = fill_pop;
  assign fill_price = side_reg ? ~head_key : head_key;
  assign fill_qty = head_qty;
  assign fill_cnt = head_cnt;
  assign fill_over = head_over;
  assign fill_end = fill_last || fill_finish;

  // LAP END
  wire [COUNT_W-1:0] room = FULL - kept_reg;
  wire [COUNT_W-1:0] fills_due = (array_count < room) ? array_count : room;
  wire lap_end = (state_reg == S_DRAIN) && collect_idle;

  // SCAN CONTROL
  reg [3:0] state_after;

  always @* begin
    state_after = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (open_scan) begin
          state_after = S_PROBE;
        end
      end
      S_PROBE: begin
        state_after = S_PROBE;
      end
      S_PROBE_BK: begin
        if (fill_probe) begin
          state_after = S_PROBE_RPT;
        end
      end
      S_PROBE_RPT: begin
        if (probe_report) begin
          state_after = probe_needed ? S_CAM : S_FINISH;
        end
      end
      S_CAM: begin
        if (cam_read && (cam_row_reg == CAM_LAST)) begin
          state_after = S_WALK;
        end
      end
      S_WALK: begin
        if (laps_done) begin
          state_after = S_DRAIN;
        end
      end
      S_DRAIN: begin
        if (lap_end) begin
          state_after = (fills_due == {COUNT_W{1'b0}}) ? S_FINISH : S_FILL;
        end
      end
      S_FILL: begin
        if (fill_end) begin
          state_after = S_IDLE;
        end else if (side_done || emptied) begin
          state_after = S_FINISH;
        end
      end
      S_FINISH: begin
        if (fill_finish) begin
          state_after = S_IDLE;
        end
      end
      default: begin
        state_after = S_IDLE;
      end
    endcase

    // The report of a full side or of no beyond orders ends the scan
    if (side_done && (state_reg != S_FILL)) begin
      state_after = S_FINISH;
    end

    // CLEAR and SNAP_BEGIN of the instrument empty the side and its flag
    if (abort_clear) begin
      state_after = S_IDLE;
    end
  end

  // The grant of the probe comes late from the issue pick and only moves
  // S_PROBE on to S_PROBE_BK, so it is applied after the clear and the scan
  // end are decoded, which keeps it off the clear of the collect queue. An
  // abort or a scan end in the same cycle still wins over it.
  wire probe_issue = (state_reg == S_PROBE) && fill_req_ready && !abort_clear && !side_done;
  wire [3:0] state_next = probe_issue ? S_PROBE_BK : state_after;

  // REQUEST COUNTS
  // A request is counted once the report of its last fill is in, so the
  // counters know whether any of its fills appended a level. A CLEAR that
  // ends the scan at T3 may still have the report of an earlier fill two
  // cycles behind it, which the same wait covers.
  wire scan_end = (state_reg != S_IDLE) && (state_after == S_IDLE);
  wire fill_appended = mine_any && mine_fill && mine_fill_done;
  wire tally_last = (tally_reg == {{(TALLY_W - 1) {1'b0}}, 1'b1});
  wire count_up = tally_last && (appended_reg || fill_appended);
  wire abort_up = tally_last && !(appended_reg || fill_appended);

  assign scan_clear = (state_reg == S_PROBE_RPT) || (state_after == S_IDLE) ||
      (state_after == S_FINISH);

  // STATE UPDATE
  always @(posedge clk) begin
    if (book_rst) begin
      state_reg        <= S_IDLE;
      inst_reg         <= {INST_W{1'b0}};
      side_reg         <= 1'b0;
      inc_reg          <= {INC_W{1'b0}};
      bound_key_reg    <= 32'd0;
      kept_reg         <= {COUNT_W{1'b0}};
      fills_left_reg   <= {COUNT_W{1'b0}};
      cam_row_reg      <= 8'd0;
      lap_reg[0]       <= {LAP_W{1'b0}};
      lap_reg[1]       <= {LAP_W{1'b0}};
      start_reg[0]     <= {ROW_W{1'b0}};
      start_reg[1]     <= {ROW_W{1'b0}};
      visit_flight_reg <= {FLIGHT_W{1'b0}};
      skip_reg         <= {FLIGHT_W{1'b0}};
      fill_flight_reg  <= 1'b0;
      fill_stale_reg   <= 1'b0;
      count_reg        <= 32'd0;
      abort_reg        <= 32'd0;
      appended_reg     <= 1'b0;
      tally_reg        <= {TALLY_W{1'b0}};
    end else begin
      state_reg <= state_next;

      if (open_scan) begin
        inst_reg <= queue_inst;
        side_reg <= queue_side;
      end

      // probe results
      if (fill_probe) begin
        inc_reg <= inc_table_reg[inst_reg];
      end
      if (probe_report) begin
        bound_key_reg <= side_key(side_reg, mine_bound);
        cam_row_reg   <= 8'd0;
        lap_reg[0]    <= {LAP_W{1'b0}};
        lap_reg[1]    <= {LAP_W{1'b0}};
      end
      if ((probe_report || tracking) && mine_acted) begin
        kept_reg <= mine_kept;
      end

      // scan progress
      if (cam_read) begin
        cam_row_reg <= cam_row_reg + 8'd1;
      end
      visit_flight_reg <= visit_flight_reg + {{(FLIGHT_W - 1) {1'b0}}, visit_taken} -
          {{(FLIGHT_W - 1) {1'b0}}, dec_visit};
      if ((state_reg == S_CAM) && (state_next == S_WALK)) begin
        skip_reg <= visit_flight_reg + {{(FLIGHT_W - 1) {1'b0}}, visit_taken} -
            {{(FLIGHT_W - 1) {1'b0}}, dec_visit};
      end else if (visit_skip) begin
        skip_reg <= skip_reg - 1'b1;
      end
      if (visit_collect) begin
        lap_reg[dec_bank] <= lap_reg[dec_bank] + 1'b1;
        if (lap_reg[dec_bank] == {LAP_W{1'b0}}) begin
          start_reg[dec_bank] <= dec_row;
        end
      end

      // fills
      if (lap_end) begin
        fills_left_reg <= fills_due;
      end
      if (fill_pop) begin
        fills_left_reg <= fills_left_reg - 1'b1;
        bound_key_reg  <= head_key;
      end
      if (fill_req_valid && fill_req_ready) begin
        fill_flight_reg <= 1'b1;
        fill_stale_reg  <= 1'b0;
      end else if (fill_at_book) begin
        fill_flight_reg <= 1'b0;
      end
      if (abort_clear && fill_flight_reg && !fill_at_book) begin
        fill_stale_reg <= 1'b1;
      end

      // counts
      if (open_scan) begin
        appended_reg <= 1'b0;
      end else if (fill_appended) begin
        appended_reg <= 1'b1;
      end
      if (scan_end) begin
        tally_reg <= TALLY_WAIT;
      end else if (tally_wait) begin
        tally_reg <= tally_reg - {{(TALLY_W - 1) {1'b0}}, 1'b1};
      end
      if (count_up) begin
        count_reg <= count_reg + 32'd1;
      end
      if (abort_up) begin
        abort_reg <= abort_reg + 32'd1;
      end
    end
  end

  // INCARNATION TABLE
  // Written from the T3 decision of every accepted CLEAR and SNAP_BEGIN,
  // which carries the new incarnation, and read at the probe's book stage,
  // so the scan takes the incarnation in force at its place in the stream.
  integer inst_index;

  always @(posedge clk) begin
    if (book_rst) begin
      for (inst_index = 0; inst_index < (1 << INST_W); inst_index = inst_index + 1) begin
        inc_table_reg[inst_index] <= {INC_W{1'b0}};
      end
    end else if (dec_clear) begin
      inc_table_reg[dec_inst] <= dec_op[`OB_OP_INC];
    end
  end

  // STATUS
  assign rescan_busy  = (state_reg != S_IDLE) || tally_wait;
  assign rescan_count = count_reg;
  assign rescan_abort = abort_reg;

endmodule

`undef OB_RESCAN_LOW
