// Collect queue rules: the registered slot and change test match the queue state.
`include "ob_defs.vh"

module ob_collect_chk (
    input logic                clk,
    input logic                book_rst,
    input logic [         1:0] visit_count_reg,
    input logic                visit_head_reg,
    input logic [`OB_WAYS-1:0] head_mask,
    input logic [`OB_WAYS-1:0] slot_grant_reg,
    input logic [        31:0] slot_key_reg,
    input logic [        31:0] slot_qty_reg,
    input logic [        31:0] visit_key_reg  [0:1][0:`OB_WAYS-1],
    input logic [        31:0] visit_qty_reg  [0:1][0:`OB_WAYS-1],
    input logic                change_ready_reg,
    input logic [         5:0] change_count_reg,
    input logic [         1:0] change_stamp_reg [0:`OB_WAYS+3],
    input logic [         1:0] visit_out_reg
);

  localparam int Ways = `OB_WAYS;

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire checks_off = book_rst || !reset_seen;

  // REFERENCE PICK
  logic [Ways-1:0] first_grant;
  logic [31:0] first_key;
  logic [31:0] first_qty;

  always_comb begin
    first_grant = '0;
    first_key   = '0;
    first_qty   = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (head_mask[way]) begin
        first_grant = Ways'(1) << way;
        first_key   = visit_key_reg[visit_head_reg][way];
        first_qty   = visit_qty_reg[visit_head_reg][way];
      end
    end
  end

  wire visit_any = visit_count_reg != 2'd0;

  a_head_slots :
  assert property (@(posedge clk) disable iff (checks_off) visit_any |-> head_mask != '0)
  else $error("ob_collect_chk a_head_slots: head visit queued with no slot left");

  a_slot_pick :
  assert property (@(posedge clk) disable iff (checks_off) visit_any |->
      slot_grant_reg == first_grant && slot_key_reg == first_key && slot_qty_reg == first_qty)
  else
    $error(
        "ob_collect_chk a_slot_pick: registered slot %b key %h, first slot of the head %b key %h",
        slot_grant_reg,
        slot_key_reg,
        first_grant,
        first_key
    );

  // The registered change test is the head's test on the current state.
  a_change_ready :
  assert property (@(posedge clk) disable iff (checks_off)
      change_ready_reg == (change_count_reg != '0 && change_stamp_reg[0] == visit_out_reg))
  else $error("ob_collect_chk a_change_ready: registered change test %0d differs from the queue",
              change_ready_reg);

endmodule
