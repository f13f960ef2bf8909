// Simulation models of the PDK's fakeram7 and fakeregfile macros for the gate-level check.

// ONE-PORT CORE
// Read data is registered and held until the next read, through writes and
// idle cycles, as the RAM wrappers assume. A word never written reads as X.
// An unknown enable, write enable or address corrupts the array and the
// read data.
module ob_gls_macro_1rw #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  reg     [WIDTH-1:0] mem  [0:DEPTH-1];
  integer             word;

  always @(posedge clk) begin
    if (ce_in === 1'b1 && ^{we_in, addr_in} !== 1'bx) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end else if (ce_in !== 1'b0) begin
      if (we_in !== 1'b0) begin
        for (word = 0; word < DEPTH; word = word + 1) begin
          mem[word] <= {WIDTH{1'bx}};
        end
      end
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule

// ONE-READ ONE-WRITE CORE
// A read and a write of one word at one edge return the old word.
module ob_gls_macro_1r1w #(
    parameter integer DEPTH  = 32,
    parameter integer WIDTH  = 46,
    parameter integer ADDR_W = 5
) (
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out,
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in
);

  reg     [WIDTH-1:0] mem  [0:DEPTH-1];
  integer             word;

  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        mem[word] <= {WIDTH{1'bx}};
      end
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= (^raddr_in === 1'bx) ? {WIDTH{1'bx}} : mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule

// FAKERAM7 MACROS
`define OB_GLS_FAKERAM(name, depth, width, addr_w)        \
module name (                                             \
    input  wire              clk,                         \
    input  wire              ce_in,                       \
    input  wire              we_in,                       \
    input  wire [addr_w-1:0] addr_in,                     \
    input  wire [ width-1:0] wd_in,                       \
    output wire [ width-1:0] rd_out                       \
);                                                        \
  ob_gls_macro_1rw #(                                     \
      .DEPTH (depth),                                     \
      .WIDTH (width),                                     \
      .ADDR_W(addr_w)                                     \
  ) u_core (                                              \
      .clk    (clk),                                      \
      .ce_in  (ce_in),                                    \
      .we_in  (we_in),                                    \
      .addr_in(addr_in),                                  \
      .wd_in  (wd_in),                                    \
      .rd_out (rd_out)                                    \
  );                                                      \
endmodule

`OB_GLS_FAKERAM(fakeram7_64x21, 64, 21, 6)
`OB_GLS_FAKERAM(fakeram7_64x25, 64, 25, 6)
`OB_GLS_FAKERAM(fakeram7_64x28, 64, 28, 6)
`OB_GLS_FAKERAM(fakeram7_64x256, 64, 256, 6)
`OB_GLS_FAKERAM(fakeram7_128x64, 128, 64, 7)
`OB_GLS_FAKERAM(fakeram7_256x32, 256, 32, 8)
`OB_GLS_FAKERAM(fakeram7_256x34, 256, 34, 8)
`OB_GLS_FAKERAM(fakeram7_256x256, 256, 256, 8)
`OB_GLS_FAKERAM(fakeram7_2048x39, 2048, 39, 11)

// FAKEREGFILE MACROS
`define OB_GLS_FAKEREGFILE(name, depth, width, addr_w)    \
module name (                                             \
    input  wire              rclk,                        \
    input  wire              wclk,                        \
    input  wire              ren_in,                      \
    input  wire [addr_w-1:0] raddr_in,                    \
    output wire [ width-1:0] rdata_out,                   \
    input  wire              wen_in,                      \
    input  wire [addr_w-1:0] waddr_in,                    \
    input  wire [ width-1:0] wdata_in,                    \
    input  wire [ width-1:0] wmask_in                     \
);                                                        \
  ob_gls_macro_1r1w #(                                    \
      .DEPTH (depth),                                     \
      .WIDTH (width),                                     \
      .ADDR_W(addr_w)                                     \
  ) u_core (                                              \
      .rclk     (rclk),                                   \
      .ren_in   (ren_in),                                 \
      .raddr_in (raddr_in),                               \
      .rdata_out(rdata_out),                              \
      .wclk     (wclk),                                   \
      .wen_in   (wen_in),                                 \
      .waddr_in (waddr_in),                               \
      .wdata_in (wdata_in),                               \
      .wmask_in (wmask_in)                                \
  );                                                      \
endmodule

`OB_GLS_FAKEREGFILE(fakeregfile_32x46, 32, 46, 5)
`OB_GLS_FAKEREGFILE(fakeregfile_64x64, 64, 64, 6)
`OB_GLS_FAKEREGFILE(fakeregfile_128x64, 128, 64, 7)

`undef OB_GLS_FAKERAM
`undef OB_GLS_FAKEREGFILE
