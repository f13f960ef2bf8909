// Port protocol checker of ob_top.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_top_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  book_rst,
    input logic                  pub_init_done,
    input logic                  intake_en,
    input logic                  init_done_all,
    // message input
    input logic                  s_msg_tvalid,
    input logic                  s_msg_tready,
    input logic [ `OB_MSG_W-1:0] s_msg_tdata,
    input logic                  s_msg_tlast,
    // output streams
    input logic                  m_depth_tvalid,
    input logic                  m_depth_tready,
    input logic [`OB_DREC_W-1:0] m_depth_tdata,
    input logic                  m_depth_tlast,
    input logic                  m_bbo_tvalid,
    input logic                  m_bbo_tready,
    input logic [`OB_BREC_W-1:0] m_bbo_tdata,
    input logic                  m_bbo_tlast,
    // read port
    input logic                  s_bbo_rd_valid,
    input logic [          15:0] s_bbo_rd_instrument,
    input logic                  m_bbo_rd_valid,
    input logic [`OB_BREC_W-1:0] m_bbo_rd_data,
    // register slave
    input logic                  s_csr_awvalid,
    input logic                  s_csr_awready,
    input logic [`OB_CSR_AW-1:0] s_csr_awaddr,
    input logic                  s_csr_wvalid,
    input logic                  s_csr_wready,
    input logic [          31:0] s_csr_wdata,
    input logic [           3:0] s_csr_wstrb,
    input logic                  s_csr_bvalid,
    input logic                  s_csr_bready,
    input logic [           1:0] s_csr_bresp,
    input logic                  s_csr_arvalid,
    input logic                  s_csr_arready,
    input logic [`OB_CSR_AW-1:0] s_csr_araddr,
    input logic                  s_csr_rvalid,
    input logic                  s_csr_rready,
    input logic [          31:0] s_csr_rdata,
    input logic [           1:0] s_csr_rresp,
    input logic                  irq,
    // migration figures of ob_migr
    input logic                  migr_busy,
    input logic                  migr_done,
    input logic [          15:0] migr_stall
);

  localparam int ReadLatency = 2;
  localparam int CsrTimeout = 64;  // cycles a CSR request may wait for its response
  localparam logic [1:0] RespOkay = 2'b00;
  localparam int BookResetBit = 1;

  // HANDSHAKES
  wire msg_take = s_msg_tvalid && s_msg_tready;
  wire depth_take = m_depth_tvalid && m_depth_tready;
  wire bbo_take = m_bbo_tvalid && m_bbo_tready;
  wire aw_take = s_csr_awvalid && s_csr_awready;
  wire w_take = s_csr_wvalid && s_csr_wready;
  wire b_take = s_csr_bvalid && s_csr_bready;
  wire ar_take = s_csr_arvalid && s_csr_arready;
  wire r_take = s_csr_rvalid && s_csr_rready;

  // BOOK RESET WINDOW
  // CONTROL reads a written BOOK_RESET from the cycle in which the write's
  // response is presented. While it reads 1 the streams are quiet and
  // records presented but not taken are dropped, so the hold rules of the
  // output streams pause until book_rst has been low for two cycles.
  logic [`OB_CSR_AW-1:0] aw_addr_held;
  logic aw_held;
  logic [31:0] w_data_held;
  logic [3:0] w_strb_held;
  logic w_held;
  logic [1:0] write_queue[$];  // CONTROL write and its BOOK_RESET bit, per write not answered
  logic b_waiting;
  logic book_held_reg;
  logic [1:0] book_rst_hist;

  wire [`OB_CSR_AW-1:0] pair_addr = aw_take ? s_csr_awaddr : aw_addr_held;
  wire [31:0] pair_data = w_take ? s_csr_wdata : w_data_held;
  wire [3:0] pair_strb = w_take ? s_csr_wstrb : w_strb_held;
  wire pair_done = (aw_take || aw_held) && (w_take || w_held);
  wire ctrl_write = pair_done && (pair_addr == `OB_A_CONTROL) && (pair_strb == 4'hf);
  wire b_new = s_csr_bvalid && !b_waiting;

  logic [1:0] b_write;
  always_comb b_write = (write_queue.size() != 0) ? write_queue[0] : 2'b00;
  wire book_held = (b_new && b_write[1]) ? b_write[0] : book_held_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      aw_addr_held <= '0;
      w_data_held <= '0;
      w_strb_held <= '0;
      write_queue.delete();
      b_waiting <= 1'b0;
      book_held_reg <= 1'b0;
      book_rst_hist <= '0;
    end else begin
      if (pair_done) begin
        aw_held <= 1'b0;
        w_held  <= 1'b0;
      end else begin
        if (aw_take) begin
          aw_held <= 1'b1;
          aw_addr_held <= s_csr_awaddr;
        end
        if (w_take) begin
          w_held <= 1'b1;
          w_data_held <= s_csr_wdata;
          w_strb_held <= s_csr_wstrb;
        end
      end
      if (b_new && write_queue.size() != 0) void'(write_queue.pop_front());
      if (pair_done) write_queue.push_back({ctrl_write, pair_data[BookResetBit]});
      b_waiting <= s_csr_bvalid && !s_csr_bready;
      book_held_reg <= book_held;
      book_rst_hist <= {book_rst_hist[0], book_rst};
    end
  end

  wire book_quiet = book_held || book_rst || (|book_rst_hist);
  logic book_quiet_past;
  always_ff @(posedge clk) book_quiet_past <= !rst_n || book_quiet;

  // A held book reset drops every message and record in flight, so no beat
  // is taken and no record is presented from the cycle of the response.
  a_book_reset_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      book_held |-> !s_msg_tready && !m_depth_tvalid && !m_bbo_tvalid)
  else
    $error(
        "ob_top_chk a_book_reset_hold: s_msg_tready %0b, m_depth_tvalid %0b, m_bbo_tvalid %0b while CONTROL reads BOOK_RESET 1",
        s_msg_tready,
        m_depth_tvalid,
        m_bbo_tvalid
    );

  c_book_reset_under_traffic :
  cover property (@(posedge clk) disable iff (!rst_n)
      book_held && !book_held_reg && $past(s_msg_tready && (m_depth_tvalid || m_bbo_tvalid)));

  // S_MSG, DRIVER OBLIGATIONS
  // verilog_format: off
  a_msg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_msg_tvalid && !s_msg_tready |=> s_msg_tvalid && $stable({s_msg_tdata, s_msg_tlast}))
  else $error("ob_top_chk a_msg_hold: s_msg beat dropped or changed before the handshake");
  // verilog_format: on

  // Intake opens only after every init walk and while CONTROL.INTAKE_EN is
  // set.
  a_msg_ready_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_msg_tready |-> intake_en && init_done_all && !book_rst)
  else $error("ob_top_chk a_msg_ready_gate: s_msg_tready high before init or with intake off");

  a_book_reset_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) book_rst && $past(
      book_rst
  ) |-> !m_depth_tvalid && !m_bbo_tvalid)
  else $error("ob_top_chk a_book_reset_quiet: output record presented during a book reset");

  // M_DEPTH
  // verilog_format: off
  a_depth_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(m_depth_tvalid && !m_depth_tready) && !book_quiet && !book_quiet_past |->
      m_depth_tvalid && $stable({m_depth_tdata, m_depth_tlast}))
  else $error("ob_top_chk a_depth_hold: m_depth record dropped or changed before the handshake");
  // verilog_format: on

  a_depth_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_depth_tvalid |-> m_depth_tlast)
  else $error("ob_top_chk a_depth_last: m_depth tlast low");

  // M_BBO
  // verilog_format: off
  a_bbo_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(m_bbo_tvalid && !m_bbo_tready) && !book_quiet && !book_quiet_past |->
      m_bbo_tvalid && $stable({m_bbo_tdata, m_bbo_tlast}))
  else $error("ob_top_chk a_bbo_hold: m_bbo record dropped or changed before the handshake");
  // verilog_format: on

  a_bbo_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_bbo_tvalid |-> m_bbo_tlast)
  else $error("ob_top_chk a_bbo_last: m_bbo tlast low");

  // M_DEPTH RECORD FORMAT
  wire [2:0] depth_kind = m_depth_tdata[`OB_DREC_KIND];
  wire [3:0] depth_reason = m_depth_tdata[`OB_DREC_REASON];
  wire depth_has_changes = (depth_kind == `OB_KIND_LEVEL) || (depth_kind == `OB_KIND_FILL);
  logic depth_changes_ok;

  always_comb begin
    logic [`OB_CHG_W-1:0] change;
    depth_changes_ok = 1'b1;
    for (int c = 0; c < 3; c++) begin
      change = m_depth_tdata[`OB_DREC_CHG0+c*`OB_CHG_W+:`OB_CHG_W];
      if (change[`OB_CHG_OP] == `OB_CHG_NONE) begin
        if (change != '0) depth_changes_ok = 1'b0;
      end else begin
        if (!depth_has_changes) depth_changes_ok = 1'b0;
        if (change[`OB_CHG_INDEX] >= `OB_PUB) depth_changes_ok = 1'b0;
        if (change[7:2] != '0) depth_changes_ok = 1'b0;
      end
    end
  end

  a_depth_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_depth_tvalid |-> depth_kind <= `OB_KIND_FILL)
  else $error("ob_top_chk a_depth_kind: m_depth kind %0d is not defined", depth_kind);

  a_depth_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_depth_tvalid |-> ((depth_kind == `OB_KIND_REJECT) ==
                          (depth_reason != `OB_R_NONE)) &&
                         (depth_reason <= `OB_REASONS))
  else $error("ob_top_chk a_depth_reason: kind %0d with reason %0d", depth_kind, depth_reason);

  a_depth_changes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_depth_tvalid |-> depth_changes_ok &&
                         (depth_has_changes || !m_depth_tdata[`OB_DREC_SIDE]))
  else $error("ob_top_chk a_depth_changes: malformed change or side field, kind %0d", depth_kind);

  // M_BBO RECORD FORMAT
  function automatic logic bbo_record_ok(input logic [`OB_BREC_W-1:0] r);
    logic bid_v;
    logic ask_v;
    logic [31:0] bid_price;
    logic [31:0] ask_price;
    bid_v = r[`OB_BREC_BID_V];
    ask_v = r[`OB_BREC_ASK_V];
    bid_price = r[`OB_BREC_BID_PRICE];
    ask_price = r[`OB_BREC_ASK_PRICE];
    bbo_record_ok = 1'b1;
    if (!bid_v && (r[`OB_BREC_BID_PRICE] != '0 || r[`OB_BREC_BID_QTY] != '0)) bbo_record_ok = 1'b0;
    if (!ask_v && (r[`OB_BREC_ASK_PRICE] != '0 || r[`OB_BREC_ASK_QTY] != '0)) bbo_record_ok = 1'b0;
    if (r[`OB_BREC_CROSSED] != (bid_v && ask_v && bid_price > ask_price)) bbo_record_ok = 1'b0;
    if (r[`OB_BREC_LOCKED] != (bid_v && ask_v && bid_price == ask_price)) bbo_record_ok = 1'b0;
    if (r[47:42] != '0 || r[`OB_BREC_W-1:208] != '0) bbo_record_ok = 1'b0;
  endfunction

  a_bbo_format :
  assert property (@(posedge clk) disable iff (!rst_n) m_bbo_tvalid |-> bbo_record_ok(m_bbo_tdata))
  else $error("ob_top_chk a_bbo_format: m_bbo record flags or prices inconsistent");

  // BBO READ PORT
  // The answer comes exactly two cycles after the request. A book reset
  // between request and answer may drop the answer, so those slots are
  // skipped. A request before the BBO table is initialized gets undefined
  // contents, so only its timing is checked.
  logic [ReadLatency-1:0] rd_req_pipe;
  logic [ReadLatency-1:0] rd_skip_pipe;
  logic [ReadLatency-1:0] rd_init_pipe;
  logic [15:0] rd_inst_pipe[ReadLatency];

  always_ff @(posedge clk) begin
    rd_req_pipe <= {rd_req_pipe[ReadLatency-2:0], s_bbo_rd_valid};
    rd_skip_pipe <= {rd_skip_pipe[ReadLatency-2:0], !rst_n || book_rst};
    rd_init_pipe <= {rd_init_pipe[ReadLatency-2:0], pub_init_done && !book_rst};
    rd_inst_pipe[0] <= s_bbo_rd_instrument;
    for (int k = 1; k < ReadLatency; k++) rd_inst_pipe[k] <= rd_inst_pipe[k-1];
  end

  logic [ReadLatency:0] rd_primed;
  always_ff @(posedge clk) begin
    if (!rst_n) rd_primed <= '0;
    else rd_primed <= {rd_primed[ReadLatency-1:0], 1'b1};
  end

  wire rd_slot_checked = rd_primed[ReadLatency] && !(|rd_skip_pipe) && !book_rst;
  wire rd_answer_checked = rd_slot_checked && rd_req_pipe[ReadLatency-1] &&
       rd_init_pipe[ReadLatency-1];
  wire [15:0] rd_inst_asked = rd_inst_pipe[ReadLatency-1];
  wire [15:0] rd_inst_expected = (rd_inst_asked < `OB_INST) ? rd_inst_asked : 16'd0;

  a_rd_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_slot_checked |-> m_bbo_rd_valid == rd_req_pipe[ReadLatency-1])
  else
    $error(
        "ob_top_chk a_rd_timing: m_bbo_rd_valid %0b, request two cycles earlier %0b",
        m_bbo_rd_valid,
        rd_req_pipe[ReadLatency-1]
    );

  a_rd_inst :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_answer_checked |-> m_bbo_rd_data[`OB_BREC_INST] == rd_inst_expected)
  else
    $error(
        "ob_top_chk a_rd_inst: answer for instrument %0d carries instrument %0d",
        rd_inst_asked,
        m_bbo_rd_data[`OB_BREC_INST]
    );

  a_rd_format :
  assert property (@(posedge clk) disable iff (!rst_n) rd_answer_checked |-> bbo_record_ok(
      m_bbo_rd_data
  ))
  else $error("ob_top_chk a_rd_format: read-port answer flags or prices inconsistent");

  // S_CSR, MASTER OBLIGATIONS
  // verilog_format: off
  a_csr_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_csr_awvalid && !s_csr_awready |=> s_csr_awvalid && $stable(s_csr_awaddr))
  else $error("ob_top_chk a_csr_aw_hold: write address dropped or changed before awready");
  // verilog_format: on

  // verilog_format: off
  a_csr_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_csr_wvalid && !s_csr_wready |=> s_csr_wvalid && $stable({s_csr_wdata, s_csr_wstrb}))
  else $error("ob_top_chk a_csr_w_hold: write data dropped or changed before wready");
  // verilog_format: on

  // verilog_format: off
  a_csr_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_csr_arvalid && !s_csr_arready |=> s_csr_arvalid && $stable(s_csr_araddr))
  else $error("ob_top_chk a_csr_ar_hold: read address dropped or changed before arready");
  // verilog_format: on

  // S_CSR, SLAVE OBLIGATIONS
  // verilog_format: off
  a_csr_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_csr_bvalid && !s_csr_bready |=> s_csr_bvalid && $stable(s_csr_bresp))
  else $error("ob_top_chk a_csr_b_hold: write response dropped or changed before bready");
  // verilog_format: on

  // verilog_format: off
  a_csr_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_csr_rvalid && !s_csr_rready |=> s_csr_rvalid && $stable({s_csr_rdata, s_csr_rresp}))
  else $error("ob_top_chk a_csr_r_hold: read response dropped or changed before rready");
  // verilog_format: on

  a_csr_bresp_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_csr_bvalid |-> s_csr_bresp == RespOkay)
  else $error("ob_top_chk a_csr_bresp_okay: bresp %0d", s_csr_bresp);

  a_csr_rresp_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_csr_rvalid |-> s_csr_rresp == RespOkay)
  else $error("ob_top_chk a_csr_rresp_okay: rresp %0d", s_csr_rresp);

  // One response per request. A write is a request once both its address
  // and its data have been taken.
  int aw_count;
  int w_count;
  int b_count;
  int ar_count;
  int r_count;
  int b_wait;
  int r_wait;
  int write_owed;
  int read_owed;

  assign write_owed = ((aw_count < w_count) ? aw_count : w_count) - b_count;
  assign read_owed  = ar_count - r_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
      b_wait   <= 0;
      r_wait   <= 0;
    end else begin
      aw_count <= aw_count + int'(aw_take);
      w_count  <= w_count + int'(w_take);
      b_count  <= b_count + int'(b_take);
      ar_count <= ar_count + int'(ar_take);
      r_count  <= r_count + int'(r_take);
      b_wait   <= (write_owed > 0 && !s_csr_bvalid) ? b_wait + 1 : 0;
      r_wait   <= (read_owed > 0 && !s_csr_rvalid) ? r_wait + 1 : 0;
    end
  end


  a_csr_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n) s_csr_bvalid |-> write_owed > 0)
  else $error("ob_top_chk a_csr_b_owed: write response with no write outstanding");

  a_csr_r_owed :
  assert property (@(posedge clk) disable iff (!rst_n) s_csr_rvalid |-> read_owed > 0)
  else $error("ob_top_chk a_csr_r_owed: read response with no read outstanding");

  a_csr_b_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) b_wait < CsrTimeout)
  else $error("ob_top_chk a_csr_b_timeout: write not answered within %0d cycles", CsrTimeout);

  a_csr_r_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) r_wait < CsrTimeout)
  else $error("ob_top_chk a_csr_r_timeout: read not answered within %0d cycles", CsrTimeout);

  // COVERAGE OF THE RULES ABOVE
  c_depth_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_depth_tvalid && !m_depth_tready);
  c_bbo_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_bbo_tvalid && !m_bbo_tready);
  c_msg_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) msg_take ##1 msg_take);
  c_rd_answer :
  cover property (@(posedge clk) disable iff (!rst_n) rd_answer_checked);
  c_depth_take :
  cover property (@(posedge clk) disable iff (!rst_n) depth_take);
  c_bbo_take :
  cover property (@(posedge clk) disable iff (!rst_n) bbo_take);

  // MIGRATION BUDGET
  // A migration costs its instrument at most 32 issue cycles at the rated
  // input with both outputs ready (Migration). The bound is checked for a
  // migration only when no two beats were taken in consecutive cycles and
  // both outputs were ready from its start to its marked point, because
  // other inputs are not covered. ob_migr_chk checks the figure itself.
  localparam int StallLimit = 32;

  logic take_last;
  logic window_rated;
  wire  rated_now = !(msg_take && take_last) && m_depth_tready && m_bbo_tready;

  always_ff @(posedge clk) begin
    take_last <= msg_take;
    if (!rst_n || book_rst || !migr_busy || migr_done) window_rated <= 1'b1;
    else if (!rated_now) window_rated <= 1'b0;
  end

  a_stall_bound :
  assert property (@(posedge clk) disable iff (!rst_n || book_rst)
      migr_done && window_rated && rated_now |-> int'(migr_stall) <= StallLimit)
  else $error("ob_top_chk a_stall_bound: a migration at the rated input cost its instrument %0d cycles",
              migr_stall);

  c_stall_rated :
  cover property (@(posedge clk) disable iff (!rst_n || book_rst)
      migr_done && window_rated && rated_now);

endmodule

/* verilator lint_on UNUSEDSIGNAL */
