// First-free daisy-chain concentrator with a log-depth carry.
module ob_daisy #(
    parameter integer WIDTH   = 16,
    parameter integer INDEX_W = 4
) (
    input  wire [  WIDTH-1:0] req,
    output reg  [  WIDTH-1:0] grant,
    output reg  [INDEX_W-1:0] index,
    output wire               any
);

  // The chain carry into bit i is the OR of every request below i. It is
  // formed as a parallel prefix so that a 256-entry chain stays within a cycle.
  reg [WIDTH-1:0] upto;  // OR of req[i:0]
  integer span;
  integer bit_index;

  // PREFIX CARRY
  always @* begin
    upto = req;
    for (span = 1; span < WIDTH; span = span * 2) begin
      upto = upto | (upto << span);
    end
  end

  // GRANT AND INDEX
  always @* begin
    grant = req & ~(upto << 1);
    index = {INDEX_W{1'b0}};
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      if (grant[bit_index]) begin
        index = index | bit_index[INDEX_W-1:0];
      end
    end
  end

  assign any = upto[WIDTH-1];

endmodule
