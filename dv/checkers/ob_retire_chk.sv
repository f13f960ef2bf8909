// Retirement bound: every issued message and fill reaches its path's result bus in time.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_retire_chk (
    input logic                clk,
    input logic                book_rst,
    input logic                iss_valid,
    input logic [`OB_OP_W-1:0] iss_op,
    input logic                res_valid,
    input logic                res_none,
    input logic                hres_valid,
    input logic                hres_none
);

  // A record enters the output queues at most one cycle after its result bus
  // (an engine result is registered once in ob_pub), so a result within 39
  // cycles of issue retires the message within 40. Each path has a fixed
  // latency, so its results come in its issue order and a queue of issue
  // cycles per path matches them exactly. Replayed operations are counted
  // from the cycle they issue. A fill owes a result too, a FILL record or a
  // none in its result cycle.
  localparam int ResultLimit = 39;

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire idle = book_rst || !reset_seen;

  longint cycle;
  longint cold_issued[$];
  longint hot_issued[$];
  wire iss_fill = iss_valid && !iss_op[`OB_OP_IS_MSG] && iss_op[`OB_OP_KIND] == `OB_K_FILL;
  wire iss_owed = iss_valid && iss_op[`OB_OP_IS_MSG] || iss_fill;
  wire iss_cold = iss_owed && iss_op[`OB_OP_PATH] == `OB_PATH_COLD;
  wire iss_hot = iss_owed && iss_op[`OB_OP_PATH] != `OB_PATH_COLD;
  wire cold_result = res_valid || res_none;
  wire hot_result = hres_valid || hres_none;

  longint cold_age;
  longint hot_age;
  always_comb begin
    cold_age = (cold_issued.size() != 0) ? cycle - cold_issued[0] : 0;
    hot_age  = (hot_issued.size() != 0) ? cycle - hot_issued[0] : 0;
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (book_rst) begin
      cold_issued.delete();
      hot_issued.delete();
    end else begin
      if (cold_result && cold_issued.size() != 0) void'(cold_issued.pop_front());
      if (hot_result && hot_issued.size() != 0) void'(hot_issued.pop_front());
      if (iss_cold) cold_issued.push_back(cycle);
      if (iss_hot) hot_issued.push_back(cycle);
    end
  end

  a_cold_result_owed :
  assert property (@(posedge clk) disable iff (idle) cold_result |-> cold_issued.size() != 0)
  else $error("ob_retire_chk a_cold_result_owed: cold result with no message or fill issued");

  a_hot_result_owed :
  assert property (@(posedge clk) disable iff (idle) hot_result |-> hot_issued.size() != 0)
  else $error("ob_retire_chk a_hot_result_owed: hot result with no message or fill issued");

  a_cold_retire :
  assert property (@(posedge clk) disable iff (idle) cold_age <= ResultLimit)
  else $error("ob_retire_chk a_cold_retire: cold message or fill issued %0d cycles ago has no result",
              cold_age);

  a_hot_retire :
  assert property (@(posedge clk) disable iff (idle) hot_age <= ResultLimit)
  else $error("ob_retire_chk a_hot_retire: hot message or fill issued %0d cycles ago has no result",
              hot_age);

endmodule
