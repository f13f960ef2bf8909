// Tiling of a one-read one-write array onto the PDK's fakeregfile macros.
module ob_ram_tile_1r1w #(
    parameter integer DEPTH  = 2048,
    parameter integer WIDTH  = 256,
    parameter integer ADDR_W = 11
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  // MACRO TABLE
  // Footprints are the macro outline plus the 2 um placement halo on every
  // side, in units of 0.01 um2.
  localparam integer KINDS = 3;

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        0: kind_depth = 32;
        1: kind_depth = 64;
        default: kind_depth = 128;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        0: kind_width = 46;
        default: kind_width = 64;
      endcase
    end
  endfunction

  function integer kind_footprint;
    input integer kind;
    begin
      case (kind)
        0: kind_footprint = 20966;
        1: kind_footprint = 39552;
        default: kind_footprint = 46474;
      endcase
    end
  endfunction

  // MACRO CHOICE
  // Each extra row of macros is charged 0.5 um2 per data bit for the read
  // mux and the write-data fan-out.
  localparam integer MUX_COST = 50;

  function integer tile_cost;
    input integer kind;
    integer rows;
    integer columns;
    begin
      rows = (DEPTH + kind_depth(kind) - 1) / kind_depth(kind);
      columns = (WIDTH + kind_width(kind) - 1) / kind_width(kind);
      tile_cost = rows * columns * kind_footprint(kind) + (rows - 1) * WIDTH * MUX_COST;
    end
  endfunction

  function integer best_kind;
    input integer unused;
    integer kind;
    begin
      best_kind = 0;
      for (kind = 1; kind < KINDS; kind = kind + 1) begin
        if (tile_cost(kind) < tile_cost(best_kind)) begin
          best_kind = kind;
        end
      end
    end
  endfunction

  localparam integer KIND = best_kind(0);
  localparam integer MACRO_DEPTH = kind_depth(KIND);
  localparam integer MACRO_WIDTH = kind_width(KIND);
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer PAD_W = COLUMNS * MACRO_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // ADDRESS SPLIT
  /* verilator lint_off UNUSEDSIGNAL */
  // Zero extension covers arrays shallower than one macro.
  wire [ADDR_W+MACRO_ADDR_W-1:0] wide_rd_addr = {{MACRO_ADDR_W{1'b0}}, rd_addr};
  wire [ADDR_W+MACRO_ADDR_W-1:0] wide_wr_addr = {{MACRO_ADDR_W{1'b0}}, wr_addr};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MACRO_ADDR_W-1:0] rd_word = wide_rd_addr[MACRO_ADDR_W-1:0];
  wire [MACRO_ADDR_W-1:0] wr_word = wide_wr_addr[MACRO_ADDR_W-1:0];
  wire [ROW_W-1:0] rd_row = wide_rd_addr[MACRO_ADDR_W+:ROW_W];
  wire [ROW_W-1:0] wr_row = wide_wr_addr[MACRO_ADDR_W+:ROW_W];

  wire [PAD_W-1:0] pad_wr_data;

  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign pad_wr_data = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
    end else begin : g_exact
      assign pad_wr_data = wr_data;
    end
  endgenerate

  // MACRO ARRAY
  wire [PAD_W-1:0] row_rd_data[0:ROWS-1];

  genvar row;
  genvar column;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam [ROW_W-1:0] ROW_INDEX = row;
      wire row_rd_en = rd_en && (rd_row == ROW_INDEX);
      wire row_wr_en = wr_en && (wr_row == ROW_INDEX);

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        ob_ram_tile_fakeregfile #(
            .KIND  (KIND),
            .ADDR_W(MACRO_ADDR_W),
            .WIDTH (MACRO_WIDTH)
        ) u_macro (
            .clk    (clk),
            .rd_en  (row_rd_en),
            .rd_addr(rd_word),
            .rd_data(row_rd_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wr_en  (row_wr_en),
            .wr_addr(wr_word),
            .wr_data(pad_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  endgenerate

  // READ ROW SELECT
  reg [ROW_W-1:0] read_row_reg;

  always @(posedge clk) begin
    if (rd_en) begin
      read_row_reg <= rd_row;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Pad bits of the last column are never read.
  wire [PAD_W-1:0] pad_rd_data = row_rd_data[read_row_reg];
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_data = pad_rd_data[WIDTH-1:0];

endmodule
