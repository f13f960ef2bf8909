// Cold book rows and side states in two phase banks per side, with the init walk.
`include "ob_defs.vh"

module ob_cold_rows (
    input  wire                    clk,
    input  wire                    book_rst,
    input  wire                    rd_valid,
    input  wire [  `OB_INST_W-1:0] rd_inst,
    input  wire                    wr_valid,
    input  wire [  `OB_INST_W-1:0] wr_inst,
    input  wire                    wr_bid_row_en,
    input  wire                    wr_ask_row_en,
    input  wire [   `OB_ROW_W-1:0] wr_row,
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

  // ROW ADDRESS
  wire [ADDR_W-1:0] rd_addr;
  wire [ADDR_W-1:0] wr_addr;

  generate
    if (`OB_INST_W > 1) begin : g_addr
      assign rd_addr = rd_inst[`OB_INST_W-1:1];
      assign wr_addr = wr_inst[`OB_INST_W-1:1];
    end else begin : g_addr_single
      assign rd_addr = {ADDR_W{1'b0}};
      assign wr_addr = {ADDR_W{1'b0}};
    end
  endgenerate

  // PHASE BANKS
  genvar bank;
  genvar slice;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire rd_here = rd_valid && (rd_inst[0] == bank[0]);
      wire wr_here = wr_valid && (wr_inst[0] == bank[0]);

      wire bid_row_we = init_busy_reg || (wr_here && wr_bid_row_en);
      wire ask_row_we = init_busy_reg || (wr_here && wr_ask_row_en);
      wire state_we = init_busy_reg || wr_here;

      wire [ADDR_W-1:0] addr = init_busy_reg ? init_addr_reg : (wr_here ? wr_addr : rd_addr);

      wire [`OB_ROW_W-1:0] row_data = init_busy_reg ? {`OB_ROW_W{1'b0}} : wr_row;
      wire [`OB_SIDE_W-1:0] bid_state_data = init_busy_reg ? {`OB_SIDE_W{1'b0}} : wr_bid_state;
      wire [`OB_SIDE_W-1:0] ask_state_data = init_busy_reg ? {`OB_SIDE_W{1'b0}} : wr_ask_state;

      for (slice = 0; slice < `OB_ROW_BANKS; slice = slice + 1) begin : g_slice
        ob_ram_1rw #(
            .DEPTH (`OB_ROW_DEPTH),
            .WIDTH (BANK_W),
            .ADDR_W(ADDR_W)
        ) u_bid_row (
            .clk  (clk),
            .en   (rd_here || bid_row_we),
            .we   (bid_row_we),
            .addr (addr),
            .wdata(row_data[slice*BANK_W+:BANK_W]),
            .rdata(rd_bid_row[bank*`OB_ROW_W+slice*BANK_W+:BANK_W])
        );

        ob_ram_1rw #(
            .DEPTH (`OB_ROW_DEPTH),
            .WIDTH (BANK_W),
            .ADDR_W(ADDR_W)
        ) u_ask_row (
            .clk  (clk),
            .en   (rd_here || ask_row_we),
            .we   (ask_row_we),
            .addr (addr),
            .wdata(row_data[slice*BANK_W+:BANK_W]),
            .rdata(rd_ask_row[bank*`OB_ROW_W+slice*BANK_W+:BANK_W])
        );
      end

      ob_ram_1rw #(
          .DEPTH (`OB_ROW_DEPTH),
          .WIDTH (`OB_SIDE_W),
          .ADDR_W(ADDR_W)
      ) u_bid_state (
          .clk  (clk),
          .en   (rd_here || state_we),
          .we   (state_we),
          .addr (addr),
          .wdata(bid_state_data),
          .rdata(rd_bid_state[bank*`OB_SIDE_W+:`OB_SIDE_W])
      );

      ob_ram_1rw #(
          .DEPTH (`OB_ROW_DEPTH),
          .WIDTH (`OB_SIDE_W),
          .ADDR_W(ADDR_W)
      ) u_ask_state (
          .clk  (clk),
          .en   (rd_here || state_we),
          .we   (state_we),
          .addr (addr),
          .wdata(ask_state_data),
          .rdata(rd_ask_state[bank*`OB_SIDE_W+:`OB_SIDE_W])
      );
    end
  endgenerate

endmodule
