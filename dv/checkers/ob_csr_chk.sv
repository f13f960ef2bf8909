// Register slave rules: AXI4-Lite responses, command pulses and the interrupt.
`include "ob_defs.vh"

module ob_csr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_csr_awvalid,
    input logic        s_csr_awready,
    input logic        s_csr_wvalid,
    input logic        s_csr_wready,
    input logic        s_csr_bvalid,
    input logic        s_csr_bready,
    input logic [ 1:0] s_csr_bresp,
    input logic        s_csr_arvalid,
    input logic        s_csr_arready,
    input logic        s_csr_rvalid,
    input logic        s_csr_rready,
    input logic [31:0] s_csr_rdata,
    input logic [ 1:0] s_csr_rresp,
    input logic        irq,
    input logic        cmd_commit,
    input logic        cmd_apply,
    input logic        cmd_read,
    input logic        fault_held_reg,
    input logic        irq_enable_reg,
    input logic        aw_held_reg,
    input logic        w_held_reg,
    input logic        clear_stats,
    input logic        irq_clear,
    input logic        fault_valid,
    input logic [15:0] fault_inst,
    input logic        hfault_valid,
    input logic [15:0] hfault_inst,
    input logic [15:0] fault_inst_reg,
    input logic        fifo_mark_write,
    input logic [ 9:0] fifo_level_reg,
    input logic [ 9:0] fifo_high_reg,
    input logic        write_fire,
    input logic        bvalid_reg,
    input logic        rvalid_reg,
    input logic [`OB_CAUSES-1:0] fault_cause,
    input logic [`OB_CAUSES-1:0] hfault_cause,
    input logic [`OB_CAUSES-1:0] fault_cause_reg,
    input logic        clear_fault,
    input logic [31:0] fault_events,
    input logic [31:0] fault_count_reg,
    input logic        acc_low_read,
    input logic [ 3:0] acc_slot,
    input logic [10*48-1:0] acc_count_reg,
    input logic [15:0] count_high_reg,
    input logic [`OB_ORDER_W-1:0] order_count_reg,
    input logic [11:0] stale_count_reg,
    input logic        book_reset_reg,
    input logic [`OB_REASONS*32-1:0] rej_count_reg,
    input logic [16*32-1:0] gap_count_reg,
    input logic [31:0] migr_count_reg,
    input logic [31:0] rescan_count_shown,
    input logic [31:0] rescan_abort_shown
);

  wire aw_take = s_csr_awvalid && s_csr_awready;
  wire w_take = s_csr_wvalid && s_csr_wready;
  wire ar_take = s_csr_arvalid && s_csr_arready;

  // RESPONSES
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_csr_bvalid && !s_csr_bready |=> s_csr_bvalid && $stable(
      s_csr_bresp
  ))
  else $error("ob_csr_chk a_b_hold: write response dropped before bready");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_csr_rvalid && !s_csr_rready |=> s_csr_rvalid && $stable(
      s_csr_rdata
  ) && $stable(
      s_csr_rresp
  ))
  else $error("ob_csr_chk a_r_hold: read response dropped or changed before rready");

  a_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!s_csr_bvalid || s_csr_bresp == 2'b00) && (!s_csr_rvalid || s_csr_rresp == 2'b00))
  else $error("ob_csr_chk a_okay: response other than OKAY");

  // One write and one read outstanding
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(aw_take && aw_held_reg) && !(w_take && w_held_reg) &&
      !(s_csr_bvalid && (aw_take || w_take)))
  else $error("ob_csr_chk a_one_write: second write taken while one is outstanding");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(ar_take && s_csr_rvalid))
  else $error("ob_csr_chk a_one_read: second read taken while one is outstanding");

  // A response follows its request
  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      s_csr_bvalid
  ) |-> $past(
      write_fire
  ))
  else $error("ob_csr_chk a_b_after_write: write response without both halves of a write");

  a_write_answer :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |=> s_csr_bvalid)
  else $error("ob_csr_chk a_write_answer: write not answered in the next cycle");

  a_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      s_csr_rvalid
  ) |-> $past(
      ar_take
  ))
  else $error("ob_csr_chk a_r_after_read: read response without a read");

  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_csr_awready == (!aw_held_reg && !bvalid_reg)) &&
      (s_csr_wready == (!w_held_reg && !bvalid_reg)) && (s_csr_arready == !rvalid_reg))
  else $error("ob_csr_chk a_ready_idle: a ready is high while its channel is owed a response");

  a_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |=> s_csr_rvalid)
  else $error("ob_csr_chk a_read_answer: read not answered in the next cycle");

  // COMMANDS AND INTERRUPT
  a_cmd_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({cmd_commit, cmd_apply, cmd_read}))
  else $error("ob_csr_chk a_cmd_onehot: two directory commands in one cycle");

  a_cmd_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_commit || cmd_apply || cmd_read) |=> !(cmd_commit || cmd_apply || cmd_read))
  else $error("ob_csr_chk a_cmd_pulse: directory command longer than one cycle");

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == (fault_held_reg && irq_enable_reg))
  else $error("ob_csr_chk a_irq: irq differs from IRQ_STATUS & IRQ_ENABLE");

  // FAULT CAPTURE
  // The first fault after a clear is held, and the cold one when both
  // paths fault in one cycle.
  wire [15:0] fault_first = fault_valid ? fault_inst : hfault_inst;
  wire [`OB_CAUSES-1:0] cause_first = fault_valid ? fault_cause : hfault_cause;

  a_fault_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear_stats && (fault_valid || hfault_valid) && (!fault_held_reg || irq_clear) |=>
      fault_held_reg && fault_inst_reg == $past(
      fault_first
  ) && fault_cause_reg == $past(
      cause_first
  ))
  else $error("ob_csr_chk a_fault_capture: fault not captured, or wrong instrument or cause");

  a_fault_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!fault_valid || fault_cause != '0) && (!hfault_valid || hfault_cause != '0))
  else $error("ob_csr_chk a_fault_has_cause: integrity fault without a cause");

  a_w1c :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_clear && !fault_valid && !hfault_valid |=> !fault_held_reg && fault_cause_reg == '0)
  else $error("ob_csr_chk a_w1c: IRQ_STATUS write of 1 did not clear the status and FAULT");

  a_status_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fault_held_reg && !fault_valid && !hfault_valid && !clear_stats |=> !fault_held_reg)
  else $error("ob_csr_chk a_status_sticky: status set without a fault");

  // COUNTERS
  a_fault_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear_stats |=> fault_count_reg == ($past(
      clear_fault
  ) ? 32'd0 : $past(
      fault_count_reg
  )) + $past(
      fault_events
  ))
  else $error("ob_csr_chk a_fault_count: FAULT_COUNT moved by other than its faults");

  wire [15:0] acc_high_sel = acc_count_reg[acc_slot*48+32+:16];

  a_count_high :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_low_read && !clear_stats |=> count_high_reg == $past(
      acc_high_sel
  ))
  else $error("ob_csr_chk a_count_high: COUNT_HIGH is not the high word of the counter read");

  a_order_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_count_reg <= `OB_BUCKETS * `OB_WAYS + `OB_CAM)
  else $error("ob_csr_chk a_order_limit: ORDER_COUNT above the ways and CAM entries");

  a_stale_limit :
  assert property (@(posedge clk) disable iff (!rst_n) stale_count_reg <= `OB_INST)
  else $error("ob_csr_chk a_stale_limit: STALE_COUNT above the instruments");

  a_fault_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_held_reg && !irq_clear && !clear_stats |=> fault_held_reg && $stable(
      fault_inst_reg
  ))
  else $error("ob_csr_chk a_fault_kept: held fault changed before a clear");

  // No event is counted from the first cycle in which CONTROL reads
  // BOOK_RESET as 1, and the counters read 0 from the next.
  a_hold_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      book_reset_reg |=> rej_count_reg == '0 && acc_count_reg == '0 && gap_count_reg == '0 &&
      fault_count_reg == '0 && migr_count_reg == '0 && rescan_count_shown == '0 &&
      rescan_abort_shown == '0 && count_high_reg == '0 && !fault_held_reg)
  else $error("ob_csr_chk a_hold_counts: a counter moved while BOOK_RESET is held");

  // FIFO HIGH MARK
  a_fifo_high :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_mark_write |=> fifo_high_reg >= $past(
      fifo_high_reg
  ) && fifo_high_reg >= $past(
      fifo_level_reg
  ))
  else $error("ob_csr_chk a_fifo_high: FIFO high mark below a level it has seen");

  a_fifo_mark :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_mark_write |=> fifo_high_reg == $past(
      fifo_level_reg
  ))
  else $error("ob_csr_chk a_fifo_mark: FIFO_LEVEL write did not set the high mark to the level");

endmodule

bind ob_csr ob_csr_chk u_csr_chk (.*);
