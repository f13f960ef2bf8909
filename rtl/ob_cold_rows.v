// Cold book rows and side states in two phase banks per side, with the init walk.
`include "ob_defs.vh"

module ob_cold_rows (
    input  wire                    clk,
    input  wire                    book_rst,
    input  wire                    rd_valid_next,
    input  wire [  `OB_INST_W-1:0] rd_inst_next,
    input  wire                    wr_valid_next,
    input  wire [  `OB_INST_W-1:0] wr_inst_next,
    input  wire                    wr_bid_row_en_next,
    input  wire                    wr_ask_row_en_next,
    input  wire [   `OB_ROW_W-1:0] wr_bid_row,
    input  wire [   `OB_ROW_W-1:0] wr_ask_row,
    input  wire [  `OB_SIDE_W-1:0] wr_bid_state,
    input  wire [  `OB_SIDE_W-1:0] wr_ask_state,
    output wire [ 2*`OB_ROW_W-1:0] rd_bid_row,
    output wire [ 2*`OB_ROW_W-1:0] rd_ask_row,
    output wire [2*`OB_SIDE_W-1:0] rd_bid_state,
    output wire [2*`OB_SIDE_W-1:0] rd_ask_state,
    output wire                    init_done
);

  localparam integer BANK_W = `OB_ROW_W / `OB_ROW_BANKS;
  localparam integer ADDR_W = `OB_ROW_DEPTH_W;

  // The RAM wrappers register the port controls one cycle ahead, one copy
  // per group of four macros, and are tiled with a high charge per extra
  // macro row, so that a write data bit reaches few macro pins.
  localparam integer RAM_ROW_COST = 400;
  localparam integer RAM_GROUP = 4;

  // INIT WALK
  reg              init_busy_reg;
  reg              init_done_reg;
  reg [ADDR_W-1:0] init_addr_reg;

  localparam integer LAST_ROW = `OB_ROW_DEPTH - 1;

  wire init_last = (init_addr_reg == LAST_ROW[ADDR_W-1:0]);

  always @(posedge clk) begin
    if (book_rst) begin
      init_busy_reg <= 1'b1;
      init_done_reg <= 1'b0;
      init_addr_reg <= {ADDR_W{1'b0}};
    end else if (init_busy_reg) begin
      init_addr_reg <= init_addr_reg + 1'b1;
      if (init_last) begin
        init_busy_reg <= 1'b0;
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // Init state of the next cycle, for the early port registers. A book reset
  // asks for the first init write.
  wire init_busy_next = book_rst || (init_busy_reg && !init_last);
  wire [ADDR_W-1:0] init_addr_next = book_rst ? {ADDR_W{1'b0}} : init_addr_reg + 1'b1;

  // ROW ADDRESS
  wire [ADDR_W-1:0] rd_addr_next;
  wire [ADDR_W-1:0] wr_addr_next;

  generate
    if (`OB_INST_W > 1) begin : g_addr
      assign rd_addr_next = rd_inst_next[`OB_INST_W-1:1];
      assign wr_addr_next = wr_inst_next[`OB_INST_W-1:1];
    end else begin : g_addr_single
      assign rd_addr_next = {ADDR_W{1'b0}};
      assign wr_addr_next = {ADDR_W{1'b0}};
    end
  endgenerate

  // WRITE DATA
  wire [ `OB_ROW_W-1:0] bid_row_data = init_busy_reg ? {`OB_ROW_W{1'b0}} : wr_bid_row;
  wire [ `OB_ROW_W-1:0] ask_row_data = init_busy_reg ? {`OB_ROW_W{1'b0}} : wr_ask_row;
  wire [`OB_SIDE_W-1:0] bid_state_data = init_busy_reg ? {`OB_SIDE_W{1'b0}} : wr_bid_state;
  wire [`OB_SIDE_W-1:0] ask_state_data = init_busy_reg ? {`OB_SIDE_W{1'b0}} : wr_ask_state;

  // PHASE BANKS
  // The port controls are given one cycle ahead from the requests of the
  // next cycle, so the phase bit reaches no macro pin.
  genvar bank;
  genvar slice;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire rd_here_next = rd_valid_next && (rd_inst_next[0] == bank[0]);
      wire wr_here_next = wr_valid_next && (wr_inst_next[0] == bank[0]);

      wire bid_row_we_next = init_busy_next || (wr_here_next && wr_bid_row_en_next);
      wire ask_row_we_next = init_busy_next || (wr_here_next && wr_ask_row_en_next);
      wire state_we_next = init_busy_next || wr_here_next;

      wire [ADDR_W-1:0] addr_next = init_busy_next ? init_addr_next :
          (wr_here_next ? wr_addr_next : rd_addr_next);

      // ROW SLICES
      for (slice = 0; slice < `OB_ROW_BANKS; slice = slice + 1) begin : g_slice
        ob_ram_1rw #(
            .DEPTH   (`OB_ROW_DEPTH),
            .WIDTH   (BANK_W),
            .ADDR_W  (ADDR_W),
            .AHEAD   (1),
            .ROW_COST(RAM_ROW_COST),
            .GROUP   (RAM_GROUP)
        ) u_bid_row (
            .clk  (clk),
            .en   (rd_here_next || bid_row_we_next),
            .we   (bid_row_we_next),
            .addr (addr_next),
            .wdata(bid_row_data[slice*BANK_W+:BANK_W]),
            .rdata(rd_bid_row[bank*`OB_ROW_W+slice*BANK_W+:BANK_W])
        );

        ob_ram_1rw #(
            .DEPTH   (`OB_ROW_DEPTH),
            .WIDTH   (BANK_W),
            .ADDR_W  (ADDR_W),
            .AHEAD   (1),
            .ROW_COST(RAM_ROW_COST),
            .GROUP   (RAM_GROUP)
        ) u_ask_row (
            .clk  (clk),
            .en   (rd_here_next || ask_row_we_next),
            .we   (ask_row_we_next),
            .addr (addr_next),
            .wdata(ask_row_data[slice*BANK_W+:BANK_W]),
            .rdata(rd_ask_row[bank*`OB_ROW_W+slice*BANK_W+:BANK_W])
        );
      end

      // SIDE STATES
      ob_ram_1rw #(
          .DEPTH   (`OB_ROW_DEPTH),
          .WIDTH   (`OB_SIDE_W),
          .ADDR_W  (ADDR_W),
          .AHEAD   (1),
          .ROW_COST(RAM_ROW_COST),
          .GROUP   (RAM_GROUP)
      ) u_bid_state (
          .clk  (clk),
          .en   (rd_here_next || state_we_next),
          .we   (state_we_next),
          .addr (addr_next),
          .wdata(bid_state_data),
          .rdata(rd_bid_state[bank*`OB_SIDE_W+:`OB_SIDE_W])
      );

      ob_ram_1rw #(
          .DEPTH   (`OB_ROW_DEPTH),
          .WIDTH   (`OB_SIDE_W),
          .ADDR_W  (ADDR_W),
          .AHEAD   (1),
          .ROW_COST(RAM_ROW_COST),
          .GROUP   (RAM_GROUP)
      ) u_ask_state (
          .clk  (clk),
          .en   (rd_here_next || state_we_next),
          .we   (state_we_next),
          .addr (addr_next),
          .wdata(ask_state_data),
          .rdata(rd_ask_state[bank*`OB_SIDE_W+:`OB_SIDE_W])
      );
    end
  endgenerate

endmodule
