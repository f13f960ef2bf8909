// AXI4-Lite register file with configuration, directory staging, counters and interrupt.
`include "ob_defs.vh"

module ob_csr (
    input wire clk,
    input wire rst_n,

    input  wire                  s_csr_awvalid,
    output wire                  s_csr_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Registers are words, so the byte offset in an address is ignored.
    input  wire [`OB_CSR_AW-1:0] s_csr_awaddr,
    input  wire                  s_csr_wvalid,
    output wire                  s_csr_wready,
    input  wire [          31:0] s_csr_wdata,
    input  wire [           3:0] s_csr_wstrb,
    output wire                  s_csr_bvalid,
    input  wire                  s_csr_bready,
    output wire [           1:0] s_csr_bresp,
    input  wire                  s_csr_arvalid,
    output wire                  s_csr_arready,
    input  wire [`OB_CSR_AW-1:0] s_csr_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                  s_csr_rvalid,
    input  wire                  s_csr_rready,
    output wire [          31:0] s_csr_rdata,
    output wire [           1:0] s_csr_rresp,
    output wire                  irq,

    output wire         book_rst,
    output wire         reset_hold,
    output wire         book_hold,
    output wire         cfg_intake_en,
    output wire [ 15:0] cfg_inst_count,
    output wire [127:0] cfg_hash_key,

    output wire [15:0] stg_index,
    output wire [ 7:0] stg_ctrl,
    output wire [31:0] stg_band_lo,
    output wire [31:0] stg_band_hi,
    output wire [31:0] stg_tick,
    output wire        cmd_commit,
    output wire        cmd_apply,
    output wire        cmd_read,

    input wire        init_done_all,
    input wire        dir_busy,
    input wire [ 3:0] dir_error,
    input wire        dir_pending_bit,
    input wire [15:0] dir_pending_count,
    input wire [ 7:0] rb_ctrl,
    input wire [31:0] rb_band_lo,
    input wire [31:0] rb_band_hi,
    input wire [31:0] rb_tick,

    input wire [     15:0] epoch_cur,
    input wire [16*32-1:0] seq_last,
    input wire [     15:0] seq_sync,

    input wire [`OB_CAM_W:0] occ_cam,
    input wire [`OB_PURGE_W:0] occ_purge,
    input wire [7:0] occ_inflight,
    input wire [9:0] fifo_level,

    input wire [           `OB_ENGINES-1:0] bind_valid,
    input wire [`OB_ENGINES*`OB_INST_W-1:0] bind_inst,
    input wire                              bind_busy,

    input wire        migr_pending,
    input wire        migr_done,
    input wire [15:0] migr_length,
    input wire [15:0] migr_stall,

    input wire        rec_valid,
    input wire [ 2:0] rec_kind,
    input wire [ 3:0] rec_reason,
    input wire        fault_valid,
    input wire [15:0] fault_inst,
    input wire        hfault_valid,
    input wire [15:0] hfault_inst,

    // rescan status
    input wire                  rescan_busy,
    input wire [`OB_INST_W+1:0] rescan_waiting,
    input wire [          31:0] rescan_count,
    input wire [          31:0] rescan_abort,

    // counter taps
    input wire [            3:0] rec_type,
    input wire [ `OB_CAUSES-1:0] fault_cause,
    input wire [ `OB_CAUSES-1:0] hfault_cause,
    input wire                   gap_valid,
    input wire [            3:0] gap_chan,
    input wire [`OB_ORDER_W-1:0] way_count,
    input wire [   `OB_INST-1:0] stale_flags
);

  localparam integer AW = `OB_CSR_AW;
  localparam integer REASONS = `OB_REASONS;
  localparam integer ENGINES = `OB_ENGINES;
  localparam integer INST_W = `OB_INST_W;
  localparam [15:0] INST_LIMIT = `OB_INST;
  localparam [1:0] RESP_OKAY = 2'b00;

  // Register fields
  localparam integer CTRL_INTAKE_EN = 0;
  localparam integer CTRL_BOOK_RESET = 1;
  localparam [7:0] DIR_CTRL_MASK = 8'hF3;
  localparam [31:0] CMD_COMMIT = 32'd1;
  localparam [31:0] CMD_APPLY = 32'd2;
  localparam [31:0] CMD_READ = 32'd4;
  localparam integer IRQ_INTEGRITY = 0;

  // Counter windows
  localparam [AW-1:0] REJ_BASE = `OB_A_REJ_BASE;
  localparam [AW-1:0] SEQ_BASE = `OB_A_SEQ_BASE;
  localparam [AW-1:0] BIND_BASE = `OB_A_BIND_BASE;
  localparam [AW-3:0] REJ_WORDS = `OB_REASONS;
  localparam [AW-3:0] BIND_WORDS = `OB_ENGINES;
  localparam [AW-3:0] SEQ_WORDS = 16;  // SEQ_LAST covers 16 channels in every configuration
  localparam [31:0] COUNT_ONE = 1;
  localparam [AW-1:0] ACC_BASE = `OB_A_ACC_BASE;
  localparam [AW-1:0] GAP_BASE = `OB_A_GAP_BASE;
  localparam integer TYPES = 10;  // ADD to EPOCH
  localparam integer CHANNELS = 16;  // GAP_COUNT covers 16 channels in every configuration
  localparam [AW-3:0] ACC_WORDS = 10;
  localparam [AW-3:0] GAP_WORDS = 16;
  localparam integer ACC_W = 48;
  localparam integer HIGH_W = ACC_W - 32;
  localparam [ACC_W-1:0] ACC_ONE = 1;
  localparam integer CAUSE_W = `OB_CAUSES;
  localparam integer ORDER_W = `OB_ORDER_W;
  localparam integer CAM_USED_W = `OB_CAM_W + 1;

  // COUNT_CLEAR groups
  localparam integer CLEAR_REJ = 0;
  localparam integer CLEAR_ACC = 1;
  localparam integer CLEAR_GAP = 2;
  localparam integer CLEAR_FAULT = 3;

  // WRITE CHANNEL
  reg          aw_held_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [AW-1:0] aw_addr_reg;  // byte offset ignored
  /* verilator lint_on UNUSEDSIGNAL */
  reg          w_held_reg;
  reg [  31:0] w_data_reg;
  reg [   3:0] w_strb_reg;
  reg          bvalid_reg;

  assign s_csr_awready = !aw_held_reg && !bvalid_reg;
  assign s_csr_wready  = !w_held_reg && !bvalid_reg;

  // The write is done once both halves are held, one cycle before bvalid,
  // so a read that follows the response sees its effect.
  wire          write_fire = aw_held_reg && w_held_reg && !bvalid_reg;
  wire          write_ok = write_fire && (w_strb_reg == 4'hF);
  wire [AW-1:0] waddr = {aw_addr_reg[AW-1:2], 2'b00};

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
    end else begin
      if (s_csr_awvalid && s_csr_awready) begin
        aw_held_reg <= 1'b1;
      end
      if (s_csr_wvalid && s_csr_wready) begin
        w_held_reg <= 1'b1;
      end
      if (write_fire) begin
        aw_held_reg <= 1'b0;
        w_held_reg  <= 1'b0;
        bvalid_reg  <= 1'b1;
      end else if (s_csr_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_csr_awvalid && s_csr_awready) begin
      aw_addr_reg <= s_csr_awaddr;
    end
    if (s_csr_wvalid && s_csr_wready) begin
      w_data_reg <= s_csr_wdata;
      w_strb_reg <= s_csr_wstrb;
    end
  end

  assign s_csr_bvalid = bvalid_reg;
  assign s_csr_bresp  = RESP_OKAY;

  // CONFIGURATION REGISTERS
  reg          intake_en_reg;
  reg          book_reset_reg;
  reg  [ 15:0] inst_count_reg;
  reg  [127:0] hash_key_reg;
  reg  [ 15:0] dir_index_reg;
  reg  [  7:0] dir_ctrl_reg;
  reg  [ 31:0] dir_band_lo_reg;
  reg  [ 31:0] dir_band_hi_reg;
  reg  [ 31:0] dir_tick_reg;
  reg          irq_enable_reg;

  wire [ 15:0] inst_count_clamped = (w_data_reg[15:0] > INST_LIMIT) ? INST_LIMIT : w_data_reg[15:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      intake_en_reg <= 1'b0;
      book_reset_reg <= 1'b0;
      inst_count_reg <= INST_LIMIT;
      hash_key_reg <= 128'd0;
      dir_index_reg <= 16'd0;
      dir_ctrl_reg <= 8'd0;
      dir_band_lo_reg <= 32'd0;
      dir_band_hi_reg <= 32'd0;
      dir_tick_reg <= 32'd1;
      irq_enable_reg <= 1'b0;
    end else if (write_ok) begin
      case (waddr)
        `OB_A_CONTROL: begin
          intake_en_reg  <= w_data_reg[CTRL_INTAKE_EN];
          book_reset_reg <= w_data_reg[CTRL_BOOK_RESET];
        end
        `OB_A_INST_COUNT: inst_count_reg <= inst_count_clamped;
        `OB_A_HASH_KEY0: if (book_reset_reg) hash_key_reg[31:0] <= w_data_reg;
        `OB_A_HASH_KEY1: if (book_reset_reg) hash_key_reg[63:32] <= w_data_reg;
        `OB_A_HASH_KEY2: if (book_reset_reg) hash_key_reg[95:64] <= w_data_reg;
        `OB_A_HASH_KEY3: if (book_reset_reg) hash_key_reg[127:96] <= w_data_reg;
        `OB_A_DIR_INDEX: dir_index_reg <= w_data_reg[15:0];
        `OB_A_DIR_CTRL: dir_ctrl_reg <= w_data_reg[7:0] & DIR_CTRL_MASK;
        `OB_A_DIR_BAND_LO: dir_band_lo_reg <= w_data_reg;
        `OB_A_DIR_BAND_HI: dir_band_hi_reg <= w_data_reg;
        `OB_A_DIR_TICK: dir_tick_reg <= w_data_reg;
        `OB_A_IRQ_ENABLE: irq_enable_reg <= w_data_reg[IRQ_INTEGRITY];
        default: begin
        end
      endcase
    end
  end

  // BOOK RESET
  reg  book_rst_reg;
  wire book_rst_next = !rst_n || book_reset_reg;
  always @(posedge clk) begin
    book_rst_reg <= book_rst_next;
  end

  // The stream handshakes stop on the CONTROL bit itself, so they are low
  // from the cycle of the write response, one cycle before book_rst. Taking
  // the flop and not reset_hold keeps rst_n off a path to the ports.
  assign book_rst = book_rst_reg;
  assign reset_hold = book_rst_next;
  assign book_hold = book_reset_reg;
  assign cfg_intake_en = intake_en_reg;
  assign cfg_inst_count = inst_count_reg;
  assign cfg_hash_key = hash_key_reg;
  assign stg_index = dir_index_reg;
  assign stg_ctrl = dir_ctrl_reg;
  assign stg_band_lo = dir_band_lo_reg;
  assign stg_band_hi = dir_band_hi_reg;
  assign stg_tick = dir_tick_reg;

  // DIRECTORY COMMANDS
  wire cmd_write = write_ok && (waddr == `OB_A_DIR_CMD);
  assign cmd_commit = cmd_write && (w_data_reg == CMD_COMMIT);
  assign cmd_apply  = cmd_write && (w_data_reg == CMD_APPLY);
  assign cmd_read   = cmd_write && (w_data_reg == CMD_READ);

  // COUNTERS, FAULT AND INTERRUPT
  // The counters clear from the first cycle of the hold, so that no event of
  // a held cycle is counted.
  wire clear_stats = !rst_n || book_reset_reg || book_rst_reg;
  wire irq_clear = write_ok && (waddr == `OB_A_IRQ_STATUS) && w_data_reg[IRQ_INTEGRITY];
  reg fault_held_reg;
  reg [15:0] fault_inst_reg;
  reg [CAUSE_W-1:0] fault_cause_reg;
  reg [REASONS*32-1:0] rej_count_reg;

  wire count_clear_write = write_ok && (waddr == `OB_A_COUNT_CLEAR);
  wire clear_rej = count_clear_write && w_data_reg[CLEAR_REJ];
  wire clear_acc = count_clear_write && w_data_reg[CLEAR_ACC];
  wire clear_gap = count_clear_write && w_data_reg[CLEAR_GAP];
  wire clear_fault = count_clear_write && w_data_reg[CLEAR_FAULT];

  // A fault in the cycle of a clear is captured, to avoid losing it. The
  // cold path wins when both paths fault in one cycle.
  wire any_fault = fault_valid || hfault_valid;
  wire [15:0] any_fault_inst = fault_valid ? fault_inst : hfault_inst;
  wire [CAUSE_W-1:0] any_fault_cause = fault_valid ? fault_cause : hfault_cause;

  always @(posedge clk) begin
    if (clear_stats) begin
      fault_held_reg <= 1'b0;
      fault_inst_reg <= 16'd0;
    end else if (any_fault && (!fault_held_reg || irq_clear)) begin
      fault_held_reg <= 1'b1;
      fault_inst_reg <= any_fault_inst;
    end else if (irq_clear) begin
      fault_held_reg <= 1'b0;
      fault_inst_reg <= 16'd0;
    end
  end

  always @(posedge clk) begin
    if (clear_stats) begin
      fault_cause_reg <= {CAUSE_W{1'b0}};
    end else if (any_fault && (!fault_held_reg || irq_clear)) begin
      fault_cause_reg <= any_fault_cause;
    end else if (irq_clear) begin
      fault_cause_reg <= {CAUSE_W{1'b0}};
    end
  end

  // A group clear goes first and an event of the same cycle counts after it.
  wire reject_seen = rec_valid && (rec_kind == `OB_KIND_REJECT);
  genvar reason;
  generate
    for (reason = 1; reason <= REASONS; reason = reason + 1) begin : g_rej
      localparam [3:0] CODE = reason;
      wire bump = reject_seen && (rec_reason == CODE);
      always @(posedge clk) begin
        if (clear_stats) begin
          rej_count_reg[(reason-1)*32+:32] <= 32'd0;
        end else if (clear_rej) begin
          rej_count_reg[(reason-1)*32+:32] <= bump ? COUNT_ONE : 32'd0;
        end else if (bump) begin
          rej_count_reg[(reason-1)*32+:32] <= rej_count_reg[(reason-1)*32+:32] + COUNT_ONE;
        end
      end
    end
  endgenerate

  // EVENT TAPS
  // The accepted-record and gap events take one register on the way in, to
  // keep the type decode and the 48-bit carry in a cycle of their own.
  reg acc_event_reg;
  reg [3:0] acc_type_reg;
  reg gap_event_reg;
  reg [3:0] gap_chan_reg;
  wire accept_seen = rec_valid && (rec_kind != `OB_KIND_REJECT) && (rec_kind != `OB_KIND_FILL);

  always @(posedge clk) begin
    if (clear_stats) begin
      acc_event_reg <= 1'b0;
      gap_event_reg <= 1'b0;
    end else begin
      acc_event_reg <= accept_seen;
      gap_event_reg <= gap_valid;
    end
  end

  always @(posedge clk) begin
    acc_type_reg <= rec_type;
    gap_chan_reg <= gap_chan;
  end

  // ACCEPTED COUNTERS
  reg [TYPES*ACC_W-1:0] acc_count_reg;
  reg [HIGH_W-1:0] count_high_reg;
  genvar msg_type;
  generate
    for (msg_type = 1; msg_type <= TYPES; msg_type = msg_type + 1) begin : g_acc
      localparam [3:0] CODE = msg_type;
      wire bump = acc_event_reg && (acc_type_reg == CODE);
      always @(posedge clk) begin
        if (clear_stats) begin
          acc_count_reg[(msg_type-1)*ACC_W+:ACC_W] <= {ACC_W{1'b0}};
        end else if (clear_acc) begin
          acc_count_reg[(msg_type-1)*ACC_W+:ACC_W] <= bump ? ACC_ONE : {ACC_W{1'b0}};
        end else if (bump) begin
          acc_count_reg[(msg_type-1)*ACC_W+:ACC_W] <= acc_count_reg[(msg_type-1)*ACC_W+:ACC_W] + ACC_ONE;
        end
      end
    end
  endgenerate

  // GAP COUNTERS
  reg [CHANNELS*32-1:0] gap_count_reg;
  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_gap
      localparam [3:0] CODE = channel;
      wire bump = gap_event_reg && (gap_chan_reg == CODE);
      always @(posedge clk) begin
        if (clear_stats) begin
          gap_count_reg[channel*32+:32] <= 32'd0;
        end else if (clear_gap) begin
          gap_count_reg[channel*32+:32] <= bump ? COUNT_ONE : 32'd0;
        end else if (bump) begin
          gap_count_reg[channel*32+:32] <= gap_count_reg[channel*32+:32] + COUNT_ONE;
        end
      end
    end
  endgenerate

  // FAULT COUNTER
  // Both paths can fault in one cycle, so the counter moves by up to two.
  reg  [31:0] fault_count_reg;
  wire [31:0] fault_events = {31'd0, fault_valid} + {31'd0, hfault_valid};

  always @(posedge clk) begin
    if (clear_stats) begin
      fault_count_reg <= 32'd0;
    end else if (clear_fault) begin
      fault_count_reg <= fault_events;
    end else begin
      fault_count_reg <= fault_count_reg + fault_events;
    end
  end

  // ORDER COUNT
  localparam [ORDER_W-CAM_USED_W-1:0] CAM_PAD = 0;
  reg [ORDER_W-1:0] order_count_reg;

  always @(posedge clk) begin
    if (clear_stats) begin
      order_count_reg <= {ORDER_W{1'b0}};
    end else begin
      order_count_reg <= way_count + {CAM_PAD, occ_cam};
    end
  end

  // STALE COUNT
  // The stale flags are summed one chunk per cycle, with the chunk taken into
  // a register first, and the sum is published after the last chunk.
  localparam integer INST = `OB_INST;
  localparam integer CHUNK_W = (INST_W > 6) ? 6 : INST_W;
  localparam integer CHUNK = 1 << CHUNK_W;
  localparam integer CHUNKS = INST / CHUNK;
  localparam integer PTR_W = (INST_W > CHUNK_W) ? INST_W - CHUNK_W : 1;
  localparam integer CHUNK_LAST = CHUNKS - 1;
  localparam [PTR_W-1:0] PTR_LAST = CHUNK_LAST[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam integer STALE_W = 12;

  reg [PTR_W-1:0] stale_ptr_reg;
  reg [CHUNK-1:0] stale_chunk_reg;
  reg stale_first_reg;
  reg stale_last_reg;
  reg [STALE_W-1:0] stale_sum_reg;
  reg [STALE_W-1:0] stale_count_reg;
  reg [STALE_W-1:0] chunk_ones;
  integer chunk_bit;

  always @* begin
    chunk_ones = {STALE_W{1'b0}};
    for (chunk_bit = 0; chunk_bit < CHUNK; chunk_bit = chunk_bit + 1) begin
      chunk_ones = chunk_ones + {{(STALE_W - 1) {1'b0}}, stale_chunk_reg[chunk_bit]};
    end
  end

  wire [STALE_W-1:0] stale_base = stale_first_reg ? {STALE_W{1'b0}} : stale_sum_reg;
  wire [STALE_W-1:0] stale_total = stale_base + chunk_ones;

  always @(posedge clk) begin
    if (clear_stats) begin
      stale_ptr_reg   <= {PTR_W{1'b0}};
      stale_first_reg <= 1'b0;
      stale_last_reg  <= 1'b0;
      stale_sum_reg   <= {STALE_W{1'b0}};
      stale_count_reg <= {STALE_W{1'b0}};
    end else begin
      stale_ptr_reg   <= (stale_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : stale_ptr_reg + PTR_ONE;
      stale_first_reg <= (stale_ptr_reg == {PTR_W{1'b0}});
      stale_last_reg  <= (stale_ptr_reg == PTR_LAST);
      stale_sum_reg   <= stale_total;
      if (stale_last_reg) begin
        stale_count_reg <= stale_total;
      end
    end
  end

  always @(posedge clk) begin
    stale_chunk_reg <= stale_flags[stale_ptr_reg*CHUNK+:CHUNK];
  end

  assign irq = fault_held_reg && irq_enable_reg;

  // FIFO LEVEL
  // The level is registered once, and a write sets the high mark to it.
  wire fifo_mark_write = write_ok && (waddr == `OB_A_FIFO_LEVEL);
  reg [9:0] fifo_level_reg;
  reg [9:0] fifo_high_reg;

  always @(posedge clk) begin
    if (clear_stats) begin
      fifo_level_reg <= 10'd0;
    end else begin
      fifo_level_reg <= fifo_level;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_high_reg <= 10'd0;
    end else if (fifo_mark_write || (fifo_level_reg > fifo_high_reg)) begin
      fifo_high_reg <= fifo_level_reg;
    end
  end

  // CAM HIGH MARK
  // Kept over a book reset like the FIFO mark. A write sets it to the present
  // occupancy, which is itself one cycle behind the CAM entries.
  wire cam_mark_write = write_ok && (waddr == `OB_A_CAM_HWM);
  reg [`OB_CAM_W:0] cam_high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cam_high_reg <= {(`OB_CAM_W + 1) {1'b0}};
    end else if (cam_mark_write || (occ_cam > cam_high_reg)) begin
      cam_high_reg <= occ_cam;
    end
  end

  // ENGINE BINDING
  reg [ENGINES*32-1:0] bind_words;
  integer engine;
  always @* begin
    bind_words = {(ENGINES * 32) {1'b0}};
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin
      if (bind_valid[engine]) begin
        bind_words[engine*32+31] = 1'b1;
        bind_words[engine*32+:INST_W] = bind_inst[engine*INST_W+:INST_W];
      end
    end
  end

  wire        dir_busy_any = dir_busy || bind_busy;

  // MIGRATION STATUS
  // A migration that ends in the cycle of a clearing write is kept, so its
  // figures are never lost.
  wire migr_worst_write = write_ok && (waddr == `OB_A_MIGR_WORST);
  reg [31:0] migr_count_reg;
  reg [15:0] migr_worst_length_reg;
  reg [15:0] migr_worst_stall_reg;

  always @(posedge clk) begin
    if (clear_stats) begin
      migr_count_reg <= 32'd0;
    end else if (migr_done) begin
      migr_count_reg <= migr_count_reg + COUNT_ONE;
    end
  end

  always @(posedge clk) begin
    if (clear_stats) begin
      migr_worst_length_reg <= 16'd0;
      migr_worst_stall_reg  <= 16'd0;
    end else if (migr_worst_write) begin
      migr_worst_length_reg <= migr_done ? migr_length : 16'd0;
      migr_worst_stall_reg  <= migr_done ? migr_stall : 16'd0;
    end else if (migr_done) begin
      if (migr_length > migr_worst_length_reg) begin
        migr_worst_length_reg <= migr_length;
      end
      if (migr_stall > migr_worst_stall_reg) begin
        migr_worst_stall_reg <= migr_stall;
      end
    end
  end

  // READ CHANNEL
  reg         rvalid_reg;
  reg  [31:0] rdata_reg;
  reg  [31:0] rdata_next;

  // RESCAN STATUS
  // The waiting count saturates at the width of its field.
  localparam integer WAITING_W = `OB_INST_W + 2;
  wire [31:0] rescan_waiting_wide = {{(32 - WAITING_W) {1'b0}}, rescan_waiting};
  wire [11:0] rescan_waiting_field = (rescan_waiting_wide > 32'd4095) ? 12'hFFF :
      rescan_waiting_wide[11:0];

  wire [AW-1:0] raddr = {s_csr_araddr[AW-1:2], 2'b00};
  wire [AW-3:0] rword = raddr[AW-1:2];
  wire [AW-3:0] rej_word = rword - REJ_BASE[AW-1:2];
  wire [AW-3:0] seq_word = rword - SEQ_BASE[AW-1:2];
  wire [AW-3:0] bind_word = rword - BIND_BASE[AW-1:2];
  wire [AW-3:0] acc_word = rword - ACC_BASE[AW-1:2];
  wire [AW-3:0] gap_word = rword - GAP_BASE[AW-1:2];
  wire [3:0] acc_slot = acc_word[3:0];
  wire [3:0] gap_slot = gap_word[3:0];
  wire in_acc = (rword >= ACC_BASE[AW-1:2]) && (acc_word < ACC_WORDS);
  wire in_gap = (rword >= GAP_BASE[AW-1:2]) && (gap_word < GAP_WORDS);
  wire [3:0] rej_slot = rej_word[3:0];
  wire [3:0] seq_slot = seq_word[3:0];
  wire [`OB_ENGINE_W-1:0] bind_slot = bind_word[`OB_ENGINE_W-1:0];
  wire in_rej = (rword >= REJ_BASE[AW-1:2]) && (rej_word < REJ_WORDS);
  wire in_seq = (rword >= SEQ_BASE[AW-1:2]) && (seq_word < SEQ_WORDS);
  wire in_bind = (rword >= BIND_BASE[AW-1:2]) && (bind_word < BIND_WORDS);
  wire init_done_status = init_done_all && !book_reset_reg && !book_rst_reg;

  // The rescan counters live in ob_rescan and clear a cycle after the
  // registers here, so they read 0 in that cycle to hide an event of the
  // first held cycle.
  wire [31:0] rescan_count_shown = book_rst_reg ? 32'd0 : rescan_count;
  wire [31:0] rescan_abort_shown = book_rst_reg ? 32'd0 : rescan_abort;

  always @* begin
    rdata_next = 32'd0;
    case (raddr)
      `OB_A_ID: rdata_next = `OB_ID_VALUE;
      `OB_A_CONTROL: rdata_next = {30'd0, book_reset_reg, intake_en_reg};
      `OB_A_STATUS: rdata_next = {30'd0, dir_busy_any, init_done_status};
      `OB_A_INST_COUNT: rdata_next = {16'd0, inst_count_reg};
      `OB_A_HASH_KEY0: rdata_next = hash_key_reg[31:0];
      `OB_A_HASH_KEY1: rdata_next = hash_key_reg[63:32];
      `OB_A_HASH_KEY2: rdata_next = hash_key_reg[95:64];
      `OB_A_HASH_KEY3: rdata_next = hash_key_reg[127:96];
      `OB_A_DIR_INDEX: rdata_next = {16'd0, dir_index_reg};
      `OB_A_DIR_CTRL: rdata_next = {24'd0, dir_ctrl_reg};
      `OB_A_DIR_BAND_LO: rdata_next = dir_band_lo_reg;
      `OB_A_DIR_BAND_HI: rdata_next = dir_band_hi_reg;
      `OB_A_DIR_TICK: rdata_next = dir_tick_reg;
      `OB_A_DIR_STATUS: rdata_next = {23'd0, dir_pending_bit, dir_error, 3'd0, dir_busy_any};
      `OB_A_DIR_PENDING: rdata_next = {16'd0, dir_pending_count};
      `OB_A_RB_CTRL: rdata_next = {24'd0, rb_ctrl};
      `OB_A_RB_BAND_LO: rdata_next = rb_band_lo;
      `OB_A_RB_BAND_HI: rdata_next = rb_band_hi;
      `OB_A_RB_TICK: rdata_next = rb_tick;
      `OB_A_EPOCH: rdata_next = {16'd0, epoch_cur};
      `OB_A_OCCUPANCY: begin
        rdata_next[`OB_CAM_W:0] = occ_cam;
        rdata_next[16+:`OB_PURGE_W+1] = occ_purge;
        rdata_next[31:24] = occ_inflight;
      end
      `OB_A_FIFO_LEVEL: rdata_next = {6'd0, fifo_high_reg, 6'd0, fifo_level_reg};
      `OB_A_CAM_HWM: rdata_next[`OB_CAM_W:0] = cam_high_reg;
      `OB_A_FAULT: begin
        rdata_next[31] = fault_held_reg;
        rdata_next[16+:CAUSE_W] = fault_cause_reg;
        rdata_next[15:0] = fault_inst_reg;
      end
      `OB_A_FAULT_COUNT: rdata_next = fault_count_reg;
      `OB_A_STALE_COUNT: rdata_next[STALE_W-1:0] = stale_count_reg;
      `OB_A_COUNT_HIGH: rdata_next[HIGH_W-1:0] = count_high_reg;
      `OB_A_ORDER_COUNT: rdata_next[ORDER_W-1:0] = order_count_reg;
      `OB_A_IRQ_STATUS: rdata_next = {31'd0, fault_held_reg};
      `OB_A_IRQ_ENABLE: rdata_next = {31'd0, irq_enable_reg};
      `OB_A_SEQ_SYNC: rdata_next = {16'd0, seq_sync};
      `OB_A_MIGR_STATUS: rdata_next = {31'd0, migr_pending};
      `OB_A_MIGR_COUNT: rdata_next = migr_count_reg;
      `OB_A_MIGR_WORST: rdata_next = {migr_worst_stall_reg, migr_worst_length_reg};
      `OB_A_RESCAN_STATUS: rdata_next = {4'd0, rescan_waiting_field, 15'd0, rescan_busy};
      `OB_A_RESCAN_COUNT: rdata_next = rescan_count_shown;
      `OB_A_RESCAN_ABORT: rdata_next = rescan_abort_shown;
      default: begin
        if (in_rej) begin
          rdata_next = rej_count_reg[rej_slot*32+:32];
        end else if (in_seq) begin
          rdata_next = seq_last[seq_slot*32+:32];
        end else if (in_bind) begin
          rdata_next = bind_words[bind_slot*32+:32];
        end else if (in_acc) begin
          rdata_next = acc_count_reg[acc_slot*ACC_W+:32];
        end else if (in_gap) begin
          rdata_next = gap_count_reg[gap_slot*32+:32];
        end
      end
    endcase
  end

  assign s_csr_arready = !rvalid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid_reg <= 1'b0;
    end else if (s_csr_arvalid && s_csr_arready) begin
      rvalid_reg <= 1'b1;
    end else if (s_csr_rready) begin
      rvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_csr_arvalid && s_csr_arready) begin
      rdata_reg <= rdata_next;
    end
  end

  // HIGH WORD SNAPSHOT
  // A read of a low word takes the high bits of the same counter in the
  // cycle its address is taken, so the two words never tear.
  wire acc_low_read = s_csr_arvalid && s_csr_arready && in_acc;

  always @(posedge clk) begin
    if (clear_stats) begin
      count_high_reg <= {HIGH_W{1'b0}};
    end else if (acc_low_read) begin
      count_high_reg <= acc_count_reg[acc_slot*ACC_W+32+:HIGH_W];
    end
  end

  assign s_csr_rvalid = rvalid_reg;
  assign s_csr_rdata  = rdata_reg;
  assign s_csr_rresp  = RESP_OKAY;

endmodule
