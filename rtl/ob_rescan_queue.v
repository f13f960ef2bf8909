// Queue of sides waiting for a refill, one entry per side at most.
`include "ob_defs.vh"

module ob_rescan_queue (
    input  wire                  clk,
    input  wire                  book_rst,
    input  wire                  req0_valid,
    input  wire [`OB_INST_W-1:0] req0_inst,
    input  wire                  req0_side,
    input  wire                  req1_valid,
    input  wire [`OB_INST_W-1:0] req1_inst,
    input  wire                  req1_side,
    output wire                  head_valid,
    output wire [`OB_INST_W-1:0] head_inst,
    output wire                  head_side,
    input  wire                  head_pop,
    output wire [`OB_INST_W+1:0] waiting,
    output wire                  overflow
);

  // SIZES
  localparam integer INST_W = `OB_INST_W;
  localparam integer SIDE_W = INST_W + 1;  // {instrument, side}
  localparam integer SIDES = 2 * `OB_INST;
  localparam integer PTR_W = SIDE_W;
  localparam integer COUNT_W = SIDE_W + 1;
  localparam integer SKID = 4;
  localparam integer SKID_W = 3;

  // STATE
  reg [SIDES-1:0] pending_reg;
  reg [SIDE_W-1:0] skid_reg[0:SKID-1];
  reg [SKID_W-1:0] skid_count_reg;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] ram_count_reg;
  reg read_busy_reg;  // RAM read data due in this cycle
  reg head_valid_reg;
  reg [SIDE_W-1:0] head_reg;

  // NEW REQUESTS
  // A side already waiting or being served is not queued again. The two
  // buses carry different instruments in any one cycle.
  wire [SIDE_W-1:0] req0_key = {req0_inst, req0_side};
  wire [SIDE_W-1:0] req1_key = {req1_inst, req1_side};
  wire push0 = req0_valid && !pending_reg[req0_key];
  wire push1 = req1_valid && !pending_reg[req1_key];

  // SKID INTO THE RAM
  wire skid_any = (skid_count_reg != {SKID_W{1'b0}});
  wire ram_write = skid_any;
  wire ram_empty = (ram_count_reg == {COUNT_W{1'b0}});
  wire ram_read = !skid_any && !ram_empty && !read_busy_reg && !head_valid_reg;

  // The RAM word is padded to 32 bits, the wrapper's smallest width.
  localparam integer WORD_W = 32;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  ob_ram_1rw #(
      .DEPTH (SIDES),
      .WIDTH (WORD_W),
      .ADDR_W(PTR_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_write || ram_read),
      .we   (ram_write),
      .addr (ram_write ? wr_ptr_reg : rd_ptr_reg),
      .wdata({{(WORD_W - SIDE_W) {1'b0}}, skid_reg[0]}),
      .rdata(ram_rdata)
  );

  // SKID
  wire [SKID_W-1:0] skid_left = skid_count_reg - {{(SKID_W - 1) {1'b0}}, ram_write};
  integer slot;

  always @(posedge clk) begin
    for (slot = 0; slot < SKID; slot = slot + 1) begin
      if (push0 && (slot == {{(32 - SKID_W) {1'b0}}, skid_left})) begin
        skid_reg[slot] <= req0_key;
      end else if (push1 && (slot == {{(32 - SKID_W) {1'b0}}, skid_left} +
                             {{31{1'b0}}, push0})) begin
        skid_reg[slot] <= req1_key;
      end else if (ram_write && (slot + 1 < SKID)) begin
        skid_reg[slot] <= skid_reg[(slot+1)%SKID];
      end
    end
  end

  // POINTERS, HEAD AND PENDING
  always @(posedge clk) begin
    if (book_rst) begin
      pending_reg    <= {SIDES{1'b0}};
      skid_count_reg <= {SKID_W{1'b0}};
      wr_ptr_reg     <= {PTR_W{1'b0}};
      rd_ptr_reg     <= {PTR_W{1'b0}};
      ram_count_reg  <= {COUNT_W{1'b0}};
      read_busy_reg  <= 1'b0;
      head_valid_reg <= 1'b0;
      head_reg       <= {SIDE_W{1'b0}};
    end else begin
      skid_count_reg <= skid_left + {{(SKID_W - 1) {1'b0}}, push0} + {{(SKID_W - 1) {1'b0}}, push1};
      if (ram_write) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      ram_count_reg <= ram_count_reg + {{(COUNT_W - 1) {1'b0}}, ram_write} -
          {{(COUNT_W - 1) {1'b0}}, ram_read};
      read_busy_reg <= ram_read;
      if (read_busy_reg) begin
        head_valid_reg <= 1'b1;
        head_reg       <= ram_rdata[SIDE_W-1:0];
      end else if (head_pop) begin
        head_valid_reg <= 1'b0;
      end
      if (push0) begin
        pending_reg[req0_key] <= 1'b1;
      end
      if (push1) begin
        pending_reg[req1_key] <= 1'b1;
      end
      if (head_pop && head_valid_reg) begin
        pending_reg[head_reg] <= 1'b0;
      end
    end
  end

  // OUTPUTS
  assign head_valid = head_valid_reg;
  assign head_inst = head_reg[SIDE_W-1:1];
  assign head_side = head_reg[0];
  // Every side has one entry at most, so the sum fits.
  assign waiting = ram_count_reg + {{(COUNT_W - 1) {1'b0}}, head_valid_reg} +
      {{(COUNT_W - SKID_W) {1'b0}}, skid_count_reg};
  assign overflow = ({1'b0, skid_left} + {{SKID_W{1'b0}}, push0} + {{SKID_W{1'b0}}, push1}) >
      SKID[SKID_W:0];

endmodule
