// Occupancy and stream rules of one output queue.
`include "ob_defs.vh"

module ob_outq_chk #(
    parameter int WIDTH = 256
) (
    input logic                clk,
    input logic                book_rst,
    input logic                book_hold,
    input logic                in_valid,
    input logic [   WIDTH-1:0] in_data,
    input logic                m_tvalid,
    input logic                m_tready,
    input logic [   WIDTH-1:0] m_tdata,
    input logic [`OB_OUTQ_W:0] ram_count_reg,
    input logic                inflight_reg,
    input logic [         1:0] head_count_reg,
    input logic                arrive,
    input logic                ram_read,
    input logic                ram_write,
    input logic                bypass,
    input logic                direct
);

  // Checks start once a reset has been seen, because book_rst is itself a
  // register that holds an arbitrary value before the first clock edge.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire checks_off = book_rst || !reset_seen;

  localparam int Depth = `OB_OUTQ;
  localparam int HeadEntries = 2;

  wire pop = m_tvalid && m_tready;
  wire [`OB_OUTQ_W+1:0] occupancy = ram_count_reg + inflight_reg + head_count_reg;

  // OCCUPANCY
  a_no_overflow :
  assert property (@(posedge clk) disable iff (checks_off) occupancy <= Depth)
  else $error("ob_outq_chk a_no_overflow: %0d records held in a %0d-entry queue", occupancy, Depth);

  a_push_room :
  assert property (@(posedge clk) disable iff (checks_off) in_valid && !pop |-> occupancy < Depth)
  else $error("ob_outq_chk a_push_room: record pushed into a full queue");

  a_ram_room :
  assert property (@(posedge clk) disable iff (checks_off)
      ram_write |-> ram_count_reg < Depth || ram_read)
  else $error("ob_outq_chk a_ram_room: RAM write with every entry in use");

  a_ram_read_nonempty :
  assert property (@(posedge clk) disable iff (checks_off) ram_read |-> ram_count_reg != 0)
  else $error("ob_outq_chk a_ram_read_nonempty: RAM read of an empty queue");

  a_head_room :
  assert property (@(posedge clk) disable iff (checks_off)
      arrive && !pop |-> head_count_reg < HeadEntries)
  else $error("ob_outq_chk a_head_room: record arrives at a full head");

  a_head_count :
  assert property (@(posedge clk) disable iff (checks_off) head_count_reg <= HeadEntries)
  else $error("ob_outq_chk a_head_count: head count %0d", head_count_reg);

  // Records bypass the RAM only when nothing older waits behind the head.
  a_bypass_order :
  assert property (@(posedge clk) disable iff (checks_off)
      bypass |-> ram_count_reg == 0 && !inflight_reg)
  else $error("ob_outq_chk a_bypass_order: bypass past older records");

  // STREAM
  // A record that finds the queue empty is on the output in its own cycle,
  // unless the book reset is held, which drops every record not yet taken.
  a_direct :
  assert property (@(posedge clk) disable iff (checks_off)
      in_valid && occupancy == 0 && !book_hold |-> direct && m_tvalid && m_tdata == in_data)
  else $error("ob_outq_chk a_direct: record on an empty queue not presented in its own cycle");

  a_direct_only_empty :
  assert property (@(posedge clk) disable iff (checks_off) direct |-> occupancy == 0)
  else $error("ob_outq_chk a_direct_only_empty: pass-through past %0d held records", occupancy);

  a_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      m_tvalid && !m_tready |=>
      book_hold || (m_tvalid && $stable(m_tdata)))
  else $error("ob_outq_chk a_hold: record dropped or changed before the handshake");

  a_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(m_tvalid))
  else $error("ob_outq_chk a_valid_known: tvalid is X");

  c_full :
  cover property (@(posedge clk) disable iff (checks_off) occupancy == Depth);
  c_ram_path :
  cover property (@(posedge clk) disable iff (checks_off) ram_read && pop);
  c_direct_taken :
  cover property (@(posedge clk) disable iff (checks_off) direct && m_tready);
  c_direct_held :
  cover property (@(posedge clk) disable iff (checks_off) direct && !m_tready);
  c_stall :
  cover property (@(posedge clk) disable iff (checks_off) m_tvalid && !m_tready);
  p_full_backpressure :
  cover property (@(posedge clk) disable iff (checks_off) occupancy == Depth && m_tvalid && !m_tready);

endmodule

bind ob_outq ob_outq_chk #(.WIDTH(WIDTH)) u_outq_chk (.*);
