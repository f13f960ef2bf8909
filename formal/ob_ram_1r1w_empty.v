// Stand-in for the 1R1W RAM wrapper in proofs that show its data is never read.
module ob_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  // The proof asserts that no read data reaches a register it checks, so
  // the stored words are left out and the read returns zero.
  assign rd_data = {WIDTH{1'b0}};

endmodule
