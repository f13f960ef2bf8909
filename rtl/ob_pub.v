// Publisher with the m_depth and m_bbo queues, the BBO table and its read port.
`include "ob_defs.vh"

module ob_pub (
    input wire clk,
    input wire book_rst,

    input wire                  res_valid,
    input wire [`OB_DREC_W-1:0] res_depth,
    input wire                  res_bbo_valid,
    input wire [`OB_BREC_W-1:0] res_bbo,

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

    output wire       credit_depth_ret,
    output wire [1:0] credit_bbo_ret,
    output wire       init_done
);

  localparam integer INST = `OB_INST;
  localparam integer INST_W = `OB_INST_W;
  localparam integer BREC_W = `OB_BREC_W;
  localparam [15:0] INST_LIMIT = `OB_INST;
  localparam [INST_W-1:0] LAST_INDEX = {INST_W{1'b1}};
  localparam [INST_W-1:0] INDEX_ONE = 1;

  // OUTPUT QUEUES
  wire push_bbo = res_valid && res_bbo_valid;

  ob_outq #(
      .WIDTH(`OB_DREC_W)
  ) u_depth_q (
      .clk     (clk),
      .book_rst(book_rst),
      .in_valid(res_valid),
      .in_data (res_depth),
      .m_tvalid(m_depth_tvalid),
      .m_tready(m_depth_tready),
      .m_tdata (m_depth_tdata)
  );

  ob_outq #(
      .WIDTH(BREC_W)
  ) u_bbo_q (
      .clk     (clk),
      .book_rst(book_rst),
      .in_valid(push_bbo),
      .in_data (res_bbo),
      .m_tvalid(m_bbo_tvalid),
      .m_tready(m_bbo_tready),
      .m_tdata (m_bbo_tdata)
  );

  assign m_depth_tlast = 1'b1;
  assign m_bbo_tlast   = 1'b1;

  // CREDITS
  reg       credit_depth_reg;
  reg [1:0] credit_bbo_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      credit_depth_reg <= 1'b0;
      credit_bbo_reg   <= 2'd0;
    end else begin
      credit_depth_reg <= m_depth_tvalid && m_depth_tready;
      credit_bbo_reg <= {1'b0, m_bbo_tvalid && m_bbo_tready} + {1'b0, res_valid && !res_bbo_valid};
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
  reg [BREC_W-1:0] init_entry;
  always @* begin
    init_entry = {BREC_W{1'b0}};
    init_entry[`OB_BREC_INST] = {{(16 - INST_W) {1'b0}}, init_index_reg};
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The record instrument is below OB_INST, so only its low bits address the table.
  wire [      15:0] bbo_inst = res_bbo[`OB_BREC_INST];
  /* verilator lint_on UNUSEDSIGNAL */
  wire              table_wr_en = !init_done_reg || push_bbo;
  wire [INST_W-1:0] table_wr_addr = init_done_reg ? bbo_inst[INST_W-1:0] : init_index_reg;
  wire [BREC_W-1:0] table_wr_data = init_done_reg ? res_bbo : init_entry;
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
  // The answer pipeline is not reset, because a request made during reset
  // or init must still be answered two cycles later.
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
    rd_valid_reg <= s_bbo_rd_valid;
    rd_in_range_reg <= s_bbo_rd_instrument < INST_LIMIT;
    rd_slot_reg <= s_bbo_rd_instrument[INST_W-1:0];
    answer_valid_reg <= rd_valid_reg;
    if (rd_valid_reg) begin
      answer_reg <= answer_next;
    end
  end

  assign m_bbo_rd_valid = answer_valid_reg;
  assign m_bbo_rd_data  = answer_reg;

endmodule
