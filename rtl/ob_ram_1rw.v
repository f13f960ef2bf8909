// Single-port RAM wrapper with registered read data.
module ob_ram_1rw #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

`ifdef SYNTHESIS
  // MACRO OR FLOP MAPPING
  // The flow refuses behavioral arrays above this size.
  localparam integer FLOP_BITS = 4096;

  // The macro must hold its read data from one read to the next, through
  // writes and idle cycles.
  generate
    if (DEPTH * WIDTH > FLOP_BITS) begin : g_macro
      wire [WIDTH-1:0] tile_rdata;

      ob_ram_tile_1rw #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_tiles (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(tile_rdata)
      );

      always @* begin
        rdata = tile_rdata;
      end
    end else begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata <= mem[addr];
          end
        end
      end
    end
  endgenerate

`else
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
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
      rdata[chunk+:32] = $random;
    end
  end
`endif

endmodule
