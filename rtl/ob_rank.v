// Bit-parallel binary-tree ranker with optional registers per sweep level.
module ob_rank #(
    parameter integer N    = 64,
    // Bit s registers sweep step s: steps 0 to LOG-1 are the upward sweep
    // from the leaves, steps LOG to 2*LOG-1 the downward sweep to them.
    parameter [63:0]  PIPE = 64'd0,
    // Derived from N and never set by the instance.
    parameter integer LOG  = $clog2(N)
) (
    // Unused when PIPE is zero, which leaves the ranker combinational.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire             clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    N-1:0] in_bits,
    output wire [N*LOG-1:0] out_rank,
    output wire [    LOG:0] out_total
);

  function integer pipes;
    input integer first;
    input integer last;
    integer step;
    begin
      pipes = 0;
      for (step = first; step <= last; step = step + 1) begin
        pipes = pipes + PIPE[step];
      end
    end
  endfunction

  genvar level;
  genvar node;

  // UPWARD SWEEP
  // Level l holds N >> l subtree counts of l + 1 bits each.
  generate
    for (level = 0; level <= LOG; level = level + 1) begin : g_up
      localparam integer NODES = N >> level;
      localparam integer CW = level + 1;
      wire [NODES*CW-1:0] count;

      if (level == 0) begin : g_leaf
        assign count = in_bits;
      end else begin : g_node
        wire [NODES*CW-1:0] sum;
        for (node = 0; node < NODES; node = node + 1) begin : g_add
          assign sum[node*CW+:CW] = {1'b0, g_up[level-1].count[2*node*(CW-1)+:CW-1]} +
              {1'b0, g_up[level-1].count[(2*node+1)*(CW-1)+:CW-1]};
        end
        if (PIPE[level-1]) begin : g_reg
          reg [NODES*CW-1:0] count_reg;
          always @(posedge clk) begin
            count_reg <= sum;
          end
          assign count = count_reg;
        end else begin : g_wire
          assign count = sum;
        end
      end
    end
  endgenerate

  // DOWNWARD SWEEP
  // The offset of a left child is its parent's, and a right child adds the
  // count of its left sibling, delayed to meet the offsets coming down.
  generate
    for (level = 0; level <= LOG; level = level + 1) begin : g_down
      localparam integer NODES = N >> level;
      localparam integer CW = level + 1;
      wire [NODES*LOG-1:0] offset;

      if (level == LOG) begin : g_root
        assign offset = {LOG{1'b0}};
      end else begin : g_node
        localparam integer DELAY = pipes(level, 2 * LOG - level - 2);
        wire [NODES/2*CW-1:0] early;
        wire [NODES/2*CW-1:0] left;
        wire [ NODES*LOG-1:0] sum;

        for (node = 0; node < NODES / 2; node = node + 1) begin : g_pick
          assign early[node*CW+:CW] = g_up[level].count[2*node*CW+:CW];
        end

        if (DELAY == 0) begin : g_now
          assign left = early;
        end else begin : g_late
          reg [NODES/2*CW-1:0] line_reg[0:DELAY-1];
          integer stage;
          always @(posedge clk) begin
            line_reg[0] <= early;
            for (stage = 1; stage < DELAY; stage = stage + 1) begin
              line_reg[stage] <= line_reg[stage-1];
            end
          end
          assign left = line_reg[DELAY-1];
        end

        for (node = 0; node < NODES; node = node + 1) begin : g_add
          if (node % 2 == 0) begin : g_left
            assign sum[node*LOG+:LOG] = g_down[level+1].offset[(node/2)*LOG+:LOG];
          end else begin : g_right
            wire [LOG-1:0] sibling = {{(LOG - CW) {1'b0}}, left[(node/2)*CW+:CW]};
            assign sum[node*LOG+:LOG] = g_down[level+1].offset[(node/2)*LOG+:LOG] + sibling;
          end
        end

        if (PIPE[2*LOG-level-1]) begin : g_reg
          reg [NODES*LOG-1:0] offset_reg;
          always @(posedge clk) begin
            offset_reg <= sum;
          end
          assign offset = offset_reg;
        end else begin : g_wire
          assign offset = sum;
        end
      end
    end
  endgenerate

  assign out_rank = g_down[0].offset;

  // TOTAL
  localparam integer TOTAL_DELAY = pipes(LOG, 2 * LOG - 1);

  generate
    if (TOTAL_DELAY == 0) begin : g_total_now
      assign out_total = g_up[LOG].count;
    end else begin : g_total_late
      reg [LOG:0] total_reg[0:TOTAL_DELAY-1];
      integer stage;
      always @(posedge clk) begin
        total_reg[0] <= g_up[LOG].count;
        for (stage = 1; stage < TOTAL_DELAY; stage = stage + 1) begin
          total_reg[stage] <= total_reg[stage-1];
        end
      end
      assign out_total = total_reg[TOTAL_DELAY-1];
    end
  endgenerate

endmodule
