// Message FIFO on two single-port RAM banks with a prefetch pair and an empty bypass.
module ob_msg_fifo #(
    parameter integer ADDR_W = 9,
    parameter integer WIDTH  = 220
) (
    input  wire             clk,
    input  wire             book_rst,
    input  wire             wr_valid,
    input  wire [WIDTH-1:0] wr_data,
    output wire             rd_valid,
    input  wire             rd_ready,
    output wire [WIDTH-1:0] rd_data,
    output wire [ ADDR_W:0] free
);

  localparam integer BANK_ADDR_W = ADDR_W - 1;
  localparam integer BANK_DEPTH = 1 << BANK_ADDR_W;
  localparam [ADDR_W:0] CAPACITY = {1'b1, {ADDR_W{1'b0}}};
  localparam [ADDR_W:0] COUNT_ONE = {{ADDR_W{1'b0}}, 1'b1};
  localparam [ADDR_W-1:0] PTR_ONE = {{(ADDR_W - 1) {1'b0}}, 1'b1};

  // STATE
  reg  [ADDR_W-1:0] wr_ptr_reg;
  reg  [ADDR_W-1:0] rd_ptr_reg;
  reg  [  ADDR_W:0] count_reg;  // entries held in the banks
  reg               fetch_reg;  // bank read issued last cycle
  reg               fetch_bank_reg;
  reg  [       1:0] pf_count_reg;
  reg  [ WIDTH-1:0] pf_head_reg;
  reg  [ WIDTH-1:0] pf_tail_reg;

  wire [ WIDTH-1:0] bank_rdata                                                       [0:1];

  // HEAD AND BYPASS
  wire              banks_empty = (count_reg == {(ADDR_W + 1) {1'b0}}) && !fetch_reg;
  wire              pf_any = pf_count_reg != 2'd0;
  wire              all_empty = banks_empty && !pf_any;

  assign rd_valid = pf_any || (wr_valid && all_empty);
  assign rd_data  = pf_any ? pf_head_reg : wr_data;

  wire pop = rd_valid && rd_ready;
  wire pop_pf = pop && pf_any;
  wire bypass = pop && !pf_any;
  wire [1:0] pf_left = pf_count_reg - {1'b0, pop_pf};

  // WRITE PLACEMENT
  // A beat goes straight to the prefetch pair while nothing older sits in
  // the banks, which saves the bank round trip after a short stall.
  wire store = wr_valid && !bypass;
  wire store_pf = store && banks_empty && (pf_left != 2'd2);
  wire store_bank = store && !store_pf;

  // BANK READ
  // The write of the cycle owns its bank, and a read of that bank waits one
  // cycle. Consecutive writes alternate banks, which bounds the wait.
  wire wr_bank = wr_ptr_reg[0];
  wire rd_bank = rd_ptr_reg[0];
  wire fetch_room = ({1'b0, pf_left} + {2'b00, fetch_reg}) < 3'd2;
  wire fetch = (count_reg != {(ADDR_W + 1) {1'b0}}) && fetch_room &&
               !(store_bank && (wr_bank == rd_bank));

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire bank_write = store_bank && (wr_bank == bank);
      wire bank_read = fetch && (rd_bank == bank);

      ob_ram_1rw #(
          .DEPTH (BANK_DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(BANK_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_write || bank_read),
          .we   (bank_write),
          .addr (bank_write ? wr_ptr_reg[ADDR_W-1:1] : rd_ptr_reg[ADDR_W-1:1]),
          .wdata(wr_data),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // PREFETCH PAIR
  wire             arrive = fetch_reg;
  wire             push = arrive || store_pf;
  wire [WIDTH-1:0] push_data = arrive ? bank_rdata[fetch_bank_reg] : wr_data;

  always @(posedge clk) begin
    if (pop_pf) begin
      pf_head_reg <= pf_tail_reg;
    end
    if (push) begin
      if (pf_left == 2'd0) begin
        pf_head_reg <= push_data;
      end else begin
        pf_tail_reg <= push_data;
      end
    end
  end

  // POINTERS AND COUNTS
  always @(posedge clk) begin
    if (book_rst) begin
      wr_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg <= {ADDR_W{1'b0}};
      count_reg <= {(ADDR_W + 1) {1'b0}};
      fetch_reg <= 1'b0;
      fetch_bank_reg <= 1'b0;
      pf_count_reg <= 2'd0;
    end else begin
      if (store_bank) begin
        wr_ptr_reg <= wr_ptr_reg + PTR_ONE;
      end
      if (fetch) begin
        rd_ptr_reg <= rd_ptr_reg + PTR_ONE;
      end
      if (store_bank && !fetch) begin
        count_reg <= count_reg + COUNT_ONE;
      end else if (fetch && !store_bank) begin
        count_reg <= count_reg - COUNT_ONE;
      end
      fetch_reg <= fetch;
      fetch_bank_reg <= rd_bank;
      pf_count_reg <= pf_left + {1'b0, push};
    end
  end

  assign free = CAPACITY - count_reg;

endmodule
