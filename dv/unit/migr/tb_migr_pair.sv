`include "ob_defs.vh"

// Two blocks take the same messages. Block 0 moves its instruments between
// the cold path and the engines at every marker, block 1 keeps them cold.
// The path changes latency only, so the records of each instrument must be
// the same on both, record by record.
module tb_migr_pair;

  localparam int Insts = `OB_INST;
  localparam int Blocks = 2;
  localparam int LiveMax = 3;  // live orders per instrument, far below a full bucket

  // CLOCK AND WATCHDOG
  logic clk = 1'b0;
  always #1 clk = !clk;

  longint unsigned cycles = 0;
  longint unsigned watchdog_limit = 3_000_000;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog_limit) begin
      $display("FAIL tb_migr_pair: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  int errors = 0;
  function automatic void fail(string text);
    errors++;
    $display("ERROR tb_migr_pair cycle %0d: %s", cycles, text);
    if (errors > 20) begin
      $display("FAIL tb_migr_pair: too many errors");
      $fatal(1);
    end
  endfunction

  // BLOCKS
  logic                  rst_n = 1'b0;
  logic                  msg_valid     [Blocks];
  wire                   msg_ready     [Blocks];
  logic [ `OB_MSG_W-1:0] msg_data      [Blocks];
  wire                   depth_valid   [Blocks];
  logic                  depth_ready   [Blocks];
  wire  [`OB_DREC_W-1:0] depth_data    [Blocks];
  wire                   bbo_valid     [Blocks];
  logic                  bbo_ready     [Blocks];
  wire  [`OB_BREC_W-1:0] bbo_data      [Blocks];
  logic                  csr_awvalid   [Blocks];
  wire                   csr_awready   [Blocks];
  logic [          11:0] csr_awaddr    [Blocks];
  logic                  csr_wvalid    [Blocks];
  wire                   csr_wready    [Blocks];
  logic [          31:0] csr_wdata     [Blocks];
  wire                   csr_bvalid    [Blocks];
  logic                  csr_arvalid   [Blocks];
  wire                   csr_arready   [Blocks];
  logic [          11:0] csr_araddr    [Blocks];
  wire                   csr_rvalid    [Blocks];
  wire  [          31:0] csr_rdata     [Blocks];

  for (genvar b = 0; b < Blocks; b++) begin : g_block
    /* verilator lint_off PINCONNECTEMPTY */
    ob_top u_dut (
        .clk                (clk),
        .rst_n              (rst_n),
        .s_msg_tvalid       (msg_valid[b]),
        .s_msg_tready       (msg_ready[b]),
        .s_msg_tdata        (msg_data[b]),
        .s_msg_tlast        (1'b1),
        .m_depth_tvalid     (depth_valid[b]),
        .m_depth_tready     (depth_ready[b]),
        .m_depth_tdata      (depth_data[b]),
        .m_depth_tlast      (),
        .m_bbo_tvalid       (bbo_valid[b]),
        .m_bbo_tready       (bbo_ready[b]),
        .m_bbo_tdata        (bbo_data[b]),
        .m_bbo_tlast        (),
        .s_bbo_rd_valid     (1'b0),
        .s_bbo_rd_instrument(16'd0),
        .m_bbo_rd_valid     (),
        .m_bbo_rd_data      (),
        .s_csr_awvalid      (csr_awvalid[b]),
        .s_csr_awready      (csr_awready[b]),
        .s_csr_awaddr       (csr_awaddr[b]),
        .s_csr_wvalid       (csr_wvalid[b]),
        .s_csr_wready       (csr_wready[b]),
        .s_csr_wdata        (csr_wdata[b]),
        .s_csr_wstrb        (4'hF),
        .s_csr_bvalid       (csr_bvalid[b]),
        .s_csr_bready       (1'b1),
        .s_csr_bresp        (),
        .s_csr_arvalid      (csr_arvalid[b]),
        .s_csr_arready      (csr_arready[b]),
        .s_csr_araddr       (csr_araddr[b]),
        .s_csr_rvalid       (csr_rvalid[b]),
        .s_csr_rready       (1'b1),
        .s_csr_rdata        (csr_rdata[b]),
        .s_csr_rresp        (),
        .irq                ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // REGISTER ACCESS
  task automatic csr_write(int b, bit [11:0] addr, bit [31:0] data);
    @(negedge clk);
    csr_awvalid[b] = 1'b1;
    csr_awaddr[b]  = addr;
    csr_wvalid[b]  = 1'b1;
    csr_wdata[b]   = data;
    do @(posedge clk); while (!(csr_awready[b] && csr_wready[b]));
    @(negedge clk);
    csr_awvalid[b] = 1'b0;
    csr_wvalid[b]  = 1'b0;
    while (!csr_bvalid[b]) @(posedge clk);
  endtask

  task automatic csr_read(int b, bit [11:0] addr, output bit [31:0] data);
    @(negedge clk);
    csr_arvalid[b] = 1'b1;
    csr_araddr[b]  = addr;
    do @(posedge clk); while (!csr_arready[b]);
    @(negedge clk);
    csr_arvalid[b] = 1'b0;
    while (!csr_rvalid[b]) @(posedge clk);
    data = csr_rdata[b];
  endtask

  task automatic wait_dir(int b);
    bit [31:0] value;
    do csr_read(b, `OB_A_DIR_STATUS, value); while (value[0]);
  endtask

  task automatic commit(int b, int inst, bit enable, bit hot);
    bit [31:0] value;
    csr_write(b, `OB_A_DIR_INDEX, 32'(inst));
    csr_write(b, `OB_A_DIR_CTRL, {30'd0, hot, enable});
    csr_write(b, `OB_A_DIR_BAND_LO, 32'd0);
    csr_write(b, `OB_A_DIR_BAND_HI, 32'hFFFF_FFFF);
    csr_write(b, `OB_A_DIR_TICK, 32'd1);
    csr_write(b, `OB_A_DIR_CMD, 32'd1);
    wait_dir(b);
    csr_read(b, `OB_A_DIR_STATUS, value);
    if (value[7:4] != 4'd0)
      fail($sformatf("block %0d commit of %0d refused with ERROR %0d", b, inst, value[7:4]));
  endtask

  // MESSAGE DRIVERS
  // One beat every two cycles at most, the rated input.
  logic [`OB_MSG_W-1:0] beats[Blocks][$];
  bit gap[Blocks];

  always @(posedge clk) begin
    for (int b = 0; b < Blocks; b++) begin
      if (msg_valid[b] && msg_ready[b]) begin
        void'(beats[b].pop_front());
        msg_valid[b] <= 1'b0;
        gap[b] = 1'b1;
      end else if (!msg_valid[b] && !gap[b] && beats[b].size() != 0) begin
        msg_valid[b] <= 1'b1;
        msg_data[b]  <= beats[b][0];
      end else begin
        gap[b] = 1'b0;
      end
    end
  end

  int seq = 1;
  function automatic void send(bit [3:0] typ, int inst, bit side, bit [63:0] id, bit [31:0] price,
                               bit [31:0] qty, bit [15:0] epoch = 16'd0);
    logic [`OB_MSG_W-1:0] d = '0;
    d[`OB_MSG_TYPE] = typ;
    d[`OB_MSG_CHAN] = 4'd0;
    d[`OB_MSG_SEQ] = 32'(seq);
    d[`OB_MSG_INST] = 16'(inst);
    d[`OB_MSG_SIDE] = side;
    d[`OB_MSG_ID] = id;
    d[`OB_MSG_PRICE] = price;
    d[`OB_MSG_QTY] = qty;
    d[`OB_MSG_EPOCH] = epoch;
    seq++;
    for (int b = 0; b < Blocks; b++) beats[b].push_back(d);
  endfunction

  // RECORD COMPARE
  logic [`OB_DREC_W-1:0] depth_seen[Blocks][Insts+1][$];
  logic [`OB_BREC_W-1:0] bbo_seen[Blocks][Insts+1][$];
  int depth_matched = 0;
  int bbo_matched = 0;
  int disabled_seen = 0;  // DISABLED rejects of the migrating block
  int bp_pct = 10;

  function automatic int slot_of(int inst);
    return (inst < Insts) ? inst : Insts;
  endfunction

  always @(posedge clk) begin
    for (int b = 0; b < Blocks; b++) begin
      // An EPOCH belongs to no instrument, so its records keep a slot of their own.
      if (b == 0 && depth_valid[b] && depth_ready[b] &&
          depth_data[b][`OB_DREC_KIND] == `OB_KIND_REJECT &&
          depth_data[b][`OB_DREC_REASON] == `OB_R_DISABLED)
        disabled_seen++;
      if (depth_valid[b] && depth_ready[b])
        depth_seen[b][(depth_data[b][`OB_DREC_TYPE] == `OB_T_EPOCH) ? Insts :
                      slot_of(int'(depth_data[b][`OB_DREC_INST]))].push_back(depth_data[b]);
      if (bbo_valid[b] && bbo_ready[b])
        bbo_seen[b][slot_of(int'(bbo_data[b][`OB_BREC_INST]))].push_back(bbo_data[b]);
    end
    for (int i = 0; i <= Insts; i++) begin
      while (depth_seen[0][i].size() != 0 && depth_seen[1][i].size() != 0) begin
        if (depth_seen[0][i][0] !== depth_seen[1][i][0])
          fail($sformatf("instrument %0d m_depth record %0d differs:\n  %h\n  %h", i,
                         depth_matched, depth_seen[0][i][0], depth_seen[1][i][0]));
        void'(depth_seen[0][i].pop_front());
        void'(depth_seen[1][i].pop_front());
        depth_matched++;
      end
      while (bbo_seen[0][i].size() != 0 && bbo_seen[1][i].size() != 0) begin
        if (bbo_seen[0][i][0] !== bbo_seen[1][i][0])
          fail($sformatf("instrument %0d m_bbo record differs:\n  %h\n  %h", i, bbo_seen[0][i][0],
                         bbo_seen[1][i][0]));
        void'(bbo_seen[0][i].pop_front());
        void'(bbo_seen[1][i].pop_front());
        bbo_matched++;
      end
    end
  end

  always @(negedge clk) begin
    for (int b = 0; b < Blocks; b++) begin
      depth_ready[b] = ($urandom() % 100) >= bp_pct;
      bbo_ready[b]   = ($urandom() % 100) >= bp_pct;
    end
  end

  // STIMULUS
  typedef struct {
    bit [63:0] id;
    bit side;
    bit [31:0] price;
    bit [31:0] qty;
  } order_t;
  order_t live[Insts][$];
  bit [63:0] next_id = 64'd1;
  int enable_pct = 8;  // chance that a marker flips an instrument's enable
  bit hot_now[Insts];
  bit enable_now[Insts];

  function automatic void random_message();
    int inst = $urandom() % Insts;
    int pick = $urandom() % 100;
    bit [31:0] price = 32'(100 + $urandom() % 6);
    if (live[inst].size() == 0 || (pick < 35 && live[inst].size() < LiveMax)) begin
      order_t o;
      o.id = next_id++;
      o.side = $urandom() % 2;
      o.price = price;
      o.qty = 32'(1 + $urandom() % 9);
      send(`OB_T_ADD, inst, o.side, o.id, o.price, o.qty);
      if (enable_now[inst]) live[inst].push_back(o);
    end else if (pick < 92) begin
      int k = $urandom() % live[inst].size();
      order_t o = live[inst][k];
      case ($urandom() % 4)
        0: begin
          send(`OB_T_DELETE, inst, 0, o.id, 0, 0);
          if (enable_now[inst]) live[inst].delete(k);
        end
        1: begin
          send(`OB_T_EXECUTE, inst, 0, o.id, 0, 32'd1);
          if (enable_now[inst]) begin
            if (o.qty <= 1) live[inst].delete(k);
            else live[inst][k].qty = o.qty - 1;
          end
        end
        2: begin
          send(`OB_T_MODIFY, inst, 0, o.id, price, 32'(1 + $urandom() % 9));
          if (enable_now[inst]) live[inst][k].price = price;
        end
        default: send(`OB_T_CANCEL, inst, 0, o.id, 0, 32'd1);
      endcase
    end else if (pick < 96) begin
      send(`OB_T_CLEAR, inst, 0, 0, 0, 0);
      if (enable_now[inst]) live[inst].delete();
    end else begin
      send(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
      send(`OB_T_SNAP_LEVEL, inst, 1, next_id++, price, 32'd3);
      send(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
      if (enable_now[inst]) live[inst].delete();
    end
  endfunction

  task automatic wait_drained(int limit);
    int waited = 0;
    while ((beats[0].size() != 0 || beats[1].size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // A commit that meets a marker at the directory may take effect at that
  // marker or the next, and the two blocks reach a marker at different times.
  // The edits of a round therefore wait until both blocks have taken the
  // previous marker, so that they become active at the same one on both.
  task automatic wait_marker(int epoch);
    bit [31:0] value;
    for (int b = 0; b < Blocks; b++) begin
      do csr_read(b, `OB_A_EPOCH, value); while (value[15:0] != 16'(epoch));
    end
  endtask

  initial begin
    int seed = 1;
    int rounds = 300;
    bit [31:0] value;
    int markers = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("enable_pct=%d", enable_pct));
    void'($value$plusargs("rounds=%d", rounds));
    void'($urandom(seed));
    for (int b = 0; b < Blocks; b++) begin
      msg_valid[b] = 1'b0;
      msg_data[b] = '0;
      csr_awvalid[b] = 1'b0;
      csr_wvalid[b] = 1'b0;
      csr_arvalid[b] = 1'b0;
      csr_awaddr[b] = '0;
      csr_wdata[b] = '0;
      csr_araddr[b] = '0;
      gap[b] = 1'b0;
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    for (int b = 0; b < Blocks; b++) begin
      do csr_read(b, `OB_A_STATUS, value); while (!value[0]);
    end

    // Initial load with intake off, block 0 binding by APPLY
    for (int i = 0; i < Insts; i++) begin
      hot_now[i] = $urandom() % 2;
      enable_now[i] = 1'b1;
      commit(0, i, 1'b1, hot_now[i]);
      commit(1, i, 1'b1, 1'b0);
    end
    for (int b = 0; b < Blocks; b++) begin
      csr_write(b, `OB_A_DIR_CMD, 32'd2);
      wait_dir(b);
      csr_write(b, `OB_A_CONTROL, 32'd1);
    end

    for (int round = 0; round < rounds; round++) begin
      bp_pct = (round % 4 == 3) ? 40 : 5;
      repeat ($urandom_range(4, 30)) random_message();

      // Directory edits on both blocks while the messages flow, then the
      // marker that makes them active
      wait_marker(round);
      for (int i = 0; i < Insts; i++) begin
        bit new_hot;
        bit new_enable;
        new_hot = ($urandom() % 2) ? !hot_now[i] : hot_now[i];
        new_enable = (enable_pct != 0 && $urandom() % 100 < enable_pct) ? !enable_now[i] : enable_now[i];
        if (new_hot != hot_now[i] || new_enable != enable_now[i]) begin
          commit(0, i, new_enable, new_hot);
          commit(1, i, new_enable, 1'b0);
          hot_now[i] = new_hot;
          if (new_enable != enable_now[i]) begin
            // The book of a disabled instrument stays, and its messages are
            // rejected until it is enabled again.
            enable_now[i] = new_enable;
          end
        end
      end
      send(`OB_T_EPOCH, 0, 0, 0, 0, 0, 16'(round + 1));
      markers++;
      repeat ($urandom_range(0, 12)) random_message();
      if (round % 16 == 15) wait_drained(100000);
    end
    wait_drained(100000);
    repeat (2000) @(posedge clk);

    for (int i = 0; i <= Insts; i++) begin
      if (depth_seen[0][i].size() != 0 || depth_seen[1][i].size() != 0)
        fail($sformatf("instrument %0d: %0d and %0d m_depth records left unmatched", i,
                       depth_seen[0][i].size(), depth_seen[1][i].size()));
      if (bbo_seen[0][i].size() != 0 || bbo_seen[1][i].size() != 0)
        fail($sformatf("instrument %0d: %0d and %0d m_bbo records left unmatched", i,
                       bbo_seen[0][i].size(), bbo_seen[1][i].size()));
    end
    csr_read(0, `OB_A_MIGR_COUNT, value);
    if (value == 0) fail("no migration ran");
    $display("NOTE tb_migr_pair: MIGR_COUNT %0d", value);
    csr_read(0, `OB_A_MIGR_WORST, value);
    $display("NOTE tb_migr_pair: MIGR_WORST %0d cycles, %0d stall cycles", value[15:0],
             value[31:16]);
    if (enable_pct != 0 && disabled_seen == 0) fail("no message was rejected as DISABLED");
    csr_read(1, `OB_A_MIGR_COUNT, value);
    if (value != 0) fail($sformatf("block without hot requests migrated %0d times", value));
    if (errors != 0) begin
      $display("FAIL tb_migr_pair: %0d errors", errors);
      $fatal(1);
    end
    $display(
        "PASS tb_migr_pair: %0d markers, %0d m_depth and %0d m_bbo records equal on both, %0d DISABLED rejects",
        markers, depth_matched, bbo_matched, disabled_seen);
    $finish;
  end

endmodule
