// One fakeram7 macro chosen by kind.
module ob_ram_tile_fakeram #(
    parameter integer KIND   = 5,
    parameter integer ADDR_W = 8,
    parameter integer WIDTH  = 32
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  generate
    case (KIND)
      0: begin : g_kind
        fakeram7_64x21 u_ram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      1: begin : g_kind
        fakeram7_64x25 u_ram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      2: begin : g_kind
        fakeram7_64x28 u_ram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      3: begin : g_kind
        fakeram7_64x256 u_ram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      4: begin : g_kind
        fakeram7_128x64 u_ram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      5: begin : g_kind
        fakeram7_256x32 u_ram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      6: begin : g_kind
        fakeram7_256x34 u_ram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      7: begin : g_kind
        fakeram7_256x256 u_ram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      default:
      begin : g_kind
        fakeram7_2048x39 u_ram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
    endcase
  endgenerate

endmodule
