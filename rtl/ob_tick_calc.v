// Tick-size constants for the multiply-and-compare tick check.
`include "ob_defs.vh"

module ob_tick_calc (
    input  wire        clk,
    input  wire        book_rst,
    input  wire        start,
    input  wire [31:0] tick,
    output wire        busy,
    output wire        done,
    output wire [ 4:0] shift,
    output wire [31:0] inv,
    output wire [31:0] limit
);

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_NORM = 2'd1;
  localparam [1:0] S_LOOP = 2'd2;
  localparam [1:0] S_DONE = 2'd3;
  localparam [4:0] LAST_STEP = 5'd31;

  reg [ 1:0] state_reg;
  reg [ 1:0] state_next;
  reg [ 4:0] step_reg;
  reg [ 4:0] step_next;
  reg [31:0] tick_reg;
  reg [31:0] tick_next;
  reg [ 4:0] shift_reg;
  reg [ 4:0] shift_next;
  reg [31:0] odd_reg;  // odd part of the tick
  reg [31:0] odd_next;
  reg [31:0] residue_reg;  // (1 - odd * inv) / 2^step
  reg [31:0] residue_next;
  reg [31:0] inv_reg;
  reg [31:0] inv_next;
  reg [31:0] remainder_reg;
  reg [31:0] remainder_next;
  reg [31:0] quotient_reg;
  reg [31:0] quotient_next;

  // TRAILING ZEROS
  reg [ 4:0] zeros;
  integer    bit_index;
  always @* begin
    zeros = 5'd0;
    for (bit_index = 31; bit_index >= 0; bit_index = bit_index - 1) begin
      if (tick_reg[bit_index]) begin
        zeros = bit_index[4:0];
      end
    end
  end

  // ONE STEP OF EACH LOOP
  // The inverse is lifted one bit per step: the residue's low bit is the
  // next bit of inv, because the odd part is odd.
  wire        inv_bit = residue_reg[0];
  wire [31:0] residue_sub = residue_reg - (inv_bit ? odd_reg : 32'd0);

  // The dividend is 2^32-1, so a one is shifted into the remainder each step.
  wire [32:0] trial = {remainder_reg, 1'b1};
  wire [32:0] trial_sub = trial - {1'b0, odd_reg};
  wire        quotient_bit = !trial_sub[32];

  always @* begin
    state_next = state_reg;
    step_next = step_reg;
    tick_next = tick_reg;
    shift_next = shift_reg;
    odd_next = odd_reg;
    residue_next = residue_reg;
    inv_next = inv_reg;
    remainder_next = remainder_reg;
    quotient_next = quotient_reg;

    case (state_reg)
      S_IDLE: begin
        if (start) begin
          tick_next  = tick;
          state_next = S_NORM;
        end
      end

      S_NORM: begin
        shift_next = zeros;
        odd_next = tick_reg >> zeros;
        residue_next = 32'd1;
        inv_next = 32'd0;
        remainder_next = 32'd0;
        quotient_next = 32'd0;
        step_next = 5'd0;
        state_next = S_LOOP;
      end

      S_LOOP: begin
        inv_next = {inv_bit, inv_reg[31:1]};
        residue_next = residue_sub >> 1;
        remainder_next = quotient_bit ? trial_sub[31:0] : trial[31:0];
        quotient_next = {quotient_reg[30:0], quotient_bit};
        step_next = step_reg + 5'd1;
        if (step_reg == LAST_STEP) begin
          state_next = S_DONE;
        end
      end

      default: begin
        state_next = S_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (book_rst) begin
      state_reg <= S_IDLE;
      step_reg  <= 5'd0;
    end else begin
      state_reg <= state_next;
      step_reg  <= step_next;
    end
  end

  // DATAPATH
  always @(posedge clk) begin
    tick_reg <= tick_next;
    shift_reg <= shift_next;
    odd_reg <= odd_next;
    residue_reg <= residue_next;
    inv_reg <= inv_next;
    remainder_reg <= remainder_next;
    quotient_reg <= quotient_next;
  end

  assign busy  = state_reg != S_IDLE;
  assign done  = state_reg == S_DONE;
  assign shift = shift_reg;
  assign inv   = inv_reg;
  assign limit = quotient_reg;

endmodule
