// Cold book rows and side states in two phase banks per side, with the init walk.
`include "ob_defs.vh"

module ob_cold_rows (
    input  wire                    clk,
    input  wire                    book_rst,
    input  wire                    rd_valid_early,
    input  wire [  `OB_INST_W-1:0] rd_inst_early,
    input  wire                    wr_valid_early,
    input  wire [  `OB_INST_W-1:0] wr_inst_early,
    input  wire                    wr_bid_row_en_early,
    input  wire                    wr_ask_row_en_early,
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
  localparam [0:0] WALK_SECOND = (`OB_ROW_DEPTH > 1);
  localparam integer SECOND_ROW = (`OB_ROW_DEPTH > 1) ? 1 : 0;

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

  // Init walk two cycles on, for the early port registers. A book reset is
  // handled where those registers load.
  wire [ADDR_W-1:0] init_addr_step = init_addr_reg + 1'b1;
  wire init_next_last = (init_addr_step == LAST_ROW[ADDR_W-1:0]);
  wire init_busy_early = init_busy_reg && !init_last && !init_next_last;
  wire [ADDR_W-1:0] init_addr_early = init_addr_step + 1'b1;

  // ROW ADDRESS
  wire [ADDR_W-1:0] rd_addr_early;
  wire [ADDR_W-1:0] wr_addr_early;

  generate
    if (`OB_INST_W > 1) begin : g_addr
      assign rd_addr_early = rd_inst_early[`OB_INST_W-1:1];
      assign wr_addr_early = wr_inst_early[`OB_INST_W-1:1];
    end else begin : g_addr_single
      assign rd_addr_early = {ADDR_W{1'b0}};
      assign wr_addr_early = {ADDR_W{1'b0}};
    end
  endgenerate

  // WRITE DATA
  wire [ `OB_ROW_W-1:0] bid_row_data = init_busy_reg ? {`OB_ROW_W{1'b0}} : wr_bid_row;
  wire [ `OB_ROW_W-1:0] ask_row_data = init_busy_reg ? {`OB_ROW_W{1'b0}} : wr_ask_row;
  wire [`OB_SIDE_W-1:0] bid_state_data = init_busy_reg ? {`OB_SIDE_W{1'b0}} : wr_bid_state;
  wire [`OB_SIDE_W-1:0] ask_state_data = init_busy_reg ? {`OB_SIDE_W{1'b0}} : wr_ask_state;

  // PHASE BANKS
  // The wrappers take their port controls one cycle ahead of the access. We
  // form them a cycle before that and register them in one copy per row
  // slice, so that no gate here drives more than a few dozen register pins.
  // Synthesis would merge the copies, so they are marked keep.
  //
  // A book reset must write row 0 in the next cycle, which the copies cannot
  // know a cycle early, so it overrides their outputs. The copies load the
  // second walk write meanwhile.
  genvar bank;
  genvar slice;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire rd_here_early = rd_valid_early && (rd_inst_early[0] == bank[0]);
      wire wr_here_early = wr_valid_early && (wr_inst_early[0] == bank[0]);

      wire bid_row_we_early = init_busy_early || (wr_here_early && wr_bid_row_en_early);
      wire ask_row_we_early = init_busy_early || (wr_here_early && wr_ask_row_en_early);
      wire state_we_early = init_busy_early || wr_here_early;

      wire [ADDR_W-1:0] addr_early = init_busy_early ? init_addr_early :
          (wr_here_early ? wr_addr_early : rd_addr_early);

      // ROW SLICES
      for (slice = 0; slice < `OB_ROW_BANKS; slice = slice + 1) begin : g_slice
        reg              bid_en_reg;
        reg              bid_we_reg;
        reg              ask_en_reg;
        reg              ask_we_reg;
        reg [ADDR_W-1:0] addr_reg;

        (* keep *)
        always @(posedge clk) begin
          if (book_rst) begin
            bid_en_reg <= WALK_SECOND;
            bid_we_reg <= WALK_SECOND;
            ask_en_reg <= WALK_SECOND;
            ask_we_reg <= WALK_SECOND;
            addr_reg   <= SECOND_ROW[ADDR_W-1:0];
          end else begin
            bid_en_reg <= rd_here_early || bid_row_we_early;
            bid_we_reg <= bid_row_we_early;
            ask_en_reg <= rd_here_early || ask_row_we_early;
            ask_we_reg <= ask_row_we_early;
            addr_reg   <= addr_early;
          end
        end

        wire [ADDR_W-1:0] port_addr = book_rst ? {ADDR_W{1'b0}} : addr_reg;

        ob_ram_1rw #(
            .DEPTH   (`OB_ROW_DEPTH),
            .WIDTH   (BANK_W),
            .ADDR_W  (ADDR_W),
            .AHEAD   (1),
            .ROW_COST(RAM_ROW_COST),
            .GROUP   (RAM_GROUP)
        ) u_bid_row (
            .clk  (clk),
            .en   (book_rst || bid_en_reg),
            .we   (book_rst || bid_we_reg),
            .addr (port_addr),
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
            .en   (book_rst || ask_en_reg),
            .we   (book_rst || ask_we_reg),
            .addr (port_addr),
            .wdata(ask_row_data[slice*BANK_W+:BANK_W]),
            .rdata(rd_ask_row[bank*`OB_ROW_W+slice*BANK_W+:BANK_W])
        );
      end

      // SIDE STATES
      reg              state_en_reg;
      reg              state_we_reg;
      reg [ADDR_W-1:0] state_addr_reg;

      (* keep *)
      always @(posedge clk) begin
        if (book_rst) begin
          state_en_reg   <= WALK_SECOND;
          state_we_reg   <= WALK_SECOND;
          state_addr_reg <= SECOND_ROW[ADDR_W-1:0];
        end else begin
          state_en_reg   <= rd_here_early || state_we_early;
          state_we_reg   <= state_we_early;
          state_addr_reg <= addr_early;
        end
      end

      wire state_en = book_rst || state_en_reg;
      wire state_we = book_rst || state_we_reg;
      wire [ADDR_W-1:0] state_addr = book_rst ? {ADDR_W{1'b0}} : state_addr_reg;

      ob_ram_1rw #(
          .DEPTH   (`OB_ROW_DEPTH),
          .WIDTH   (`OB_SIDE_W),
          .ADDR_W  (ADDR_W),
          .AHEAD   (1),
          .ROW_COST(RAM_ROW_COST),
          .GROUP   (RAM_GROUP)
      ) u_bid_state (
          .clk  (clk),
          .en   (state_en),
          .we   (state_we),
          .addr (state_addr),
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
          .en   (state_en),
          .we   (state_we),
          .addr (state_addr),
          .wdata(ask_state_data),
          .rdata(rd_ask_state[bank*`OB_SIDE_W+:`OB_SIDE_W])
      );
    end
  endgenerate

endmodule
