module tb_rank;

  localparam int N = 64;
  localparam int Log = 6;
  localparam int Vectors = 20000;

  logic clk = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Vectors + 1000) $fatal(1, "tb_rank: watchdog expired after %0d cycles", cycle);
  end

  // RANKERS UNDER TEST
  // One combinational, one registered at every step, one at a mix of steps.
  localparam logic [63:0] PipeAll = 64'hFFF;
  localparam logic [63:0] PipeMix = 64'h0A5;
  localparam int LatencyAll = 12;
  localparam int LatencyMix = 4;

  logic [N-1:0] bits;
  logic [N*Log-1:0] rank_comb, rank_all, rank_mix;
  logic [Log:0] total_comb, total_all, total_mix;

  ob_rank #(
      .N(N)
  ) u_comb (
      .clk      (clk),
      .in_bits  (bits),
      .out_rank (rank_comb),
      .out_total(total_comb)
  );

  ob_rank #(
      .N   (N),
      .PIPE(PipeAll)
  ) u_all (
      .clk      (clk),
      .in_bits  (bits),
      .out_rank (rank_all),
      .out_total(total_all)
  );

  ob_rank #(
      .N   (N),
      .PIPE(PipeMix)
  ) u_mix (
      .clk      (clk),
      .in_bits  (bits),
      .out_rank (rank_mix),
      .out_total(total_mix)
  );

  // MODEL
  function automatic logic [N*Log-1:0] ranks(logic [N-1:0] value);
    logic [N*Log-1:0] result = '0;
    int below = 0;
    for (int i = 0; i < N; i++) begin
      result[i*Log+:Log] = Log'(below);
      below += int'(value[i]);
    end
    return result;
  endfunction

  logic [N-1:0] history[$];
  int errors = 0;
  longint unsigned rng_state = 64'h0123_4567_89AB_CDEF;

  function automatic logic [N-1:0] next_bits();
    int unsigned style;
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    style = int'(rng_state % 4);
    case (style)
      0: return '0;
      1: return '1;
      2: return (64'd1 << (rng_state[13:8] % N)) - 1;
      default: return rng_state;
    endcase
  endfunction

  task automatic compare(string name, logic [N*Log-1:0] rank, logic [Log:0] total,
                         logic [N-1:0] value);
    if (rank !== ranks(value) || total !== (Log + 1)'($countones(value))) begin
      errors++;
      $display("ERROR tb_rank %s: bits %h rank %h total %0d", name, value, rank, total);
    end
  endtask

  initial begin
    bits = '0;
    for (int i = 0; i < Vectors; i++) begin
      @(negedge clk);
      if (history.size() >= LatencyAll) compare("all", rank_all, total_all, history[LatencyAll-1]);
      if (history.size() >= LatencyMix) compare("mix", rank_mix, total_mix, history[LatencyMix-1]);
      bits = next_bits();
      history.push_front(bits);
      if (history.size() > LatencyAll + 1) void'(history.pop_back());
      #1 compare("comb", rank_comb, total_comb, bits);
      if (errors > 20) $fatal(1, "tb_rank: too many errors");
    end
    if (errors != 0) $fatal(1, "tb_rank: FAIL with %0d errors", errors);
    $display("tb_rank: %0d vectors, PASS", Vectors);
    $finish;
  end

endmodule
