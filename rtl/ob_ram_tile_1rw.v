// Tiling of a single-port array onto the PDK's fakeram7 macros.
module ob_ram_tile_1rw #(
    parameter integer DEPTH    = 1024,
    parameter integer WIDTH    = 320,
    parameter integer ADDR_W   = 10,
    parameter integer AHEAD    = 0,
    parameter integer ROW_COST = 50,
    parameter integer GROUP    = 16
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // MACRO TABLE
  // Footprints are the macro outline plus the 2 um placement halo on every
  // side, in units of 0.01 um2, because the halo dominates for small macros.
  localparam integer KINDS = 9;

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        0, 1, 2, 3: kind_depth = 64;
        4: kind_depth = 128;
        5, 6, 7: kind_depth = 256;
        default: kind_depth = 2048;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        0: kind_width = 21;
        1: kind_width = 25;
        2: kind_width = 28;
        3: kind_width = 256;
        4: kind_width = 64;
        5: kind_width = 32;
        6: kind_width = 34;
        7: kind_width = 256;
        default: kind_width = 39;
      endcase
    end
  endfunction

  function integer kind_footprint;
    input integer kind;
    begin
      case (kind)
        0: kind_footprint = 14455;
        1: kind_footprint = 17110;
        2: kind_footprint = 18630;
        3: kind_footprint = 189230;
        4: kind_footprint = 53043;
        5: kind_footprint = 56856;
        6: kind_footprint = 59478;
        7: kind_footprint = 327800;
        default: kind_footprint = 415070;
      endcase
    end
  endfunction

  // MACRO CHOICE
  // Each extra row of macros is charged ROW_COST (0.5 um2 by default) per
  // data bit for the read mux and the write-data fan-out, so wide arrays
  // prefer deeper macros. A write data bit drives one macro pin per row.
  localparam integer MUX_COST = ROW_COST;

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
  wire [ADDR_W+MACRO_ADDR_W-1:0] wide_addr = {{MACRO_ADDR_W{1'b0}}, addr};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MACRO_ADDR_W-1:0] word_addr = wide_addr[MACRO_ADDR_W-1:0];
  wire [ROW_W-1:0] row_addr = wide_addr[MACRO_ADDR_W+:ROW_W];

  wire [PAD_W-1:0] pad_wdata;

  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign pad_wdata = {{(PAD_W - WIDTH) {1'b0}}, wdata};
    end else begin : g_exact
      assign pad_wdata = wdata;
    end
  endgenerate

  // PORT REGISTER GROUPS
  // With AHEAD every group of up to GROUP macros of one row has its own copy
  // of the port registers, to keep the fan-out of each register to a few
  // macro pins. Synthesis must not merge the copies.
  localparam integer GROUP_COLUMNS = (GROUP < COLUMNS) ? GROUP : COLUMNS;
  localparam integer GROUPS = (COLUMNS + GROUP_COLUMNS - 1) / GROUP_COLUMNS;

  // MACRO ARRAY
  wire [PAD_W-1:0] row_rdata[0:ROWS-1];

  genvar row;
  genvar group;
  genvar column;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam [ROW_W-1:0] ROW_INDEX = row;
      wire row_en = en && (row_addr == ROW_INDEX);

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire                    group_ce;
        wire                    group_we;
        wire [MACRO_ADDR_W-1:0] group_addr;

        if (AHEAD != 0) begin : g_ahead
          reg                    ce_reg;
          reg                    we_reg;
          reg [MACRO_ADDR_W-1:0] addr_reg;

          (* keep *)
          always @(posedge clk) begin
            ce_reg   <= row_en;
            we_reg   <= we;
            addr_reg <= word_addr;
          end

          assign group_ce   = ce_reg;
          assign group_we   = we_reg;
          assign group_addr = addr_reg;
        end else begin : g_direct
          assign group_ce   = row_en;
          assign group_we   = we;
          assign group_addr = word_addr;
        end

        for (
            column = group * GROUP_COLUMNS;
            column < COLUMNS && column < (group + 1) * GROUP_COLUMNS;
            column = column + 1
        ) begin : g_column
          ob_ram_tile_fakeram #(
              .KIND  (KIND),
              .ADDR_W(MACRO_ADDR_W),
              .WIDTH (MACRO_WIDTH)
          ) u_macro (
              .clk  (clk),
              .ce   (group_ce),
              .we   (group_we),
              .addr (group_addr),
              .wdata(pad_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  endgenerate

  // READ ROW SELECT
  // The row of the last read is held, so the output keeps the last read word
  // through writes and idle cycles exactly like the behavioral model. With
  // AHEAD the row moves one cycle after the controls, with the access.
  reg [ROW_W-1:0] read_row_reg;
  wire read_go;
  wire [ROW_W-1:0] read_row;

  generate
    if (AHEAD != 0) begin : g_read_ahead
      reg             read_go_reg;
      reg [ROW_W-1:0] read_row_next_reg;

      always @(posedge clk) begin
        read_go_reg       <= en && !we;
        read_row_next_reg <= row_addr;
      end

      assign read_go  = read_go_reg;
      assign read_row = read_row_next_reg;
    end else begin : g_read_direct
      assign read_go  = en && !we;
      assign read_row = row_addr;
    end
  endgenerate

  always @(posedge clk) begin
    if (read_go) begin
      read_row_reg <= read_row;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Pad bits of the last column are never read.
  wire [PAD_W-1:0] pad_rdata = row_rdata[read_row_reg];
  /* verilator lint_on UNUSEDSIGNAL */

  assign rdata = pad_rdata[WIDTH-1:0];

endmodule
