// Publisher rules: output streams, record intake, credits and the BBO read port.
`include "ob_defs.vh"

module ob_pub_chk (
    input logic                  clk,
    input logic                  book_rst,
    input logic                  res_valid,
    input logic                  res_bbo_valid,
    input logic [`OB_BREC_W-1:0] res_bbo,
    input logic                  m_depth_tvalid,
    input logic                  m_depth_tready,
    input logic [`OB_DREC_W-1:0] m_depth_tdata,
    input logic                  m_depth_tlast,
    input logic                  m_bbo_tvalid,
    input logic                  m_bbo_tready,
    input logic [`OB_BREC_W-1:0] m_bbo_tdata,
    input logic                  m_bbo_tlast,
    input logic                  s_bbo_rd_valid,
    input logic                  m_bbo_rd_valid,
    input logic                  credit_depth_ret,
    input logic [           1:0] credit_bbo_ret,
    input logic                  init_done
);

  // Checks start once a reset has been seen, because book_rst is itself a
  // register that holds an arbitrary value before the first clock edge.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire checks_off = book_rst || !reset_seen;

  localparam int CreditsEach = `OB_OUTQ;

  // INTAKE
  a_bbo_with_record :
  assert property (@(posedge clk) disable iff (checks_off) res_bbo_valid |-> res_valid)
  else $error("ob_pub_chk a_bbo_with_record: m_bbo record without its m_depth record");

  a_record_after_init :
  assert property (@(posedge clk) disable iff (checks_off) res_valid |-> init_done)
  else $error("ob_pub_chk a_record_after_init: record before the BBO table is initialized");

  a_bbo_instrument :
  assert property (@(posedge clk) disable iff (checks_off)
      res_valid && res_bbo_valid |-> res_bbo[`OB_BREC_INST] < `OB_INST)
  else $error("ob_pub_chk a_bbo_instrument: record for instrument %0d", res_bbo[`OB_BREC_INST]);

  // OUTPUT STREAMS
  a_depth_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      m_depth_tvalid && !m_depth_tready |=> m_depth_tvalid && $stable(
      m_depth_tdata
  ))
  else $error("ob_pub_chk a_depth_hold: m_depth record dropped or changed before the handshake");

  a_bbo_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      m_bbo_tvalid && !m_bbo_tready |=> m_bbo_tvalid && $stable(
      m_bbo_tdata
  ))
  else $error("ob_pub_chk a_bbo_hold: m_bbo record dropped or changed before the handshake");

  a_last :
  assert property (@(posedge clk) m_depth_tlast && m_bbo_tlast)
  else $error("ob_pub_chk a_last: tlast low");

  a_quiet_in_reset :
  assert property (@(posedge clk) book_rst |=> !m_depth_tvalid && !m_bbo_tvalid)
  else $error("ob_pub_chk a_quiet_in_reset: record presented during book reset");

  // CREDITS
  // Each message returns exactly one BBO credit, so the returns of a cycle
  // never exceed one take and one message without a record.
  a_bbo_credit_range :
  assert property (@(posedge clk) disable iff (checks_off) credit_bbo_ret <= 2)
  else $error("ob_pub_chk a_bbo_credit_range: %0d BBO credits in one cycle", credit_bbo_ret);

  a_depth_credit :
  assert property (@(posedge clk) disable iff (checks_off) credit_depth_ret |-> $past(
      m_depth_tvalid && m_depth_tready
  ))
  else $error("ob_pub_chk a_depth_credit: depth credit without a take");

  int outstanding_depth;
  int outstanding_bbo;
  always_ff @(posedge clk) begin
    if (book_rst) begin
      outstanding_depth <= 0;
      outstanding_bbo   <= 0;
    end else begin
      outstanding_depth <= outstanding_depth + int'(res_valid) - int'(credit_depth_ret);
      outstanding_bbo   <= outstanding_bbo + int'(res_valid) - int'(credit_bbo_ret);
    end
  end

  a_credit_balance :
  assert property (@(posedge clk) disable iff (checks_off)
      outstanding_depth >= 0 && outstanding_depth <= CreditsEach + 1 &&
      outstanding_bbo >= 0 && outstanding_bbo <= CreditsEach + 1)
  else
    $error(
        "ob_pub_chk a_credit_balance: %0d depth and %0d BBO credits held",
        outstanding_depth,
        outstanding_bbo
    );

  // READ PORT
  logic [1:0] rd_pipe;
  logic [1:0] rd_primed;
  always_ff @(posedge clk) begin
    rd_pipe <= {rd_pipe[0], s_bbo_rd_valid};
    if (book_rst) rd_primed <= 2'b00;
    else rd_primed <= {rd_primed[0], 1'b1};
  end

  a_rd_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      rd_primed[1] |-> m_bbo_rd_valid == rd_pipe[1])
  else $error("ob_pub_chk a_rd_latency: answer not two cycles after its request");

endmodule

bind ob_pub ob_pub_chk u_pub_chk (.*);
