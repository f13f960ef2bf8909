// Two-port RAM wrapper, one read and one write port, read before write.
module ob_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

`ifdef SYNTHESIS
  // MACRO OR FLOP MAPPING
  // The flow refuses behavioral arrays above this size.
  localparam integer FLOP_BITS = 4096;

  // The macro must hold its read data from one read to the next.
  generate
    if (DEPTH * WIDTH > FLOP_BITS) begin : g_macro
      wire [WIDTH-1:0] tile_rd_data;

      ob_ram_tile_1r1w #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_tiles (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(tile_rd_data),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );

      always @* begin
        rd_data = tile_rd_data;
      end
    end else begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data <= mem[rd_addr];
        end
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end
    end
  endgenerate

`else
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  // RANDOM CONTENTS AT TIME ZERO
  integer word;
  integer chunk;
  initial begin
    for (word = 0; word < DEPTH; word = word + 1) begin
      for (chunk = 0; chunk < WIDTH; chunk = chunk + 32) begin
        mem[word][chunk+:32] = $random;
      end
    end
    for (chunk = 0; chunk < WIDTH; chunk = chunk + 32) begin
      rd_data[chunk+:32] = $random;
    end
  end
`endif

endmodule
