// Proof wrapper of the publisher: the wait of a result on its way to m_depth with the outputs ready.
`include "ob_defs.vh"

module ob_pub_props (
    input logic                  clk,
    input logic                  book_rst,
    input logic                  iss_cold,
    input logic                  iss_hot,
    input logic                  cold_none,
    input logic                  hot_none,
    input logic                  cold_bbo,
    input logic                  hot_bbo,
    input logic                  cold_tag,
    input logic                  hot_tag,
    input logic                  s_bbo_rd_valid,
    input logic [          15:0] s_bbo_rd_instrument,
    input logic [  `OB_INST-1:0] live_stale,
    input logic [`OB_BREC_W-1:0] bbo_data
);

  // Results come from at most one issue per cycle, on the cold path 7
  // cycles after it and on an engine 6 (path_retire). The tracked result
  // carries the top bit of its record, and no other result does.
  localparam int ColdLatency = 7;
  localparam int HotLatency = 6;
  localparam int TagBit = `OB_DREC_W - 1;
  localparam int PubLimit = 2;

  // RESET
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  assume property (@(posedge clk) book_rst == !started);
  assume property (@(posedge clk) !(iss_cold && iss_hot));

  // RESULT BUSES
  logic [ColdLatency-1:0] cold_owed;
  logic [ HotLatency-1:0] hot_owed;

  always @(posedge clk) begin
    if (book_rst) begin
      cold_owed <= '0;
      hot_owed  <= '0;
    end else begin
      cold_owed <= {cold_owed[ColdLatency-2:0], iss_cold};
      hot_owed  <= {hot_owed[HotLatency-2:0], iss_hot};
    end
  end

  wire cold_due = cold_owed[ColdLatency-1];
  wire hot_due = hot_owed[HotLatency-1];
  wire res_valid = cold_due && !cold_none;
  wire res_none = cold_due && cold_none;
  wire hres_valid = hot_due && !hot_none;
  wire hres_none = hot_due && hot_none;

  logic [`OB_DREC_W-1:0] res_depth;
  logic [`OB_DREC_W-1:0] hres_depth;
  always_comb begin
    res_depth = '0;
    hres_depth = '0;
    res_depth[TagBit] = cold_tag;
    hres_depth[TagBit] = hot_tag;
  end

  // DESIGN
  logic                  m_depth_tvalid;
  logic [`OB_DREC_W-1:0] m_depth_tdata;
  logic                  m_depth_tlast;
  logic                  m_bbo_tvalid;
  logic [`OB_BREC_W-1:0] m_bbo_tdata;
  logic                  m_bbo_tlast;
  logic                  m_bbo_rd_valid;
  logic [`OB_BREC_W-1:0] m_bbo_rd_data;
  logic                  rec_valid;
  logic [           2:0] rec_kind;
  logic [           3:0] rec_reason;
  logic [           3:0] rec_type;
  logic [           1:0] credit_depth_ret;
  logic [           1:0] credit_bbo_ret;
  logic                  init_done;

  ob_pub u_pub (
      .clk                (clk),
      .book_rst           (book_rst),
      .reset_hold         (book_rst),
      .book_hold          (1'b0),
      .res_valid          (res_valid),
      .res_none           (res_none),
      .res_depth          (res_depth),
      .res_bbo_valid      (cold_bbo),
      .res_bbo            (bbo_data),
      .hres_valid         (hres_valid),
      .hres_none          (hres_none),
      .hres_depth         (hres_depth),
      .hres_bbo_valid     (hot_bbo),
      .hres_bbo           (bbo_data),
      .m_depth_tvalid     (m_depth_tvalid),
      .m_depth_tready     (1'b1),
      .m_depth_tdata      (m_depth_tdata),
      .m_depth_tlast      (m_depth_tlast),
      .m_bbo_tvalid       (m_bbo_tvalid),
      .m_bbo_tready       (1'b1),
      .m_bbo_tdata        (m_bbo_tdata),
      .m_bbo_tlast        (m_bbo_tlast),
      .s_bbo_rd_valid     (s_bbo_rd_valid),
      .s_bbo_rd_instrument(s_bbo_rd_instrument),
      .m_bbo_rd_valid     (m_bbo_rd_valid),
      .m_bbo_rd_data      (m_bbo_rd_data),
      .live_stale         (live_stale),
      .rec_valid          (rec_valid),
      .rec_kind           (rec_kind),
      .rec_reason         (rec_reason),
      .rec_type           (rec_type),
      .credit_depth_ret   (credit_depth_ret),
      .credit_bbo_ret     (credit_bbo_ret),
      .init_done          (init_done)
  );

  // TRACKED RESULT
  logic tag_sent;
  logic tag_pending;
  logic [2:0] tag_age;

  wire tag_in = (res_valid && cold_tag) || (hres_valid && hot_tag);
  wire tag_out = m_depth_tvalid && m_depth_tdata[TagBit];

  assume property (@(posedge clk) !(cold_tag && hot_tag));
  assume property (@(posedge clk) !cold_tag || (res_valid && !tag_sent));
  assume property (@(posedge clk) !hot_tag || (hres_valid && !tag_sent));

  always @(posedge clk) begin
    if (book_rst) begin
      tag_sent <= 1'b0;
      tag_pending <= 1'b0;
      tag_age <= '0;
    end else begin
      if (tag_in) tag_sent <= 1'b1;
      // A cold record that finds the queue empty leaves in its own cycle.
      if (tag_in && !tag_out) tag_pending <= 1'b1;
      else if (tag_out) tag_pending <= 1'b0;
      if (tag_in) tag_age <= 3'd1;
      else if (tag_pending && !tag_out && tag_age != '1) tag_age <= tag_age + 3'd1;
    end
  end

  // PROPERTIES
  // The tracked record is on m_depth, and taken there, at most PubLimit
  // cycles after its result bus. With the outputs ready the RAM of the
  // queue stays empty and the head holds at most one record.
  p_pub_wait :
  assert property (@(posedge clk) book_rst || !tag_pending || tag_age <= PubLimit);

  p_pub_once :
  assert property (@(posedge clk) book_rst || !tag_out || tag_pending || tag_in);

  p_pub_ram_empty :
  assert property (@(posedge clk)
      book_rst || (u_pub.u_depth_q.ram_count_reg == '0 && !u_pub.u_depth_q.inflight_reg));

  p_pub_head_one :
  assert property (@(posedge clk) book_rst || u_pub.u_depth_q.head_count_reg <= 2'd1);

endmodule
