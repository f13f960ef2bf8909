// One fakeregfile macro chosen by kind, write mask fully set.
module ob_ram_tile_fakeregfile #(
    parameter integer KIND   = 2,
    parameter integer ADDR_W = 7,
    parameter integer WIDTH  = 64
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  wire [WIDTH-1:0] write_mask = {WIDTH{1'b1}};

  generate
    case (KIND)
      0: begin : g_kind
        fakeregfile_32x46 u_ram (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(rd_data),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (wr_data),
            .wmask_in (write_mask)
        );
      end
      1: begin : g_kind
        fakeregfile_64x64 u_ram (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(rd_data),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (wr_data),
            .wmask_in (write_mask)
        );
      end
      default:
      begin : g_kind
        fakeregfile_128x64 u_ram (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(rd_data),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (wr_data),
            .wmask_in (write_mask)
        );
      end
    endcase
  endgenerate

endmodule
