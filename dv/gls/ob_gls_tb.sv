`timescale 1ns / 1ps
`include "ob_defs.vh"

module ob_gls_tb;

  // CLOCK AND RESET
  // Inputs change one unit after the rising edge and outputs are sampled two
  // units before the next one, so a zero-delay netlist gives no race.
  localparam integer PERIOD = 10;
  localparam integer RESET_CYCLES = 10;
  localparam integer MAX_CYCLES = 20000;  // watchdog
  localparam integer MAX_ERRORS = 20;
  localparam integer TRAILING_CYCLES = 200;  // quiet cycles after the last record

  reg clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  reg                   rst_n = 1'b0;

  // DUT PORTS
  reg                   s_msg_tvalid = 1'b0;
  wire                  s_msg_tready;
  reg  [ `OB_MSG_W-1:0] s_msg_tdata = {`OB_MSG_W{1'b0}};
  reg                   s_msg_tlast = 1'b0;
  wire                  m_depth_tvalid;
  reg                   m_depth_tready = 1'b0;
  wire [`OB_DREC_W-1:0] m_depth_tdata;
  wire                  m_depth_tlast;
  wire                  m_bbo_tvalid;
  reg                   m_bbo_tready = 1'b0;
  wire [`OB_BREC_W-1:0] m_bbo_tdata;
  wire                  m_bbo_tlast;
  reg                   s_bbo_rd_valid = 1'b0;
  reg  [          15:0] s_bbo_rd_instrument = 16'd0;
  wire                  m_bbo_rd_valid;
  wire [`OB_BREC_W-1:0] m_bbo_rd_data;
  reg                   s_csr_awvalid = 1'b0;
  wire                  s_csr_awready;
  reg  [`OB_CSR_AW-1:0] s_csr_awaddr = {`OB_CSR_AW{1'b0}};
  reg                   s_csr_wvalid = 1'b0;
  wire                  s_csr_wready;
  reg  [          31:0] s_csr_wdata = 32'd0;
  reg  [           3:0] s_csr_wstrb = 4'd0;
  wire                  s_csr_bvalid;
  reg                   s_csr_bready = 1'b0;
  wire [           1:0] s_csr_bresp;
  reg                   s_csr_arvalid = 1'b0;
  wire                  s_csr_arready;
  reg  [`OB_CSR_AW-1:0] s_csr_araddr = {`OB_CSR_AW{1'b0}};
  wire                  s_csr_rvalid;
  reg                   s_csr_rready = 1'b0;
  wire [          31:0] s_csr_rdata;
  wire [           1:0] s_csr_rresp;
  wire                  irq;

  ob_top dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_msg_tvalid       (s_msg_tvalid),
      .s_msg_tready       (s_msg_tready),
      .s_msg_tdata        (s_msg_tdata),
      .s_msg_tlast        (s_msg_tlast),
      .m_depth_tvalid     (m_depth_tvalid),
      .m_depth_tready     (m_depth_tready),
      .m_depth_tdata      (m_depth_tdata),
      .m_depth_tlast      (m_depth_tlast),
      .m_bbo_tvalid       (m_bbo_tvalid),
      .m_bbo_tready       (m_bbo_tready),
      .m_bbo_tdata        (m_bbo_tdata),
      .m_bbo_tlast        (m_bbo_tlast),
      .s_bbo_rd_valid     (s_bbo_rd_valid),
      .s_bbo_rd_instrument(s_bbo_rd_instrument),
      .m_bbo_rd_valid     (m_bbo_rd_valid),
      .m_bbo_rd_data      (m_bbo_rd_data),
      .s_csr_awvalid      (s_csr_awvalid),
      .s_csr_awready      (s_csr_awready),
      .s_csr_awaddr       (s_csr_awaddr),
      .s_csr_wvalid       (s_csr_wvalid),
      .s_csr_wready       (s_csr_wready),
      .s_csr_wdata        (s_csr_wdata),
      .s_csr_wstrb        (s_csr_wstrb),
      .s_csr_bvalid       (s_csr_bvalid),
      .s_csr_bready       (s_csr_bready),
      .s_csr_bresp        (s_csr_bresp),
      .s_csr_arvalid      (s_csr_arvalid),
      .s_csr_arready      (s_csr_arready),
      .s_csr_araddr       (s_csr_araddr),
      .s_csr_rvalid       (s_csr_rvalid),
      .s_csr_rready       (s_csr_rready),
      .s_csr_rdata        (s_csr_rdata),
      .s_csr_rresp        (s_csr_rresp),
      .irq                (irq)
  );

  // RECORD CODES
  localparam [2:0] KIND_LEVEL = 3'd0;
  localparam [2:0] KIND_REJECT = 3'd3;
  localparam [1:0] CHG_NONE = 2'd0;
  localparam [1:0] CHG_INSERT = 2'd1;
  localparam [1:0] CHG_UPDATE = 2'd2;
  localparam [1:0] CHG_DELETE = 2'd3;
  localparam [95:0] NO_CHANGE = 96'd0;

  // TEST STATE
  localparam integer INSTS = 2;
  localparam integer EXPECT_MAX = 16;

  integer cycle = 0;
  integer errors = 0;
  integer known_from = -1;  // first cycle of the run of known control outputs
  reg sampled = 1'b0;

  reg [`OB_DREC_W-1:0] depth_expect[0:INSTS-1][0:EXPECT_MAX-1];
  reg [`OB_BREC_W-1:0] bbo_expect[0:INSTS-1][0:EXPECT_MAX-1];
  integer depth_expected[0:INSTS-1];
  integer bbo_expected[0:INSTS-1];
  integer depth_seen[0:INSTS-1];
  integer bbo_seen[0:INSTS-1];
  integer depth_total = 0;
  integer bbo_total = 0;
  integer last_record_cycle = 0;

  // Handshakes of the edge that follows a sample
  reg msg_hs = 1'b0;
  reg aw_hs = 1'b0;
  reg w_hs = 1'b0;
  reg b_hs = 1'b0;
  reg ar_hs = 1'b0;
  reg r_hs = 1'b0;
  reg [1:0] b_resp;
  reg [31:0] r_data;
  reg [1:0] r_resp;

  // Streams held while not ready must keep their data
  reg depth_wait = 1'b0;
  reg bbo_wait = 1'b0;
  reg [`OB_DREC_W-1:0] depth_held;
  reg [`OB_BREC_W-1:0] bbo_held;

  // Read port requests in flight, two cycles
  reg [1:0] read_pending = 2'b00;
  reg [15:0] read_inst_0;
  reg [15:0] read_inst_1;
  reg [`OB_BREC_W-1:0] read_expect_0;
  reg [`OB_BREC_W-1:0] read_expect_1;
  reg [`OB_BREC_W-1:0] read_want;
  integer reads_answered = 0;

  task fail;
    input [8*80-1:0] text;
    begin
      errors = errors + 1;
      $display("ERROR cycle %0d: %0s", cycle, text);
    end
  endtask

  // FIELD HELPERS
  function [`OB_MSG_W-1:0] msg;
    input [3:0] msg_type;
    input [3:0] channel;
    input [31:0] seq_number;
    input [15:0] instrument;
    input side;
    input [63:0] order_id;
    input [31:0] price;
    input [31:0] quantity;
    begin
      msg = {`OB_MSG_W{1'b0}};
      msg[`OB_MSG_TYPE] = msg_type;
      msg[`OB_MSG_CHAN] = channel;
      msg[`OB_MSG_SEQ] = seq_number;
      msg[`OB_MSG_INST] = instrument;
      msg[`OB_MSG_SIDE] = side;
      msg[`OB_MSG_ID] = order_id;
      msg[`OB_MSG_PRICE] = price;
      msg[`OB_MSG_QTY] = quantity;
    end
  endfunction

  function [95:0] change;
    input [1:0] op;
    input [7:0] index;
    input [31:0] price;
    input [31:0] quantity;
    input [15:0] count;
    begin
      change = {count, quantity, price, index, 6'd0, op};
    end
  endfunction

  function [`OB_DREC_W-1:0] depth_rec;
    input [2:0] kind;
    input side;
    input [3:0] reason;
    input [3:0] msg_type;
    input [3:0] channel;
    input [15:0] instrument;
    input [31:0] seq_number;
    input [95:0] change_0;
    input [95:0] change_1;
    input [95:0] change_2;
    begin
      depth_rec = {`OB_DREC_W{1'b0}};
      depth_rec[`OB_DREC_KIND] = kind;
      depth_rec[`OB_DREC_SIDE] = side;
      depth_rec[`OB_DREC_REASON] = reason;
      depth_rec[`OB_DREC_TYPE] = msg_type;
      depth_rec[`OB_DREC_CHAN] = channel;
      depth_rec[`OB_DREC_INST] = instrument;
      depth_rec[`OB_DREC_EPOCH] = 16'd0;
      depth_rec[`OB_DREC_SEQ] = seq_number;
      depth_rec[191:96] = change_0;
      depth_rec[287:192] = change_1;
      depth_rec[383:288] = change_2;
    end
  endfunction

  function [`OB_BREC_W-1:0] bbo_rec;
    input [15:0] instrument;
    input [3:0] channel;
    input [31:0] seq_number;
    input crossed;
    input bid_valid;
    input [31:0] bid_price;
    input [31:0] bid_size;
    input ask_valid;
    input [31:0] ask_price;
    input [31:0] ask_size;
    begin
      bbo_rec = {`OB_BREC_W{1'b0}};
      bbo_rec[`OB_BREC_INST] = instrument;
      bbo_rec[`OB_BREC_EPOCH] = 16'd0;
      bbo_rec[`OB_BREC_CHAN] = channel;
      bbo_rec[`OB_BREC_CROSSED] = crossed;
      bbo_rec[`OB_BREC_BID_V] = bid_valid;
      bbo_rec[`OB_BREC_ASK_V] = ask_valid;
      bbo_rec[`OB_BREC_SEQ] = seq_number;
      bbo_rec[`OB_BREC_BID_PRICE] = bid_price;
      bbo_rec[`OB_BREC_BID_QTY] = bid_size;
      bbo_rec[`OB_BREC_ASK_PRICE] = ask_price;
      bbo_rec[`OB_BREC_ASK_QTY] = ask_size;
    end
  endfunction

  task expect_depth;
    input [`OB_DREC_W-1:0] record;
    integer inst;
    begin
      inst = record[`OB_DREC_INST];
      depth_expect[inst][depth_expected[inst]] = record;
      depth_expected[inst] = depth_expected[inst] + 1;
    end
  endtask

  task expect_bbo;
    input [`OB_BREC_W-1:0] record;
    integer inst;
    begin
      inst = record[`OB_BREC_INST];
      bbo_expect[inst][bbo_expected[inst]] = record;
      bbo_expected[inst] = bbo_expected[inst] + 1;
    end
  endtask

  // RECORD CHECKS
  task check_field;
    input [8*40-1:0] name;
    input [95:0] got;
    input [95:0] want;
    begin
      if (got !== want) begin
        errors = errors + 1;
        $display("ERROR cycle %0d: %0s is %h, expected %h", cycle, name, got, want);
      end
    end
  endtask

  task check_change;
    input [8*24-1:0] name;
    input [95:0] got;
    input [95:0] want;
    begin
      check_field({name, " op"}, got[1:0], want[1:0]);
      check_field({name, " index"}, got[15:8], want[15:8]);
      check_field({name, " price"}, got[47:16], want[47:16]);
      check_field({name, " quantity"}, got[79:48], want[79:48]);
      check_field({name, " count"}, got[95:80], want[95:80]);
      check_field({name, " unused"}, {got[7:2]}, {want[7:2]});
    end
  endtask

  task check_depth;
    input [`OB_DREC_W-1:0] got;
    reg [`OB_DREC_W-1:0] want;
    integer inst;
    begin
      inst = got[`OB_DREC_INST];
      if (^got[`OB_DREC_INST] === 1'bx || inst >= INSTS) begin
        fail("m_depth record of an unknown instrument");
        $display("  record %h", got);
      end else if (depth_seen[inst] >= depth_expected[inst]) begin
        fail("m_depth record beyond those expected");
        $display("  record %h", got);
      end else begin
        want = depth_expect[inst][depth_seen[inst]];
        $display("cycle %0d: m_depth instrument %0d record %0d kind %0d type %0d", cycle, inst,
                 depth_seen[inst], got[`OB_DREC_KIND], got[`OB_DREC_TYPE]);
        check_field("m_depth kind", got[`OB_DREC_KIND], want[`OB_DREC_KIND]);
        check_field("m_depth side", got[`OB_DREC_SIDE], want[`OB_DREC_SIDE]);
        check_field("m_depth reason", got[`OB_DREC_REASON], want[`OB_DREC_REASON]);
        check_field("m_depth type", got[`OB_DREC_TYPE], want[`OB_DREC_TYPE]);
        check_field("m_depth channel", got[`OB_DREC_CHAN], want[`OB_DREC_CHAN]);
        check_field("m_depth epoch", got[`OB_DREC_EPOCH], want[`OB_DREC_EPOCH]);
        check_field("m_depth sequence", got[`OB_DREC_SEQ], want[`OB_DREC_SEQ]);
        check_change("m_depth change 0", got[191:96], want[191:96]);
        check_change("m_depth change 1", got[287:192], want[287:192]);
        check_change("m_depth change 2", got[383:288], want[383:288]);
        depth_seen[inst] = depth_seen[inst] + 1;
      end
      depth_total = depth_total + 1;
      last_record_cycle = cycle;
    end
  endtask

  task check_bbo_fields;
    input [8*24-1:0] name;
    input [`OB_BREC_W-1:0] got;
    input [`OB_BREC_W-1:0] want;
    begin
      check_field({name, " instrument"}, got[`OB_BREC_INST], want[`OB_BREC_INST]);
      check_field({name, " epoch"}, got[`OB_BREC_EPOCH], want[`OB_BREC_EPOCH]);
      check_field({name, " channel"}, got[`OB_BREC_CHAN], want[`OB_BREC_CHAN]);
      check_field({name, " stale"}, got[`OB_BREC_STALE], want[`OB_BREC_STALE]);
      check_field({name, " crossed"}, got[`OB_BREC_CROSSED], want[`OB_BREC_CROSSED]);
      check_field({name, " locked"}, got[`OB_BREC_LOCKED], want[`OB_BREC_LOCKED]);
      check_field({name, " incomplete"}, got[`OB_BREC_DINC], want[`OB_BREC_DINC]);
      check_field({name, " bid valid"}, got[`OB_BREC_BID_V], want[`OB_BREC_BID_V]);
      check_field({name, " ask valid"}, got[`OB_BREC_ASK_V], want[`OB_BREC_ASK_V]);
      check_field({name, " sequence"}, got[`OB_BREC_SEQ], want[`OB_BREC_SEQ]);
      check_field({name, " bid price"}, got[`OB_BREC_BID_PRICE], want[`OB_BREC_BID_PRICE]);
      check_field({name, " bid size"}, got[`OB_BREC_BID_QTY], want[`OB_BREC_BID_QTY]);
      check_field({name, " ask price"}, got[`OB_BREC_ASK_PRICE], want[`OB_BREC_ASK_PRICE]);
      check_field({name, " ask size"}, got[`OB_BREC_ASK_QTY], want[`OB_BREC_ASK_QTY]);
      check_field({name, " bits 47:42"}, got[47:42], 6'd0);
      check_field({name, " bits 255:208"}, got[255:208], 48'd0);
    end
  endtask

  task check_bbo;
    input [`OB_BREC_W-1:0] got;
    integer inst;
    begin
      inst = got[`OB_BREC_INST];
      if (^got[`OB_BREC_INST] === 1'bx || inst >= INSTS) begin
        fail("m_bbo record of an unknown instrument");
        $display("  record %h", got);
      end else if (bbo_seen[inst] >= bbo_expected[inst]) begin
        fail("m_bbo record beyond those expected");
        $display("  record %h", got);
      end else begin
        $display("cycle %0d: m_bbo instrument %0d record %0d", cycle, inst, bbo_seen[inst]);
        check_bbo_fields("m_bbo", got, bbo_expect[inst][bbo_seen[inst]]);
        bbo_seen[inst] = bbo_seen[inst] + 1;
      end
      bbo_total = bbo_total + 1;
      last_record_cycle = cycle;
    end
  endtask

  // SAMPLING
  // Every control output must be known from the last cycle of the reset
  // hold on, and stay known.
  wire [11:0] control = {
    s_msg_tready,
    m_depth_tvalid,
    m_depth_tlast,
    m_bbo_tvalid,
    m_bbo_tlast,
    m_bbo_rd_valid,
    s_csr_awready,
    s_csr_wready,
    s_csr_bvalid,
    s_csr_arready,
    s_csr_rvalid,
    irq
  };

  always @(posedge clk) begin
    #(PERIOD - 2);
    cycle   = cycle + 1;
    sampled = 1'b1;

    if (^control === 1'bx) begin
      known_from = -1;
      if (cycle >= RESET_CYCLES) begin
        errors = errors + 1;
        $display("ERROR cycle %0d: control output not known: tready %b depth %b/%b bbo %b/%b",
                 cycle, s_msg_tready, m_depth_tvalid, m_depth_tlast, m_bbo_tvalid, m_bbo_tlast);
        $display("  read %b aw %b w %b b %b ar %b r %b irq %b", m_bbo_rd_valid, s_csr_awready,
                 s_csr_wready, s_csr_bvalid, s_csr_arready, s_csr_rvalid, irq);
      end
    end else if (known_from < 0) begin
      known_from = cycle;
    end

    if (cycle >= RESET_CYCLES && rst_n) begin
      if (m_depth_tvalid === 1'b1 && m_depth_tlast !== 1'b1) fail("m_depth_tlast low");
      if (m_bbo_tvalid === 1'b1 && m_bbo_tlast !== 1'b1) fail("m_bbo_tlast low");
      if (s_csr_bvalid === 1'b1 && ^s_csr_bresp === 1'bx) fail("s_csr_bresp not known");
      if (s_csr_rvalid === 1'b1 && ^{s_csr_rresp, s_csr_rdata} === 1'bx)
        fail("s_csr read response not known");

      // Stream hold rule
      if (depth_wait && (m_depth_tvalid !== 1'b1 || m_depth_tdata !== depth_held))
        fail("m_depth changed while waiting for tready");
      if (bbo_wait && (m_bbo_tvalid !== 1'b1 || m_bbo_tdata !== bbo_held))
        fail("m_bbo changed while waiting for tready");
      depth_wait = (m_depth_tvalid === 1'b1) && !m_depth_tready;
      bbo_wait   = (m_bbo_tvalid === 1'b1) && !m_bbo_tready;
      depth_held = m_depth_tdata;
      bbo_held   = m_bbo_tdata;

      if (m_depth_tvalid === 1'b1 && m_depth_tready) check_depth(m_depth_tdata);
      if (m_bbo_tvalid === 1'b1 && m_bbo_tready) check_bbo(m_bbo_tdata);

      // Read port answers
      if (m_bbo_rd_valid !== read_pending[1]) begin
        fail("m_bbo_rd_valid not two cycles after its request");
      end else if (read_pending[1]) begin
        read_want = read_expect_1;
        read_want[`OB_BREC_INST] = read_inst_1;
        check_bbo_fields("read port", m_bbo_rd_data, read_want);
        reads_answered = reads_answered + 1;
      end
      read_pending = {read_pending[0], s_bbo_rd_valid};
      read_inst_1 = read_inst_0;
      read_expect_1 = read_expect_0;
      read_inst_0 = s_bbo_rd_instrument;
      read_expect_0 = (s_bbo_rd_instrument < INSTS && bbo_seen[s_bbo_rd_instrument] > 0) ?
          bbo_expect[s_bbo_rd_instrument][bbo_seen[s_bbo_rd_instrument]-1] : {`OB_BREC_W{1'b0}};
    end

    msg_hs = s_msg_tvalid && (s_msg_tready === 1'b1);
    aw_hs  = s_csr_awvalid && (s_csr_awready === 1'b1);
    w_hs   = s_csr_wvalid && (s_csr_wready === 1'b1);
    b_hs   = s_csr_bready && (s_csr_bvalid === 1'b1);
    ar_hs  = s_csr_arvalid && (s_csr_arready === 1'b1);
    r_hs   = s_csr_rready && (s_csr_rvalid === 1'b1);
    b_resp = s_csr_bresp;
    r_data = s_csr_rdata;
    r_resp = s_csr_rresp;

    if (errors >= MAX_ERRORS) begin
      $display("GLS FAIL stopped at %0d errors", errors);
      $finish;
    end
    if (cycle > MAX_CYCLES) begin
      $display("ERROR cycle %0d: watchdog", cycle);
      $display("GLS FAIL watchdog after %0d cycles, %0d errors", MAX_CYCLES, errors + 1);
      $finish;
    end
  end

  // Output backpressure, ready two cycles of three
  always @(posedge clk) begin
    #1;
    m_depth_tready = rst_n && (cycle % 3 != 0);
    m_bbo_tready   = rst_n && (cycle % 3 != 1);
  end

  // BUS TASKS
  task next_cycle;
    begin
      @(posedge clk);
      #1;
    end
  endtask

  task csr_write;
    input [11:0] addr;
    input [31:0] data;
    reg aw_done;
    reg w_done;
    begin
      s_csr_awvalid = 1'b1;
      s_csr_awaddr  = addr;
      s_csr_wvalid  = 1'b1;
      s_csr_wdata   = data;
      s_csr_wstrb   = 4'hf;
      aw_done       = 1'b0;
      w_done        = 1'b0;
      while (!(aw_done && w_done)) begin
        next_cycle;
        if (aw_hs) begin
          aw_done       = 1'b1;
          s_csr_awvalid = 1'b0;
        end
        if (w_hs) begin
          w_done       = 1'b1;
          s_csr_wvalid = 1'b0;
        end
      end
      s_csr_bready = 1'b1;
      next_cycle;
      while (!b_hs) next_cycle;
      s_csr_bready = 1'b0;
      if (b_resp !== 2'b00) fail("CSR write response not OKAY");
    end
  endtask

  task csr_read;
    input [11:0] addr;
    output [31:0] data;
    begin
      s_csr_arvalid = 1'b1;
      s_csr_araddr  = addr;
      next_cycle;
      while (!ar_hs) next_cycle;
      s_csr_arvalid = 1'b0;
      s_csr_rready  = 1'b1;
      next_cycle;
      while (!r_hs) next_cycle;
      s_csr_rready = 1'b0;
      data = r_data;
      if (r_resp !== 2'b00) fail("CSR read response not OKAY");
    end
  endtask

  task csr_expect;
    input [11:0] addr;
    input [31:0] mask;
    input [31:0] want;
    reg [31:0] value;
    begin
      csr_read(addr, value);
      if ((value & mask) !== want) begin
        errors = errors + 1;
        $display("ERROR cycle %0d: CSR 0x%03h reads %h under mask %h, expected %h", cycle, addr,
                 value, mask, want);
      end
    end
  endtask

  // Polls a register until the masked bits read the value
  task csr_wait;
    input [11:0] addr;
    input [31:0] mask;
    input [31:0] want;
    reg [31:0] value;
    begin
      csr_read(addr, value);
      while ((value & mask) !== want) csr_read(addr, value);
    end
  endtask

  task dir_commit;
    input [15:0] index;
    input hot;
    input [3:0] channel;
    input [31:0] tick;
    begin
      csr_write(`OB_A_DIR_INDEX, index);
      csr_write(`OB_A_DIR_CTRL, {24'd0, channel, 2'b00, hot, 1'b1});
      csr_write(`OB_A_DIR_BAND_LO, 32'd1000);
      csr_write(`OB_A_DIR_BAND_HI, 32'd1000000);
      csr_write(`OB_A_DIR_TICK, tick);
      csr_write(`OB_A_DIR_CMD, 32'd1);
      csr_wait(`OB_A_DIR_STATUS, 32'h1, 32'h0);
      csr_expect(`OB_A_DIR_STATUS, 32'h1f1, 32'h100);
    end
  endtask

  task send;
    input [`OB_MSG_W-1:0] beat;
    begin
      s_msg_tvalid = 1'b1;
      s_msg_tdata  = beat;
      s_msg_tlast  = 1'b1;
      next_cycle;
      while (!msg_hs) next_cycle;
      s_msg_tvalid = 1'b0;
    end
  endtask

  task read_port;
    input [15:0] instrument;
    begin
      s_bbo_rd_valid      = 1'b1;
      s_bbo_rd_instrument = instrument;
      next_cycle;
      s_bbo_rd_valid = 1'b0;
      repeat (3) next_cycle;
    end
  endtask

  // STIMULUS
  // Instrument 0 is on the cold path, channel 0, tick 5. Instrument 1 is
  // bound to a hot engine, channel 1, tick 5. Both bands are 1,000 to
  // 1,000,000. Expected records follow the interface specification for the
  // formal configuration (four kept and two published levels).
  localparam [3:0] ADD = `OB_T_ADD;
  localparam [3:0] EXECUTE = `OB_T_EXECUTE;
  localparam [3:0] CANCEL = `OB_T_CANCEL;
  localparam [3:0] DELETE = `OB_T_DELETE;
  localparam BID = `OB_SIDE_BID;
  localparam ASK = `OB_SIDE_ASK;

  integer inst;
  integer bound;
  reg [31:0] value;

  initial begin
    for (inst = 0; inst < INSTS; inst = inst + 1) begin
      depth_expected[inst] = 0;
      bbo_expected[inst]   = 0;
      depth_seen[inst]     = 0;
      bbo_seen[inst]       = 0;
    end

    // Reset from X, every input known
    repeat (RESET_CYCLES) next_cycle;
    rst_n = 1'b1;
    next_cycle;

    csr_expect(`OB_A_ID, 32'hffffffff, 32'h4F420100);
    csr_wait(`OB_A_STATUS, 32'h1, 32'h1);
    $display("cycle %0d: INIT_DONE", cycle);

    // Directory, hot binding and intake
    dir_commit(16'd0, 1'b0, 4'd0, 32'd5);
    dir_commit(16'd1, 1'b1, 4'd1, 32'd5);
    csr_write(`OB_A_DIR_CMD, 32'd2);
    csr_wait(`OB_A_DIR_STATUS, 32'h1, 32'h0);
    csr_expect(`OB_A_DIR_STATUS, 32'hf1, 32'h0);
    bound = 0;
    csr_read(`OB_A_BIND_BASE, value);
    if (value === 32'h80000001) bound = bound + 1;
    else if (value !== 32'h0) fail("BIND 0 neither free nor instrument 1");
    csr_read(`OB_A_BIND_BASE + 12'h4, value);
    if (value === 32'h80000001) bound = bound + 1;
    else if (value !== 32'h0) fail("BIND 1 neither free nor instrument 1");
    if (bound != 1) fail("instrument 1 not bound to exactly one engine");
    csr_write(`OB_A_CONTROL, 32'd1);
    $display("cycle %0d: intake open", cycle);

    // Cold instrument 0
    send(msg(ADD, 4'd0, 32'd1, 16'd0, BID, 64'h101, 32'd10000, 32'd100));
    expect_depth(depth_rec(
                 KIND_LEVEL,
                 BID,
                 4'd0,
                 ADD,
                 4'd0,
                 16'd0,
                 32'd1,
                 NO_CHANGE,
                 change(
                     CHG_INSERT, 8'd0, 32'd10000, 32'd100, 16'd1
                 ),
                 NO_CHANGE
                 ));
    expect_bbo(bbo_rec(16'd0, 4'd0, 32'd1, 1'b0, 1'b1, 32'd10000, 32'd100, 1'b0, 32'd0, 32'd0));

    send(msg(ADD, 4'd0, 32'd2, 16'd0, BID, 64'h102, 32'd10100, 32'd50));
    expect_depth(depth_rec(
                 KIND_LEVEL,
                 BID,
                 4'd0,
                 ADD,
                 4'd0,
                 16'd0,
                 32'd2,
                 NO_CHANGE,
                 change(
                     CHG_INSERT, 8'd0, 32'd10100, 32'd50, 16'd1
                 ),
                 NO_CHANGE
                 ));
    expect_bbo(bbo_rec(16'd0, 4'd0, 32'd2, 1'b0, 1'b1, 32'd10100, 32'd50, 1'b0, 32'd0, 32'd0));

    send(msg(ADD, 4'd0, 32'd3, 16'd0, ASK, 64'h201, 32'd10200, 32'd70));
    expect_depth(depth_rec(
                 KIND_LEVEL,
                 ASK,
                 4'd0,
                 ADD,
                 4'd0,
                 16'd0,
                 32'd3,
                 NO_CHANGE,
                 change(
                     CHG_INSERT, 8'd0, 32'd10200, 32'd70, 16'd1
                 ),
                 NO_CHANGE
                 ));
    expect_bbo(bbo_rec(16'd0, 4'd0, 32'd3, 1'b0, 1'b1, 32'd10100, 32'd50, 1'b1, 32'd10200, 32'd70));

    // The side bit of an EXECUTE or DELETE is ignored, so it is set wrong here
    send(msg(EXECUTE, 4'd0, 32'd4, 16'd0, ASK, 64'h102, 32'd0, 32'd20));
    expect_depth(depth_rec(
                 KIND_LEVEL,
                 BID,
                 4'd0,
                 EXECUTE,
                 4'd0,
                 16'd0,
                 32'd4,
                 change(
                     CHG_UPDATE, 8'd0, 32'd10100, 32'd30, 16'd1
                 ),
                 NO_CHANGE,
                 NO_CHANGE
                 ));
    expect_bbo(bbo_rec(16'd0, 4'd0, 32'd4, 1'b0, 1'b1, 32'd10100, 32'd30, 1'b1, 32'd10200, 32'd70));

    send(msg(DELETE, 4'd0, 32'd5, 16'd0, ASK, 64'h102, 32'd0, 32'd0));
    expect_depth(depth_rec(
                 KIND_LEVEL,
                 BID,
                 4'd0,
                 DELETE,
                 4'd0,
                 16'd0,
                 32'd5,
                 change(
                     CHG_DELETE, 8'd0, 32'd10100, 32'd0, 16'd0
                 ),
                 NO_CHANGE,
                 NO_CHANGE
                 ));
    expect_bbo(bbo_rec(16'd0, 4'd0, 32'd5, 1'b0, 1'b1, 32'd10000, 32'd100, 1'b1, 32'd10200, 32'd70
               ));

    // Rejects: unknown order, price below the band, price off the tick
    send(msg(DELETE, 4'd0, 32'd6, 16'd0, BID, 64'h999, 32'd0, 32'd0));
    expect_depth(depth_rec(
                 KIND_REJECT,
                 1'b0,
                 `OB_R_UNKNOWN,
                 DELETE,
                 4'd0,
                 16'd0,
                 32'd6,
                 NO_CHANGE,
                 NO_CHANGE,
                 NO_CHANGE
                 ));
    send(msg(ADD, 4'd0, 32'd7, 16'd0, BID, 64'h103, 32'd500, 32'd10));
    expect_depth(depth_rec(
                 KIND_REJECT,
                 1'b0,
                 `OB_R_PRICE_BAND,
                 ADD,
                 4'd0,
                 16'd0,
                 32'd7,
                 NO_CHANGE,
                 NO_CHANGE,
                 NO_CHANGE
                 ));
    send(msg(ADD, 4'd0, 32'd8, 16'd0, BID, 64'h104, 32'd10003, 32'd10));
    expect_depth(
        depth_rec(
        KIND_REJECT, 1'b0, `OB_R_TICK, ADD, 4'd0, 16'd0, 32'd8, NO_CHANGE, NO_CHANGE, NO_CHANGE));

    // A second order at the best bid, then an ask below it crosses the book
    send(msg(ADD, 4'd0, 32'd9, 16'd0, BID, 64'h105, 32'd10000, 32'd40));
    expect_depth(depth_rec(
                 KIND_LEVEL,
                 BID,
                 4'd0,
                 ADD,
                 4'd0,
                 16'd0,
                 32'd9,
                 NO_CHANGE,
                 change(
                     CHG_UPDATE, 8'd0, 32'd10000, 32'd140, 16'd2
                 ),
                 NO_CHANGE
                 ));
    expect_bbo(bbo_rec(16'd0, 4'd0, 32'd9, 1'b0, 1'b1, 32'd10000, 32'd140, 1'b1, 32'd10200, 32'd70
               ));

    send(msg(ADD, 4'd0, 32'd10, 16'd0, ASK, 64'h202, 32'd9995, 32'd5));
    expect_depth(depth_rec(
                 KIND_LEVEL,
                 ASK,
                 4'd0,
                 ADD,
                 4'd0,
                 16'd0,
                 32'd10,
                 NO_CHANGE,
                 change(
                     CHG_INSERT, 8'd0, 32'd9995, 32'd5, 16'd1
                 ),
                 NO_CHANGE
                 ));
    expect_bbo(bbo_rec(16'd0, 4'd0, 32'd10, 1'b1, 1'b1, 32'd10000, 32'd140, 1'b1, 32'd9995, 32'd5));

    // Hot instrument 1
    send(msg(ADD, 4'd1, 32'd1, 16'd1, ASK, 64'h301, 32'd20000, 32'd10));
    expect_depth(depth_rec(
                 KIND_LEVEL,
                 ASK,
                 4'd0,
                 ADD,
                 4'd1,
                 16'd1,
                 32'd1,
                 NO_CHANGE,
                 change(
                     CHG_INSERT, 8'd0, 32'd20000, 32'd10, 16'd1
                 ),
                 NO_CHANGE
                 ));
    expect_bbo(bbo_rec(16'd1, 4'd1, 32'd1, 1'b0, 1'b0, 32'd0, 32'd0, 1'b1, 32'd20000, 32'd10));

    send(msg(ADD, 4'd1, 32'd2, 16'd1, ASK, 64'h302, 32'd19995, 32'd5));
    expect_depth(depth_rec(
                 KIND_LEVEL,
                 ASK,
                 4'd0,
                 ADD,
                 4'd1,
                 16'd1,
                 32'd2,
                 NO_CHANGE,
                 change(
                     CHG_INSERT, 8'd0, 32'd19995, 32'd5, 16'd1
                 ),
                 NO_CHANGE
                 ));
    expect_bbo(bbo_rec(16'd1, 4'd1, 32'd2, 1'b0, 1'b0, 32'd0, 32'd0, 1'b1, 32'd19995, 32'd5));

    // Behind the best ask, so no m_bbo record
    send(msg(CANCEL, 4'd1, 32'd3, 16'd1, BID, 64'h301, 32'd0, 32'd4));
    expect_depth(depth_rec(
                 KIND_LEVEL,
                 ASK,
                 4'd0,
                 CANCEL,
                 4'd1,
                 16'd1,
                 32'd3,
                 change(
                     CHG_UPDATE, 8'd1, 32'd20000, 32'd6, 16'd1
                 ),
                 NO_CHANGE,
                 NO_CHANGE
                 ));

    send(msg(DELETE, 4'd1, 32'd4, 16'd1, BID, 64'h302, 32'd0, 32'd0));
    expect_depth(depth_rec(
                 KIND_LEVEL,
                 ASK,
                 4'd0,
                 DELETE,
                 4'd1,
                 16'd1,
                 32'd4,
                 change(
                     CHG_DELETE, 8'd0, 32'd19995, 32'd0, 16'd0
                 ),
                 NO_CHANGE,
                 NO_CHANGE
                 ));
    expect_bbo(bbo_rec(16'd1, 4'd1, 32'd4, 1'b0, 1'b0, 32'd0, 32'd0, 1'b1, 32'd20000, 32'd6));

    // Every record, then a quiet stretch
    while (cycle - last_record_cycle < TRAILING_CYCLES ||
           depth_total < depth_expected[0] + depth_expected[1] ||
           bbo_total < bbo_expected[0] + bbo_expected[1])
    next_cycle;

    // Read port and counters
    read_port(16'd0);
    read_port(16'd1);
    csr_expect(`OB_A_REJ_BASE + 12'h10, 32'hffffffff, 32'd1);
    csr_expect(`OB_A_REJ_BASE + 12'h14, 32'hffffffff, 32'd1);
    csr_expect(`OB_A_REJ_BASE + 12'h20, 32'hffffffff, 32'd1);
    csr_expect(`OB_A_ACC_BASE, 32'hffffffff, 32'd7);
    csr_expect(`OB_A_ACC_BASE + 12'h8, 32'hffffffff, 32'd1);
    csr_expect(`OB_A_ACC_BASE + 12'hc, 32'hffffffff, 32'd1);
    csr_expect(`OB_A_ACC_BASE + 12'h10, 32'hffffffff, 32'd2);
    csr_expect(`OB_A_IRQ_STATUS, 32'hffffffff, 32'd0);
    csr_expect(`OB_A_ORDER_COUNT, 32'hffffffff, 32'd5);

    // VERDICT
    for (inst = 0; inst < INSTS; inst = inst + 1) begin
      if (depth_seen[inst] != depth_expected[inst] || bbo_seen[inst] != bbo_expected[inst]) begin
        errors = errors + 1;
        $display("ERROR instrument %0d: %0d of %0d m_depth and %0d of %0d m_bbo records", inst,
                 depth_seen[inst], depth_expected[inst], bbo_seen[inst], bbo_expected[inst]);
      end
    end
    if (reads_answered != 2) fail("read port answers missing");
    $display("control outputs known from cycle %0d, reset released after cycle %0d", known_from,
             RESET_CYCLES);
    $display("%0d m_depth and %0d m_bbo records, %0d read answers in %0d cycles", depth_total,
             bbo_total, reads_answered, cycle);
    if (errors == 0 && known_from >= 0 && known_from <= RESET_CYCLES) begin
      $display("GLS PASS");
    end else begin
      $display("GLS FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
