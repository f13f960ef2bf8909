// Publisher with the result merge, the m_depth and m_bbo queues, the BBO table and its read port.
`include "ob_defs.vh"

module ob_pub (
    input wire clk,
    input wire book_rst,
    input wire reset_hold,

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

  // RESULT MERGE
  // The skid entry is older than both buses, and the hot bus goes ahead of
  // the cold one in the same cycle. Results come from at most one issue per
  // cycle over two fixed latencies, so n cycles bring at most n+1 of them
  // and one skid entry always has room.
  reg               skid_valid_reg;
  reg  [DREC_W-1:0] skid_depth_reg;
  reg               skid_bbo_valid_reg;
  reg  [BREC_W-1:0] skid_bbo_reg;

  wire              push_valid = skid_valid_reg || hres_valid || res_valid;
  wire              push_from_hot = !skid_valid_reg && hres_valid;

  reg  [DREC_W-1:0] push_depth;
  reg               push_bbo_valid;
  reg  [BREC_W-1:0] push_bbo;

  always @* begin
    if (skid_valid_reg) begin
      push_depth     = skid_depth_reg;
      push_bbo_valid = skid_bbo_valid_reg;
      push_bbo       = skid_bbo_reg;
    end else if (push_from_hot) begin
      push_depth     = hres_depth;
      push_bbo_valid = hres_bbo_valid;
      push_bbo       = hres_bbo;
    end else begin
      push_depth     = res_depth;
      push_bbo_valid = res_bbo_valid;
      push_bbo       = res_bbo;
    end
  end

  wire skid_load = skid_valid_reg ? (hres_valid || res_valid) : (hres_valid && res_valid);
  wire skid_take_hot = skid_valid_reg && hres_valid;

  always @(posedge clk) begin
    if (book_rst) begin
      skid_valid_reg <= 1'b0;
    end else begin
      skid_valid_reg <= skid_load;
    end
  end

  // Skid data needs no reset, because skid_valid guards it.
  always @(posedge clk) begin
    if (skid_load) begin
      if (skid_take_hot) begin
        skid_depth_reg     <= hres_depth;
        skid_bbo_valid_reg <= hres_bbo_valid;
        skid_bbo_reg       <= hres_bbo;
      end else begin
        skid_depth_reg     <= res_depth;
        skid_bbo_valid_reg <= res_bbo_valid;
        skid_bbo_reg       <= res_bbo;
      end
    end
  end

  wire push_bbo_rec = push_valid && push_bbo_valid;

  assign rec_valid  = push_valid;
  assign rec_kind   = push_depth[`OB_DREC_KIND];
  assign rec_reason = push_depth[`OB_DREC_REASON];
  assign rec_type   = push_depth[`OB_DREC_TYPE];

  // OUTPUT QUEUES
  ob_outq #(
      .WIDTH(DREC_W)
  ) u_depth_q (
      .clk     (clk),
      .book_rst(book_rst),
      .in_valid(push_valid),
      .in_data (push_depth),
      .m_tvalid(m_depth_tvalid),
      .m_tready(m_depth_tready),
      .m_tdata (m_depth_tdata)
  );

  ob_outq #(
      .WIDTH(BREC_W)
  ) u_bbo_q (
      .clk     (clk),
      .book_rst(book_rst),
      .in_valid(push_bbo_rec),
      .in_data (push_bbo),
      .m_tvalid(m_bbo_tvalid),
      .m_tready(m_bbo_tready),
      .m_tdata (m_bbo_tdata)
  );

  assign m_depth_tlast = 1'b1;
  assign m_bbo_tlast   = 1'b1;

  // CREDITS
  // A fill without a record took both credits at issue and gives them back
  // here. Results and such fills share the fixed latencies of one issue per
  // cycle, so with a take and a push at most three come back in a cycle.
  wire [1:0] none_count = {1'b0, res_none} + {1'b0, hres_none};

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

  // BBO TABLE
  // The table is written as a record enters the m_bbo queue, so it follows
  // m_bbo order on both paths.
  reg [BREC_W-1:0] init_entry;
  always @* begin
    init_entry = {BREC_W{1'b0}};
    init_entry[`OB_BREC_INST] = {{(16 - INST_W) {1'b0}}, init_index_reg};
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The record instrument is below OB_INST, so only its low bits address the table.
  wire [      15:0] bbo_inst = push_bbo[`OB_BREC_INST];
  /* verilator lint_on UNUSEDSIGNAL */
  wire              table_wr_en = !init_done_reg || push_bbo_rec;
  wire [INST_W-1:0] table_wr_addr = init_done_reg ? bbo_inst[INST_W-1:0] : init_index_reg;
  wire [BREC_W-1:0] table_wr_data = init_done_reg ? push_bbo : init_entry;
  wire [BREC_W-1:0] table_rd_data;

  ob_ram_1r1w #(
      .DEPTH (INST),
      .WIDTH (BREC_W),
      .ADDR_W(INST_W)
  ) u_table (
      .clk    (clk),
      .rd_en  (s_bbo_rd_valid),
      .rd_addr(s_bbo_rd_instrument[INST_W-1:0]),
      .rd_data(table_rd_data),
      .wr_en  (table_wr_en),
      .wr_addr(table_wr_addr),
      .wr_data(table_wr_data)
  );

  // READ PORT
  // The request flop resets on reset_hold, the unregistered form of
  // book_rst, because a request in the first cycle after rst_n rises must
  // still be answered while book_rst is high for one more cycle. The answer
  // flop resets on book_rst, which then tells whether the request's own
  // cycle was held in reset.
  reg              rd_valid_reg;
  reg              rd_in_range_reg;
  reg [INST_W-1:0] rd_slot_reg;
  reg              answer_valid_reg;
  reg [BREC_W-1:0] answer_reg;

  reg [BREC_W-1:0] answer_next;
  always @* begin
    answer_next = table_rd_data;
    answer_next[`OB_BREC_STALE] = table_rd_data[`OB_BREC_STALE] || live_stale[rd_slot_reg];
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
    rd_slot_reg <= s_bbo_rd_instrument[INST_W-1:0];
    if (rd_valid_reg) begin
      answer_reg <= answer_next;
    end
  end

  assign m_bbo_rd_valid = answer_valid_reg;
  assign m_bbo_rd_data  = answer_reg;

endmodule
