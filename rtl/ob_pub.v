// Publisher with the result merge, the m_depth and m_bbo queues, the BBO table and its read port.
`include "ob_defs.vh"

module ob_pub (
    input wire clk,
    input wire book_rst,
    input wire reset_hold,
    input wire book_hold,

    input wire                  res_valid,
    input wire                  res_none,
    input wire [`OB_DREC_W-1:0] res_depth,
    input wire                  res_bbo_valid,
    input wire [`OB_BREC_W-1:0] res_bbo,

    input wire                  hres_valid,
    input wire                  hres_none,
    input wire [`OB_DREC_W-1:0] hres_depth,
    input wire                  hres_bbo_valid,
    input wire [`OB_BREC_W-1:0] hres_bbo,

    output wire                  m_depth_tvalid,
    input  wire                  m_depth_tready,
    output wire [`OB_DREC_W-1:0] m_depth_tdata,
    output wire                  m_depth_tlast,

    output wire                  m_bbo_tvalid,
    input  wire                  m_bbo_tready,
    output wire [`OB_BREC_W-1:0] m_bbo_tdata,
    output wire                  m_bbo_tlast,

    input  wire                  s_bbo_rd_valid,
    input  wire [          15:0] s_bbo_rd_instrument,
    output wire                  m_bbo_rd_valid,
    output wire [`OB_BREC_W-1:0] m_bbo_rd_data,

    input wire [`OB_INST-1:0] live_stale,

    output wire       rec_valid,
    output wire [2:0] rec_kind,
    output wire [3:0] rec_reason,
    output wire [3:0] rec_type,

    output wire [1:0] credit_depth_ret,
    output wire [1:0] credit_bbo_ret,
    output wire       init_done
);

  localparam integer INST = `OB_INST;
  localparam integer INST_W = `OB_INST_W;
  localparam integer DREC_W = `OB_DREC_W;
  localparam integer BREC_W = `OB_BREC_W;
  localparam [15:0] INST_LIMIT = `OB_INST;
  localparam [INST_W-1:0] LAST_INDEX = {INST_W{1'b1}};
  localparam [INST_W-1:0] INDEX_ONE = 1;

  // The BBO table is split into banks of one macro depth, each with its own
  // write registers, so no write net reaches more than one macro row.
  localparam integer MACRO_DEPTH = 128;
  localparam integer BANK_DEPTH = (INST < MACRO_DEPTH) ? INST : MACRO_DEPTH;
  localparam integer BANKS = INST / BANK_DEPTH;
  localparam integer WORD_W = $clog2(BANK_DEPTH);
  localparam integer BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  // HOT RESULT ALIGNMENT
  // Engine results come one cycle ahead of the cold path. They are
  // registered here so both buses reach the merge at F+7 in issue order,
  // and two results never meet.
  reg              hot_valid_reg;
  reg              hot_none_reg;
  reg              hot_bbo_valid_reg;
  reg [DREC_W-1:0] hot_depth_reg;
  reg [BREC_W-1:0] hot_bbo_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      hot_valid_reg     <= 1'b0;
      hot_none_reg      <= 1'b0;
      hot_bbo_valid_reg <= 1'b0;
    end else begin
      hot_valid_reg     <= hres_valid;
      hot_none_reg      <= hres_none;
      hot_bbo_valid_reg <= hres_bbo_valid;
    end
  end

  // Hot data needs no reset, because hot_valid guards it.
  always @(posedge clk) begin
    hot_depth_reg <= hres_depth;
    hot_bbo_reg   <= hres_bbo;
  end

  // RESULT MERGE
  wire              push_valid = hot_valid_reg || res_valid;
  wire [DREC_W-1:0] push_depth = hot_valid_reg ? hot_depth_reg : res_depth;
  wire              push_bbo_valid = hot_valid_reg ? hot_bbo_valid_reg : res_bbo_valid;
  wire [BREC_W-1:0] push_bbo = hot_valid_reg ? hot_bbo_reg : res_bbo;
  wire              push_bbo_rec = push_valid && push_bbo_valid;

  assign rec_valid  = push_valid;
  assign rec_kind   = push_depth[`OB_DREC_KIND];
  assign rec_reason = push_depth[`OB_DREC_REASON];
  assign rec_type   = push_depth[`OB_DREC_TYPE];

  // OUTPUT QUEUES
  ob_outq #(
      .WIDTH(DREC_W)
  ) u_depth_q (
      .clk      (clk),
      .book_rst (book_rst),
      .book_hold(book_hold),
      .in_valid (push_valid),
      .in_data  (push_depth),
      .m_tvalid (m_depth_tvalid),
      .m_tready (m_depth_tready),
      .m_tdata  (m_depth_tdata)
  );

  ob_outq #(
      .WIDTH(BREC_W)
  ) u_bbo_q (
      .clk      (clk),
      .book_rst (book_rst),
      .book_hold(book_hold),
      .in_valid (push_bbo_rec),
      .in_data  (push_bbo),
      .m_tvalid (m_bbo_tvalid),
      .m_tready (m_bbo_tready),
      .m_tdata  (m_bbo_tdata)
  );

  assign m_depth_tlast = 1'b1;
  assign m_bbo_tlast   = 1'b1;

  // CREDITS
  // A fill without a record took both credits at issue and gives them back
  // here. One issue per cycle reaches the merge, so a take and one result or
  // fill are the most that come back in a cycle.
  wire [1:0] none_count = {1'b0, res_none} + {1'b0, hot_none_reg};

  reg  [1:0] credit_depth_reg;
  reg  [1:0] credit_bbo_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      credit_depth_reg <= 2'd0;
      credit_bbo_reg   <= 2'd0;
    end else begin
      credit_depth_reg <= {1'b0, m_depth_tvalid && m_depth_tready} + none_count;
      credit_bbo_reg <= {1'b0, m_bbo_tvalid && m_bbo_tready} +
          {1'b0, push_valid && !push_bbo_valid} + none_count;
    end
  end

  assign credit_depth_ret = credit_depth_reg;
  assign credit_bbo_ret   = credit_bbo_reg;

  // INIT WALK
  reg              init_done_reg;
  reg [INST_W-1:0] init_index_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      init_done_reg  <= 1'b0;
      init_index_reg <= {INST_W{1'b0}};
    end else if (!init_done_reg) begin
      init_index_reg <= init_index_reg + INDEX_ONE;
      if (init_index_reg == LAST_INDEX) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // BBO TABLE WRITE
  // The table is written in the order records enter the m_bbo queue. A
  // write spends one cycle in the table write register and one in the
  // write register of its bank before the macros take it.
  reg [BREC_W-1:0] init_entry;
  always @* begin
    init_entry = {BREC_W{1'b0}};
    init_entry[`OB_BREC_INST] = {{(16 - INST_W) {1'b0}}, init_index_reg};
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The record instrument is below OB_INST, so only its low bits address the table.
  wire [      15:0] bbo_inst = push_bbo[`OB_BREC_INST];
  /* verilator lint_on UNUSEDSIGNAL */

  reg               table_wr_valid_reg;
  reg  [INST_W-1:0] table_wr_inst_reg;
  reg  [BREC_W-1:0] table_wr_data_reg;
  reg               held_valid_reg;  // copy of the bank write registers
  reg  [INST_W-1:0] held_inst_reg;
  reg  [BREC_W-1:0] held_data_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      table_wr_valid_reg <= 1'b0;
      held_valid_reg     <= 1'b0;
    end else begin
      table_wr_valid_reg <= !init_done_reg || push_bbo_rec;
      held_valid_reg     <= table_wr_valid_reg;
    end
  end

  always @(posedge clk) begin
    table_wr_inst_reg <= init_done_reg ? bbo_inst[INST_W-1:0] : init_index_reg;
    table_wr_data_reg <= init_done_reg ? push_bbo : init_entry;
    held_inst_reg     <= table_wr_inst_reg;
    held_data_reg     <= table_wr_data_reg;
  end

  // BANK SPLIT
  /* verilator lint_off UNUSEDSIGNAL */
  // Zero extension covers a table of one bank.
  wire [INST_W+BANK_W-1:0] wide_wr_inst = {{BANK_W{1'b0}}, table_wr_inst_reg};
  wire [INST_W+BANK_W-1:0] wide_rd_inst = {{BANK_W{1'b0}}, s_bbo_rd_instrument[INST_W-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_W-1:0] wr_word = wide_wr_inst[WORD_W-1:0];
  wire [BANK_W-1:0] wr_bank = wide_wr_inst[WORD_W+:BANK_W];
  wire [WORD_W-1:0] rd_word = wide_rd_inst[WORD_W-1:0];
  wire [BANK_W-1:0] rd_bank = wide_rd_inst[WORD_W+:BANK_W];

  wire [BREC_W-1:0] bank_rd_data[0:BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_INDEX = bank;

      reg              wr_en_reg;
      reg [WORD_W-1:0] wr_word_reg;
      reg [BREC_W-1:0] wr_data_reg;

      always @(posedge clk) begin
        if (book_rst) begin
          wr_en_reg <= 1'b0;
        end else begin
          wr_en_reg <= table_wr_valid_reg && (wr_bank == BANK_INDEX);
        end
      end

      // A bank loads only its own writes, which also keeps synthesis from
      // merging the copies back into one register.
      always @(posedge clk) begin
        if (table_wr_valid_reg && (wr_bank == BANK_INDEX)) begin
          wr_word_reg <= wr_word;
          wr_data_reg <= table_wr_data_reg;
        end
      end

      ob_ram_1r1w #(
          .DEPTH (BANK_DEPTH),
          .WIDTH (BREC_W),
          .ADDR_W(WORD_W)
      ) u_table (
          .clk    (clk),
          .rd_en  (s_bbo_rd_valid && (rd_bank == BANK_INDEX)),
          .rd_addr(rd_word),
          .rd_data(bank_rd_data[bank]),
          .wr_en  (wr_en_reg),
          .wr_addr(wr_word_reg),
          .wr_data(wr_data_reg)
      );
    end
  endgenerate

  // READ PORT
  // The request flop resets on reset_hold, the unregistered form of
  // book_rst, because a request in the first cycle after rst_n rises must
  // still be answered while book_rst is high for one more cycle. The answer
  // flop resets on book_rst, which then tells whether the request's own
  // cycle was held in reset.
  reg               rd_valid_reg;
  reg               rd_in_range_reg;
  reg               rd_unwritten_reg;
  reg  [INST_W-1:0] rd_slot_reg;
  reg  [BANK_W-1:0] rd_bank_reg;
  reg               forward_reg;
  reg  [BREC_W-1:0] forward_data_reg;
  reg               answer_valid_reg;
  reg  [BREC_W-1:0] answer_reg;

  // The macros lag the queue by the two write registers, so a write still
  // in either one is forwarded, the younger first. A write entering the
  // table write register in the request's cycle is not, which leaves the
  // older record as the answer.
  wire [INST_W-1:0] rd_inst = s_bbo_rd_instrument[INST_W-1:0];
  wire              forward_young = table_wr_valid_reg && (table_wr_inst_reg == rd_inst);
  wire              forward_old = held_valid_reg && (held_inst_reg == rd_inst);

  // Until the init walk has passed an entry it may hold a record from
  // before the book reset, which must not be read as live. In the last
  // cycle of book_rst the walk state is not yet reset, so it counts too.
  wire              unwritten = book_rst || (!init_done_reg && (rd_inst >= init_index_reg));

  reg  [BREC_W-1:0] blank_entry;
  always @* begin
    blank_entry = {BREC_W{1'b0}};
    blank_entry[`OB_BREC_INST] = {{(16 - INST_W) {1'b0}}, rd_slot_reg};
    blank_entry[`OB_BREC_STALE] = 1'b1;
  end

  wire [BREC_W-1:0] table_rd_data = forward_reg ? forward_data_reg : bank_rd_data[rd_bank_reg];

  reg  [BREC_W-1:0] answer_next;
  always @* begin
    answer_next = table_rd_data;
    answer_next[`OB_BREC_STALE] = table_rd_data[`OB_BREC_STALE] || live_stale[rd_slot_reg];
    if (rd_unwritten_reg) begin
      answer_next = blank_entry;
    end
    if (!rd_in_range_reg) begin
      answer_next = {BREC_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (reset_hold) begin
      rd_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= s_bbo_rd_valid;
    end
  end

  always @(posedge clk) begin
    if (book_rst) begin
      answer_valid_reg <= 1'b0;
    end else begin
      answer_valid_reg <= rd_valid_reg;
    end
  end

  always @(posedge clk) begin
    rd_in_range_reg <= s_bbo_rd_instrument < INST_LIMIT;
    rd_unwritten_reg <= unwritten;
    rd_slot_reg <= rd_inst;
    rd_bank_reg <= rd_bank;
    forward_reg <= forward_young || forward_old;
    forward_data_reg <= forward_young ? table_wr_data_reg : held_data_reg;
    if (rd_valid_reg) begin
      answer_reg <= answer_next;
    end
  end

  assign m_bbo_rd_valid = answer_valid_reg;
  assign m_bbo_rd_data  = answer_reg;

endmodule
