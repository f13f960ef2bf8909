// Pinned subtract-then-add of one level or beyond field.
module ob_side_acc #(
    parameter integer W = 32
) (
    input  wire [W-1:0] in_base,
    input  wire [W-1:0] in_minus,
    input  wire [W-1:0] in_plus,
    output wire [W-1:0] out_value,
    output wire         out_under,
    output wire         out_over
);

  // The subtract is pinned at zero before the add. Both outcomes are formed
  // side by side so the path is one compare beside one three-input add.
  wire [W:0] total = {1'b0, in_base} - {1'b0, in_minus} + {1'b0, in_plus};

  assign out_under = in_base < in_minus;
  assign out_over  = ~out_under & total[W];
  assign out_value = out_under ? in_plus : out_over ? {W{1'b1}} : total[W-1:0];

endmodule
