// Directory rules: port use, command bounds and the pending and hot counts.
`include "ob_defs.vh"

module ob_idir_chk (
    input logic                clk,
    input logic                book_rst,
    input logic                dir_rd_valid,
    input logic                epoch_flip,
    input logic                st_upd_valid,
    input logic                gap_valid,
    input logic                init_done_reg,
    input logic                rd_a,
    input logic                rd_b,
    input logic                ram_a_we,
    input logic                ram_b_we,
    input logic                commit_write,
    input logic                cmd_read_go,
    input logic                shadow_copy,
    input logic                cmd_copy,
    input logic                flip,
    input logic [         2:0] state_reg,
    input logic [`OB_INST-1:0] pending_reg,
    input logic [`OB_INST-1:0] hot_reg,
    input logic [`OB_INST_W:0] pending_count_reg,
    input logic [`OB_INST_W:0] hot_count_reg,
    input logic                dir_busy
);

  // Checks start once a reset has been seen, because book_rst is itself a
  // register that holds an arbitrary value before the first clock edge.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire checks_off = book_rst || !reset_seen;

  localparam int CommandLimit = 100;  // cycles from a command to BUSY low
  localparam logic [2:0] StateIdle = 3'd0;

  // INGRESS SIDE
  a_flip_alone :
  assert property (@(posedge clk) disable iff (checks_off) !(epoch_flip && dir_rd_valid))
  else $error("ob_idir_chk a_flip_alone: EPOCH flip in the cycle of a directory read");

  a_read_after_init :
  assert property (@(posedge clk) disable iff (checks_off)
      (dir_rd_valid || st_upd_valid || gap_valid || epoch_flip) |-> init_done_reg)
  else $error("ob_idir_chk a_read_after_init: directory used during the init walk");

  // RAM PORTS
  a_port_a :
  assert property (@(posedge clk) disable iff (checks_off)
      rd_a |-> !ram_a_we && !(cmd_read_go && !cmd_copy))
  else $error("ob_idir_chk a_port_a: copy A read by C0 and by a command in one cycle");

  a_port_b :
  assert property (@(posedge clk) disable iff (checks_off)
      rd_b |-> !ram_b_we && !(cmd_read_go && cmd_copy))
  else $error("ob_idir_chk a_port_b: copy B read by C0 and by a command in one cycle");

  a_write_shadow :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_write |-> (shadow_copy ? ram_b_we && !ram_a_we : ram_a_we && !ram_b_we))
  else $error("ob_idir_chk a_write_shadow: commit write not on the shadow copy alone");

  a_flip_no_write :
  assert property (@(posedge clk) disable iff (checks_off) !(flip && commit_write))
  else $error("ob_idir_chk a_flip_no_write: flip in the cycle of a commit write");

  // COUNTS
  a_pending_count :
  assert property (@(posedge clk) disable iff (checks_off) pending_count_reg == $countones(
      pending_reg
  ))
  else
    $error(
        "ob_idir_chk a_pending_count: count %0d, %0d bits set",
        pending_count_reg,
        $countones(
            pending_reg
        )
    );

  a_hot_count :
  assert property (@(posedge clk) disable iff (checks_off) hot_count_reg == $countones(
      hot_reg
  ) && hot_count_reg <= `OB_ENGINES)
  else
    $error("ob_idir_chk a_hot_count: count %0d, %0d bits set", hot_count_reg, $countones(hot_reg));

  // COMMAND BOUND
  int busy_cycles;
  always_ff @(posedge clk) begin
    if (book_rst || !init_done_reg || state_reg == StateIdle) busy_cycles <= 0;
    else busy_cycles <= busy_cycles + 1;
  end

  a_command_bound :
  assert property (@(posedge clk) disable iff (checks_off) busy_cycles < CommandLimit)
  else $error("ob_idir_chk a_command_bound: command busy for %0d cycles", busy_cycles);

  a_busy_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(dir_busy))
  else $error("ob_idir_chk a_busy_known: BUSY is X");

  c_commit_deferred :
  cover property (@(posedge clk) disable iff (checks_off) state_reg == 3'd2 && !commit_write);

endmodule

bind ob_idir ob_idir_chk u_idir_chk (.*);
