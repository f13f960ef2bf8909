// Reads one entry of a field held as bit planes, bit b of entry i at b*ENTRIES+i.
module ob_plane_pick #(
    parameter integer ENTRIES = 2,
    parameter integer INDEX_W = 1,
    parameter integer WIDTH   = 1
) (
    input  wire [WIDTH*ENTRIES-1:0] planes,
    input  wire [      INDEX_W-1:0] index,
    output reg  [        WIDTH-1:0] value
);

  wire [31:0] index_wide = {{(32 - INDEX_W) {1'b0}}, index};
  integer plane;

  always @* begin
    for (plane = 0; plane < WIDTH; plane = plane + 1) begin
      value[plane] = planes[plane*ENTRIES+index_wide];
    end
  end

endmodule
