// Single-port RAM wrapper with registered read data.
module ob_ram_1rw #(
    parameter integer DEPTH    = 64,
    parameter integer WIDTH    = 32,
    parameter integer ADDR_W   = 6,
    parameter integer AHEAD    = 0,   // en, we and addr given one cycle before the access
    // The tiling parameters apply to the macro view only.
    /* verilator lint_off UNUSEDPARAM */
    parameter integer ROW_COST = 50,  // tiling charge per data bit and extra macro row
    parameter integer GROUP    = 16   // macros per copy of the port registers
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

  // PORT REGISTERS
  // With AHEAD the controls are registered here, so the access happens one
  // cycle after they are given. The macro tiling keeps its own copies.
  wire              port_en;
  wire              port_we;
  wire [ADDR_W-1:0] port_addr;

  generate
    if (AHEAD != 0) begin : g_ahead
      reg              en_reg;
      reg              we_reg;
      reg [ADDR_W-1:0] addr_reg;

      always @(posedge clk) begin
        en_reg   <= en;
        we_reg   <= we;
        addr_reg <= addr;
      end

      assign port_en   = en_reg;
      assign port_we   = we_reg;
      assign port_addr = addr_reg;
    end else begin : g_direct
      assign port_en   = en;
      assign port_we   = we;
      assign port_addr = addr;
    end
  endgenerate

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
          .DEPTH   (DEPTH),
          .WIDTH   (WIDTH),
          .ADDR_W  (ADDR_W),
          .AHEAD   (AHEAD),
          .ROW_COST(ROW_COST),
          .GROUP   (GROUP)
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
        if (port_en) begin
          if (port_we) begin
            mem[port_addr] <= wdata;
          end else begin
            rdata <= mem[port_addr];
          end
        end
      end
    end
  endgenerate

`else
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (port_en) begin
      if (port_we) begin
        mem[port_addr] <= wdata;
      end else begin
        rdata <= mem[port_addr];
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
