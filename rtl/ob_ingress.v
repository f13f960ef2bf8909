// Message intake: input register, sequence check, keyed hash, FIFO and checks.
`include "ob_defs.vh"

module ob_ingress (
    input  wire                              clk,
    input  wire                              book_rst,
    input  wire                              book_hold,
    // message stream
    input  wire                              s_msg_tvalid,
    output wire                              s_msg_tready,
    // Bits 63:57 and 255:208 of a beat carry no field.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             `OB_MSG_W-1:0] s_msg_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                              s_msg_tlast,
    // configuration
    input  wire                              cfg_intake_en,
    input  wire                              init_done_all,
    input  wire [                      15:0] cfg_inst_count,
    input  wire [                     127:0] cfg_hash_key,
    // directory and instrument state
    output wire                              dir_rd_valid,
    output wire [            `OB_INST_W-1:0] dir_rd_inst,
    input  wire [             `OB_DIR_W-1:0] dir_rd_entry,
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
    // engine binding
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
    // status
    output wire [                 16*32-1:0] seq_last,
    output wire [                      15:0] seq_sync,
    output wire [                      15:0] epoch_cur,
    output wire [                       9:0] fifo_level
);

  // BEAT AND FIFO ENTRY LAYOUT
  localparam integer F_TYPE = 0;
  localparam integer F_CHAN = F_TYPE + 4;
  localparam integer F_SEQ = F_CHAN + 4;
  localparam integer F_INST = F_SEQ + 32;
  localparam integer F_SIDE = F_INST + 16;
  localparam integer F_ID = F_SIDE + 1;
  localparam integer F_PRICE = F_ID + 64;
  localparam integer F_QTY = F_PRICE + 32;
  localparam integer F_EPOCH = F_QTY + 32;
  localparam integer BEAT_W = F_EPOCH + 16;
  localparam integer F_BUCKET = BEAT_W;
  localparam integer F_GAP = F_BUCKET + `OB_BUCKET_W;
  localparam integer F_REJ = F_GAP + 1;
  localparam integer F_STAMP = F_REJ + 4;
  localparam integer ENTRY_W = F_STAMP + `OB_WAIT_W;
  localparam integer HASH_ROUNDS = 12;
  localparam integer HASH_SPLIT = 6;  // rounds run in I0

  localparam [`OB_FIFO_W:0] BEAT_ONE = {{`OB_FIFO_W{1'b0}}, 1'b1};
  localparam [`OB_FIFO_W:0] BEAT_NONE = {(`OB_FIFO_W + 1) {1'b0}};

  // CHANNEL
  wire [3:0] s_chan;
  generate
    if (`OB_CHAN_W == 4) begin : g_chan_full
      assign s_chan = s_msg_tdata[`OB_MSG_CHAN];
    end else begin : g_chan_low
      // Only the low OB_CHAN_W bits of the field name a channel here.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [3:0] chan_field = s_msg_tdata[`OB_MSG_CHAN];
      /* verilator lint_on UNUSEDSIGNAL */
      assign s_chan = {{(4 - `OB_CHAN_W) {1'b0}}, chan_field[`OB_CHAN_W-1:0]};
    end
  endgenerate

  wire [BEAT_W-1:0] s_beat = {
    s_msg_tdata[`OB_MSG_EPOCH],
    s_msg_tdata[`OB_MSG_QTY],
    s_msg_tdata[`OB_MSG_PRICE],
    s_msg_tdata[`OB_MSG_ID],
    s_msg_tdata[`OB_MSG_SIDE],
    s_msg_tdata[`OB_MSG_INST],
    s_msg_tdata[`OB_MSG_SEQ],
    s_chan,
    s_msg_tdata[`OB_MSG_TYPE]
  };

  // I0: INPUT REGISTER AND FIRST HASH ROUNDS
  reg i0_valid_reg;
  reg i0_last_reg;
  reg [BEAT_W-1:0] i0_beat_reg;
  reg space_ok_reg;

  wire msg_take = s_msg_tvalid && s_msg_tready;

  always @(posedge clk) begin
    if (book_rst) begin
      i0_valid_reg <= 1'b0;
    end else begin
      i0_valid_reg <= msg_take;
    end
  end

  always @(posedge clk) begin
    if (msg_take) begin
      i0_beat_reg <= s_beat;
      i0_last_reg <= s_msg_tlast;
    end
  end

  // The key port is timed as an input, so these rounds start from the input
  // register and not from the beat on the bus.
  wire [63:0] i0_id = i0_beat_reg[F_ID+:64];
  wire [15:0] i0_inst = i0_beat_reg[F_INST+:16];
  wire [63:0] i0_half_l;
  wire [63:0] i0_half_r;

  ob_hash #(
      .FIRST_ROUND(0),
      .ROUNDS     (HASH_SPLIT)
  ) u_hash_first (
      .key  (cfg_hash_key),
      .l_in (i0_id ^ cfg_hash_key[63:0]),
      .r_in ({48'd0, i0_inst} ^ cfg_hash_key[127:64]),
      .l_out(i0_half_l),
      .r_out(i0_half_r)
  );

  // I1: SEQUENCE CHECK, HASH AND FIFO WRITE
  // Handshake to issue is I0, I1, C0, C1, C2 and then the issue register.
  // Estimated longest paths at the slow corner, of 1,876 ps, counted from
  // the clock with the input delay of the port where a path starts:
  //   I0  six hash rounds of AND, XOR and fixed rotations from the input
  //       register and the key port into the registered halves (about 15
  //       gate levels, 1.1 ns)
  //   I1  the other six rounds into the FIFO bank data pins or through the
  //       bypass mux into C0 (about 1.1 ns), beside the sequence compare
  //       (16-to-1 channel mux and a 32-bit compare, about 0.9 ns)
  //   C0  directory read enable and the forwarded state of the message
  //       leaving C1, which starts at the RAM output of C1 (enable bit and
  //       incarnation), goes through the purge-table lookup and the C1 exit,
  //       and ends at the RAM pins, the state registers and the prefetch
  //       queue of the FIFO (about 1.3 ns)
  //   C1  RAM clock-to-output, tick shift, partial products and four
  //       carry-save levels per inverse byte (about 1.2 ns), beside the band
  //       compares
  //   C2  four carry-save levels and the two carry chains of the limit
  //       compare into chk_op (about 0.9 ns, 1.3 ns with the output delay)
  reg i1_valid_reg;
  reg i1_last_reg;
  reg [BEAT_W-1:0] i1_beat_reg;
  reg [63:0] i1_half_l_reg;  // hash halves after the I0 rounds
  reg [63:0] i1_half_r_reg;
  reg [32*`OB_CHANNELS-1:0] seq_last_reg;
  reg [`OB_CHANNELS-1:0] seq_sync_reg;

  wire [3:0] i1_type = i1_beat_reg[F_TYPE+:4];
  wire [31:0] i1_seq = i1_beat_reg[F_SEQ+:32];
  wire [`OB_CHAN_W-1:0] i1_index = i1_beat_reg[F_CHAN+:`OB_CHAN_W];

  wire i1_reserved = (i1_type == 4'd0) || (i1_type > `OB_T_EPOCH);
  wire i1_bad_type = i1_reserved || !i1_last_reg;
  wire [31:0] i1_chan_last = seq_last_reg[32*i1_index+:32];
  wire i1_chan_sync = seq_sync_reg[i1_index];
  wire i1_stale = !i1_bad_type && i1_chan_sync && (i1_seq <= i1_chan_last);
  wire i1_next = (i1_seq - 32'd1) == i1_chan_last;
  wire i1_gap = !i1_bad_type && i1_chan_sync && !i1_stale && !i1_next;
  wire i1_seq_write = i1_valid_reg && !i1_bad_type && !i1_stale;
  wire [3:0] i1_rej = i1_bad_type ? `OB_R_BAD_TYPE : i1_stale ? `OB_R_SEQ_STALE : `OB_R_NONE;

  always @(posedge clk) begin
    if (book_rst) begin
      seq_last_reg <= {(32 * `OB_CHANNELS) {1'b0}};
      seq_sync_reg <= {`OB_CHANNELS{1'b0}};
    end else if (i1_seq_write) begin
      seq_last_reg[32*i1_index+:32] <= i1_seq;
      seq_sync_reg[i1_index] <= 1'b1;
    end
  end

  // last hash rounds
  // Only the bucket bits of the final halves are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] i1_hash_l;
  wire [63:0] i1_hash_r;
  /* verilator lint_on UNUSEDSIGNAL */

  ob_hash #(
      .FIRST_ROUND(HASH_SPLIT),
      .ROUNDS     (HASH_ROUNDS - HASH_SPLIT)
  ) u_hash_last (
      .key  (cfg_hash_key),
      .l_in (i1_half_l_reg),
      .r_in (i1_half_r_reg),
      .l_out(i1_hash_l),
      .r_out(i1_hash_r)
  );

  wire [`OB_BUCKET_W-1:0] i1_bucket = i1_hash_l[`OB_BUCKET_W-1:0] ^ i1_hash_r[`OB_BUCKET_W-1:0];

  always @(posedge clk) begin
    if (book_rst) begin
      i1_valid_reg <= 1'b0;
    end else begin
      i1_valid_reg <= i0_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (i0_valid_reg) begin
      i1_beat_reg   <= i0_beat_reg;
      i1_last_reg   <= i0_last_reg;
      i1_half_l_reg <= i0_half_l;
      i1_half_r_reg <= i0_half_r;
    end
  end

  // FIFO WAIT
  // Each entry carries the low bits of the cycle it was written, and the
  // head gives the cycles it waited. When the FIFO has not been empty in the
  // last 2^OB_WAIT_W cycles, the head may have waited longer than the stamp
  // can tell, so it reads as the saturated wait.
  localparam [`OB_WAIT_W-1:0] WAIT_MAX = {`OB_WAIT_W{1'b1}};
  localparam [`OB_WAIT_W:0] BUSY_LONG = {1'b1, {`OB_WAIT_W{1'b0}}};
  reg  [`OB_WAIT_W-1:0] stamp_reg;
  reg  [  `OB_WAIT_W:0] fifo_busy_reg;  // cycles since the FIFO was last empty

  // FIFO
  wire                  head_valid;
  wire                  head_ready;
  wire [   ENTRY_W-1:0] head_entry;
  wire [  `OB_FIFO_W:0] fifo_free;
  wire [`OB_FIFO_W+1:0] fifo_count;

  ob_msg_fifo #(
      .ADDR_W(`OB_FIFO_W),
      .WIDTH (ENTRY_W)
  ) u_fifo (
      .clk     (clk),
      .book_rst(book_rst),
      .wr_valid(i1_valid_reg),
      .wr_data ({stamp_reg, i1_rej, i1_gap, i1_bucket, i1_beat_reg}),
      .rd_valid(head_valid),
      .rd_ready(head_ready),
      .rd_data (head_entry),
      .free    (fifo_free),
      .level   (fifo_count)
  );

  always @(posedge clk) begin
    if (book_rst) begin
      stamp_reg     <= {`OB_WAIT_W{1'b0}};
      fifo_busy_reg <= {(`OB_WAIT_W + 1) {1'b0}};
    end else begin
      stamp_reg <= stamp_reg + 1'b1;
      if (fifo_count == {(`OB_FIFO_W + 2) {1'b0}}) begin
        fifo_busy_reg <= {(`OB_WAIT_W + 1) {1'b0}};
      end else if (fifo_busy_reg != BUSY_LONG) begin
        fifo_busy_reg <= fifo_busy_reg + 1'b1;
      end
    end
  end

  wire [`OB_WAIT_W-1:0] head_wait = (fifo_busy_reg == BUSY_LONG) ? WAIT_MAX :
      stamp_reg - head_entry[F_STAMP+:`OB_WAIT_W];

  generate
    if (`OB_FIFO_W + 2 >= 10) begin : g_level_wide
      // The count never exceeds the FIFO size plus the prefetch queue.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`OB_FIFO_W+1:0] level_full = fifo_count;
      /* verilator lint_on UNUSEDSIGNAL */
      assign fifo_level = level_full[9:0];
    end else begin : g_level_narrow
      assign fifo_level = {{(10 - `OB_FIFO_W - 2) {1'b0}}, fifo_count};
    end
  endgenerate

  // INTAKE MARGIN
  // Registered one cycle ahead: the beat written by I1 in this cycle still
  // counts against the free entries, and pops of this cycle are ignored.
  wire [`OB_FIFO_W:0] beats_ahead = (msg_take ? BEAT_ONE : BEAT_NONE) +
                                    (i0_valid_reg ? BEAT_ONE : BEAT_NONE) +
                                    (i1_valid_reg ? BEAT_ONE : BEAT_NONE);

  always @(posedge clk) begin
    if (book_rst) begin
      space_ok_reg <= 1'b0;
    end else begin
      space_ok_reg <= fifo_free > beats_ahead;
    end
  end

  assign s_msg_tready = space_ok_reg && cfg_intake_en && init_done_all && !book_hold && !book_rst;

  // C0 TO C2
  ob_check u_check (
      .clk           (clk),
      .book_rst      (book_rst),
      .cfg_inst_count(cfg_inst_count),
      .head_valid    (head_valid),
      .head_ready    (head_ready),
      .head_type     (head_entry[F_TYPE+:4]),
      .head_chan     (head_entry[F_CHAN+:4]),
      .head_seq      (head_entry[F_SEQ+:32]),
      .head_inst     (head_entry[F_INST+:16]),
      .head_side     (head_entry[F_SIDE]),
      .head_id       (head_entry[F_ID+:64]),
      .head_price    (head_entry[F_PRICE+:32]),
      .head_qty      (head_entry[F_QTY+:32]),
      .head_epoch    (head_entry[F_EPOCH+:16]),
      .head_bucket   (head_entry[F_BUCKET+:`OB_BUCKET_W]),
      .head_gap      (head_entry[F_GAP]),
      .head_rej      (head_entry[F_REJ+:4]),
      .head_wait     (head_wait),
      .dir_rd_valid  (dir_rd_valid),
      .dir_rd_inst   (dir_rd_inst),
      .dir_rd_entry  (dir_rd_entry),
      .st_inc        (st_inc),
      .st_stale      (st_stale),
      .st_snap_open  (st_snap_open),
      .st_dirty      (st_dirty),
      .st_base       (st_base),
      .dir_rd_hold   (dir_rd_hold),
      .dir_rd_pending(dir_rd_pending),
      .epoch_flip    (epoch_flip),
      .st_upd_valid  (st_upd_valid),
      .st_upd_inst   (st_upd_inst),
      .st_upd_open   (st_upd_open),
      .st_upd_close  (st_upd_close),
      .st_upd_adv_inc(st_upd_adv_inc),
      .st_upd_mark   (st_upd_mark),
      .st_upd_fresh  (st_upd_fresh),
      .gap_valid     (gap_valid),
      .gap_chan      (gap_chan),
      .bind_valid    (bind_valid),
      .bind_inst     (bind_inst),
      .bind_busy     (bind_busy),
      .park_valid    (park_valid),
      .park_inst     (park_inst),
      .park_path     (park_path),
      .chk_valid     (chk_valid),
      .chk_op        (chk_op),
      .chk_park      (chk_park),
      .chk_ready     (chk_ready),
      .chk_next_valid(chk_next_valid),
      .chk_next_inst (chk_next_inst),
      .chk_next_hot  (chk_next_hot),
      .chk_next_bank (chk_next_bank),
      .chk_wait_valid(chk_wait_valid),
      .chk_wait_inst (chk_wait_inst),
      .epoch_cur     (epoch_cur)
  );

  // STATUS
  genvar chan;
  generate
    for (chan = 0; chan < 16; chan = chan + 1) begin : g_status
      if (chan < `OB_CHANNELS) begin : g_used
        assign seq_last[32*chan+:32] = seq_last_reg[32*chan+:32];
        assign seq_sync[chan] = seq_sync_reg[chan];
      end else begin : g_unused
        assign seq_last[32*chan+:32] = 32'd0;
        assign seq_sync[chan] = 1'b0;
      end
    end
  endgenerate

endmodule
