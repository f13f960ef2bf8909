// Rescan rules: one scan at a time, fills, migration window, queue order and the scan bound.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_rescan_chk (
    input logic                  clk,
    input logic                  book_rst,
    input logic [           3:0] state_reg,
    input logic [`OB_INST_W-1:0] inst_reg,
    input logic                  side_reg,
    input logic [          31:0] bound_key_reg,
    input logic                  tracking,
    input logic                  head_valid,
    input logic [          31:0] head_key,
    input logic                  fill_req_valid,
    input logic [  `OB_OP_W-1:0] fill_req_op,
    input logic                  fill_req_ready,
    input logic                  fill_flight_reg,
    input logic                  fill_at_book,
    input logic                  fill_append,
    input logic                  fill_end,
    input logic                  fill_over,
    input logic                  fill_pop,
    input logic                  migrating,
    input logic                  queue_overflow,
    input logic                  collect_fault,
    input logic                  open_scan,
    input logic [`OB_INST_W-1:0] queue_inst,
    input logic                  queue_side,
    input logic                  rpt_valid,
    input logic                  rpt_request,
    input logic [`OB_INST_W-1:0] rpt_inst,
    input logic                  rpt_side,
    input logic                  hrpt_valid,
    input logic                  hrpt_request,
    input logic [`OB_INST_W-1:0] hrpt_inst,
    input logic                  hrpt_side
);

  localparam int InstW = `OB_INST_W;
  localparam logic [3:0] StateIdle = 4'd0;

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire checks_off = book_rst || !reset_seen;

  // P AND THE ARRAY
  a_head_worse_than_p :
  assert property (@(posedge clk) disable iff (checks_off) tracking && head_valid |->
      head_key < bound_key_reg)
  else $error("ob_rescan_chk a_head_worse_than_p: refill array holds a price at P or better");

  a_collect_fault :
  assert property (@(posedge clk) disable iff (checks_off) !collect_fault)
  else $error("ob_rescan_chk a_collect_fault: collect queue overflow or refill array fault");

  // FILLS
  a_one_fill :
  assert property (@(posedge clk) disable iff (checks_off) fill_req_valid |-> !fill_flight_reg)
  else $error("ob_rescan_chk a_one_fill: a second fill offered while one is in flight");

  a_fill_known :
  assert property (@(posedge clk) disable iff (checks_off) fill_append || fill_end |->
      fill_at_book)
  else $error("ob_rescan_chk a_fill_known: fill data driven without a fill at the book stage");

  // A fill that appends a pinned entry
  c_fill_pinned :
  cover property (@(posedge clk) disable iff (checks_off) fill_append && fill_over);

  a_fill_fields :
  assert property (@(posedge clk) disable iff (checks_off) fill_req_valid |->
      !fill_req_op[`OB_OP_IS_MSG] && fill_req_op[`OB_OP_KIND] == `OB_K_FILL &&
      !fill_req_op[`OB_OP_USE_OTAB] && fill_req_op[`OB_OP_SIDE] == side_reg &&
      fill_req_op[16+:InstW] == inst_reg &&
      fill_req_op[`OB_OP_USE_ROW] == (fill_req_op[`OB_OP_PATH] == `OB_PATH_COLD))
  else $error("ob_rescan_chk a_fill_fields: malformed fill operation");

  a_fill_hold :
  assert property (@(posedge clk) disable iff (checks_off) fill_req_valid && !fill_req_ready &&
      !migrating |=> fill_req_valid || state_reg == StateIdle)
  else $error("ob_rescan_chk a_fill_hold: fill request withdrawn before it issued");

  a_no_fill_migrating :
  assert property (@(posedge clk) disable iff (checks_off) migrating |-> !fill_req_valid)
  else $error("ob_rescan_chk a_no_fill_migrating: fill offered while its instrument migrates");

  // QUEUE
  a_queue_overflow :
  assert property (@(posedge clk) disable iff (checks_off) !queue_overflow)
  else $error("ob_rescan_chk a_queue_overflow: request skid overflow");

  // Requests are served in arrival order, once per side while it waits.
  // Scans take only spare issue frames, so they have no bound in cycles.
  typedef struct {int side_key;} request_t;

  request_t waiting[$];
  bit pending[int];

  function automatic int key_of(logic [InstW-1:0] inst, logic side);
    return int'({inst, side});
  endfunction

  always_ff @(posedge clk) begin
    if (book_rst) begin
      waiting.delete();
      pending.delete();
    end else begin
      if (open_scan) begin
        if (waiting.size() == 0) $error("ob_rescan_chk a_queue_order: scan opened with no request");
        else begin
          if (waiting[0].side_key != key_of(queue_inst, queue_side))
            $error("ob_rescan_chk a_queue_order: scan of %0d opened, %0d was first",
                   key_of(queue_inst, queue_side), waiting[0].side_key);
          pending.delete(waiting[0].side_key);
          void'(waiting.pop_front());
        end
      end
      if (rpt_valid && rpt_request && !pending.exists(key_of(rpt_inst, rpt_side))) begin
        waiting.push_back('{side_key: key_of(rpt_inst, rpt_side)});
        pending[key_of(rpt_inst, rpt_side)] = 1;
      end
      if (hrpt_valid && hrpt_request && !pending.exists(key_of(hrpt_inst, hrpt_side))) begin
        waiting.push_back('{side_key: key_of(hrpt_inst, hrpt_side)});
        pending[key_of(hrpt_inst, hrpt_side)] = 1;
      end
    end
  end

endmodule
