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

  // Every pair of row slices gets its own copy of the port registers. A slice
  // is up to eight macros, so no copy drives more than about 16 macro pins.
  // The copies are marked keep because synthesis would merge them otherwise.
  localparam integer GROUP_SLICES = 2;
  localparam integer GROUPS = (`OB_ROW_BANKS + GROUP_SLICES - 1) / GROUP_SLICES;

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

  // Init state of the next cycle, for the early port registers
  wire init_busy_next = init_busy_reg && !init_last;
  wire [ADDR_W-1:0] init_addr_next = init_addr_reg + 1'b1;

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
  // The port controls are registered one cycle ahead from the requests of the
  // next cycle, so the phase bit reaches no macro pin. A book reset loads the
  // first init write directly.
  genvar bank;
  genvar group;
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

      // ROW SLICE GROUPS
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        reg              bid_en_reg;
        reg              bid_we_reg;
        reg [ADDR_W-1:0] bid_addr_reg;
        reg              ask_en_reg;
        reg              ask_we_reg;
        reg [ADDR_W-1:0] ask_addr_reg;

        (* keep *)
        always @(posedge clk) begin
          if (book_rst) begin
            bid_en_reg   <= 1'b1;
            bid_we_reg   <= 1'b1;
            bid_addr_reg <= {ADDR_W{1'b0}};
            ask_en_reg   <= 1'b1;
            ask_we_reg   <= 1'b1;
            ask_addr_reg <= {ADDR_W{1'b0}};
          end else begin
            bid_en_reg   <= rd_here_next || bid_row_we_next;
            bid_we_reg   <= bid_row_we_next;
            bid_addr_reg <= addr_next;
            ask_en_reg   <= rd_here_next || ask_row_we_next;
            ask_we_reg   <= ask_row_we_next;
            ask_addr_reg <= addr_next;
          end
        end

        for (
            slice = group * GROUP_SLICES;
            slice < `OB_ROW_BANKS && slice < (group + 1) * GROUP_SLICES;
            slice = slice + 1
        ) begin : g_slice
          ob_ram_1rw #(
              .DEPTH (`OB_ROW_DEPTH),
              .WIDTH (BANK_W),
              .ADDR_W(ADDR_W)
          ) u_bid_row (
              .clk  (clk),
              .en   (bid_en_reg),
              .we   (bid_we_reg),
              .addr (bid_addr_reg),
              .wdata(bid_row_data[slice*BANK_W+:BANK_W]),
              .rdata(rd_bid_row[bank*`OB_ROW_W+slice*BANK_W+:BANK_W])
          );

          ob_ram_1rw #(
              .DEPTH (`OB_ROW_DEPTH),
              .WIDTH (BANK_W),
              .ADDR_W(ADDR_W)
          ) u_ask_row (
              .clk  (clk),
              .en   (ask_en_reg),
              .we   (ask_we_reg),
              .addr (ask_addr_reg),
              .wdata(ask_row_data[slice*BANK_W+:BANK_W]),
              .rdata(rd_ask_row[bank*`OB_ROW_W+slice*BANK_W+:BANK_W])
          );
        end
      end

      // SIDE STATES
      reg              bid_state_en_reg;
      reg              bid_state_we_reg;
      reg [ADDR_W-1:0] bid_state_addr_reg;
      reg              ask_state_en_reg;
      reg              ask_state_we_reg;
      reg [ADDR_W-1:0] ask_state_addr_reg;

      (* keep *)
      always @(posedge clk) begin
        if (book_rst) begin
          bid_state_en_reg   <= 1'b1;
          bid_state_we_reg   <= 1'b1;
          bid_state_addr_reg <= {ADDR_W{1'b0}};
          ask_state_en_reg   <= 1'b1;
          ask_state_we_reg   <= 1'b1;
          ask_state_addr_reg <= {ADDR_W{1'b0}};
        end else begin
          bid_state_en_reg   <= rd_here_next || state_we_next;
          bid_state_we_reg   <= state_we_next;
          bid_state_addr_reg <= addr_next;
          ask_state_en_reg   <= rd_here_next || state_we_next;
          ask_state_we_reg   <= state_we_next;
          ask_state_addr_reg <= addr_next;
        end
      end

      ob_ram_1rw #(
          .DEPTH (`OB_ROW_DEPTH),
          .WIDTH (`OB_SIDE_W),
          .ADDR_W(ADDR_W)
      ) u_bid_state (
          .clk  (clk),
          .en   (bid_state_en_reg),
          .we   (bid_state_we_reg),
          .addr (bid_state_addr_reg),
          .wdata(bid_state_data),
          .rdata(rd_bid_state[bank*`OB_SIDE_W+:`OB_SIDE_W])
      );

      ob_ram_1rw #(
          .DEPTH (`OB_ROW_DEPTH),
          .WIDTH (`OB_SIDE_W),
          .ADDR_W(ADDR_W)
      ) u_ask_state (
          .clk  (clk),
          .en   (ask_state_en_reg),
          .we   (ask_state_we_reg),
          .addr (ask_state_addr_reg),
          .wdata(ask_state_data),
          .rdata(rd_ask_state[bank*`OB_SIDE_W+:`OB_SIDE_W])
      );
    end
  endgenerate

endmodule
