// Rounds of the keyed order-table hash, without registers.
module ob_hash #(
    parameter integer FIRST_ROUND = 0,
    parameter integer ROUNDS      = 6
) (
    input  wire [127:0] key,
    input  wire [ 63:0] l_in,
    input  wire [ 63:0] r_in,
    output wire [ 63:0] l_out,
    output wire [ 63:0] r_out
);

  localparam [63:0] GOLDEN = 64'h9E37_79B9_7F4A_7C15;

  wire [63:0] key_even = key[63:0] ^ GOLDEN;
  wire [63:0] key_odd = key[127:64] ^ GOLDEN;

  wire [63:0] l_chain[0:ROUNDS];
  wire [63:0] r_chain[0:ROUNDS];

  assign l_chain[0] = l_in;
  assign r_chain[0] = r_in;

  genvar step;
  generate
    for (step = 0; step < ROUNDS; step = step + 1) begin : g_round
      localparam integer ROUND = FIRST_ROUND + step;
      localparam integer BACK = (64 - ROUND) % 64;

      wire [63:0] left = l_chain[step];
      wire [63:0] base = ((ROUND % 2) == 0) ? key_even : key_odd;
      wire [63:0] round_key = (base << ROUND) | (base >> BACK);
      wire [63:0] mix = ({left[62:0], left[63]} & {left[55:0], left[63:56]}) ^
                        {left[61:0], left[63:62]};

      assign l_chain[step+1] = r_chain[step] ^ mix ^ round_key;
      assign r_chain[step+1] = left;
    end
  endgenerate

  assign l_out = l_chain[ROUNDS];
  assign r_out = r_chain[ROUNDS];

endmodule
