// Refill array against the live orders of the scanned side, from the bench's table.
`include "ob_defs.vh"

module ob_scan_sum_chk (
    input logic clk,
    input logic book_rst,
    input logic [3:0] state_reg,
    input logic collect_idle,
    input logic fill_pop,
    input logic quiet,  // no message of the scanned instrument at T3
    input logic [`OB_LEVELS-1:0] valid_reg,
    input logic [31:0] key_reg[`OB_LEVELS],
    input logic [`OB_BQTY_W-1:0] qty_reg[`OB_LEVELS],
    input logic expect_valid[`OB_LEVELS],
    input logic [31:0] expect_key[`OB_LEVELS],
    input longint expect_qty[`OB_LEVELS],
    input logic expect_over
);

  localparam int N = `OB_LEVELS;
  localparam logic [3:0] StateDrain = 4'd6;
  localparam logic [3:0] StateFill = 4'd7;

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire checks_off = book_rst || !reset_seen;

  // The lap end, every fill that appends, and the fill phase with nothing
  // left in the collect queue
  wire settled = (state_reg == StateDrain && collect_idle) || fill_pop ||
      (state_reg == StateFill && collect_idle);

  logic exact;

  always_comb begin
    exact = !expect_over;
    for (int k = 0; k < N; k++) begin
      if (valid_reg[k] != expect_valid[k]) exact = 1'b0;
      if (valid_reg[k] && (key_reg[k] != expect_key[k] || longint'(qty_reg[k]) != expect_qty[k]))
        exact = 1'b0;
    end
  end

  // Twin of p_rescan_exact_a and p_rescan_exact_b of the rescan proof, over
  // every price at once
  a_scan_exact :
  assert property (@(posedge clk) disable iff (checks_off) settled && quiet |-> exact)
  else
    $error("ob_scan_sum_chk a_scan_exact: refill array differs from the beyond orders of the side");

  // Twin of the cover of the proof: a settled array that holds a level
  c_scan_settled :
  cover property (@(posedge clk) disable iff (checks_off) settled && quiet && valid_reg[0]);

endmodule
