// Message FIFO on two single-port RAM banks with write stashes, a prefetch queue and an empty bypass.
module ob_msg_fifo #(
    parameter integer ADDR_W = 9,
    parameter integer WIDTH  = 220
) (
    input  wire              clk,
    input  wire              book_rst,
    input  wire              wr_valid,
    input  wire [ WIDTH-1:0] wr_data,
    output wire              rd_valid,
    input  wire              rd_ready,
    output wire [ WIDTH-1:0] rd_data,
    output wire [  ADDR_W:0] free,
    output wire [ADDR_W+1:0] level
);

  localparam integer BANK_ADDR_W = ADDR_W - 1;
  localparam integer BANK_DEPTH = 1 << BANK_ADDR_W;
  localparam integer PREFETCH = 3;
  localparam [ADDR_W:0] CAPACITY = {1'b1, {ADDR_W{1'b0}}};
  localparam [ADDR_W:0] COUNT_ONE = {{ADDR_W{1'b0}}, 1'b1};
  localparam [ADDR_W:0] COUNT_ZERO = {(ADDR_W + 1) {1'b0}};
  localparam [ADDR_W-1:0] PTR_ONE = {{(ADDR_W - 1) {1'b0}}, 1'b1};
  localparam [1:0] PF_FULL = PREFETCH[1:0];

  // STATE
  reg  [     ADDR_W-1:0] wr_ptr_reg;
  reg  [     ADDR_W-1:0] rd_ptr_reg;
  reg  [       ADDR_W:0] count_reg;  // entries in the banks and stashes
  reg                    fetch_reg;  // bank read issued last cycle
  reg                    fetch_bank_reg;
  reg  [            1:0] pf_count_reg;
  reg  [      WIDTH-1:0] pf_data_reg                                           [0:PREFETCH-1];
  reg  [            1:0] stash_valid_reg;
  reg  [BANK_ADDR_W-1:0] stash_addr_reg                                        [         0:1];
  reg  [      WIDTH-1:0] stash_data_reg                                        [         0:1];

  wire [      WIDTH-1:0] bank_rdata                                            [         0:1];

  // HEAD AND BYPASS
  wire                   banks_empty = (count_reg == COUNT_ZERO) && !fetch_reg;
  wire                   pf_any = pf_count_reg != 2'd0;
  wire                   all_empty = banks_empty && !pf_any;

  assign rd_valid = pf_any || (wr_valid && all_empty);
  assign rd_data  = pf_any ? pf_data_reg[0] : wr_data;

  wire pop = rd_valid && rd_ready;
  wire pop_pf = pop && pf_any;
  wire bypass = pop && !pf_any;

  // WRITE PLACEMENT
  // A beat goes straight to the prefetch queue while nothing older sits in
  // the banks, or behind the last bank entry in the cycle its read arrives.
  // Without the second case, beats two cycles apart each find the read of
  // the one before in flight and keep to the bank path after any backlog.
  // The choice ignores the pop of this cycle, so the bank write enables
  // never wait for the check stage.
  wire pf_room = pf_count_reg != PF_FULL;
  wire pf_two = pf_count_reg < 2'd2;
  wire store_behind = wr_valid && (count_reg == COUNT_ZERO) && fetch_reg && pf_two;
  wire store_bank = wr_valid && !(banks_empty && pf_room) && !store_behind;
  wire store_pf = wr_valid && ((banks_empty && pf_room && !bypass) || store_behind);

  // BANK READ
  // Reads come from registered state only and take the port ahead of a
  // write. A write that meets a read of its bank waits one cycle in that
  // bank's stash. The next read goes to the other bank and the next write
  // too, so the stash always drains in the following cycle.
  wire wr_bank = wr_ptr_reg[0];
  wire rd_bank = rd_ptr_reg[0];
  wire fetch = (count_reg != COUNT_ZERO) && ({1'b0, pf_count_reg} + {2'b00, fetch_reg} < 3'd3);

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire bank_read = fetch && (rd_bank == bank);
      wire bank_drain = stash_valid_reg[bank];
      wire bank_store = store_bank && (wr_bank == bank);
      wire bank_stash = bank_store && bank_read;
      wire bank_we = bank_drain || (bank_store && !bank_read);

      ob_ram_1rw #(
          .DEPTH (BANK_DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(BANK_ADDR_W)
      ) u_ram (
          .clk(clk),
          .en(bank_read || bank_we),
          .we(bank_we),
          .addr (bank_read ? rd_ptr_reg[ADDR_W-1:1] :
                 bank_drain ? stash_addr_reg[bank] : wr_ptr_reg[ADDR_W-1:1]),
          .wdata(bank_drain ? stash_data_reg[bank] : wr_data),
          .rdata(bank_rdata[bank])
      );

      always @(posedge clk) begin
        if (book_rst) begin
          stash_valid_reg[bank] <= 1'b0;
        end else begin
          stash_valid_reg[bank] <= bank_stash;
        end
      end

      always @(posedge clk) begin
        if (bank_stash) begin
          stash_addr_reg[bank] <= wr_ptr_reg[ADDR_W-1:1];
          stash_data_reg[bank] <= wr_data;
        end
      end
    end
  endgenerate

  // PREFETCH QUEUE
  // At most one push per cycle, because a fetch in flight keeps the beat
  // out of the queue.
  wire                arrive = fetch_reg;
  wire                push = arrive || store_pf;
  wire    [WIDTH-1:0] push_data = arrive ? bank_rdata[fetch_bank_reg] : wr_data;
  wire    [      1:0] pf_left = pf_count_reg - {1'b0, pop_pf};
  wire                push_two = arrive && store_pf;
  wire    [      1:0] pf_after = pf_left + {1'b0, push};

  integer             slot;
  always @(posedge clk) begin
    for (slot = 0; slot < PREFETCH; slot = slot + 1) begin
      if (push && (pf_left == slot[1:0])) begin
        pf_data_reg[slot] <= push_data;
      end else if (push_two && (pf_after == slot[1:0])) begin
        pf_data_reg[slot] <= wr_data;
      end else if (pop_pf && (slot + 1 < PREFETCH)) begin
        pf_data_reg[slot] <= pf_data_reg[(slot+1)%PREFETCH];
      end
    end
  end

  // POINTERS AND COUNTS
  always @(posedge clk) begin
    if (book_rst) begin
      wr_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg <= {ADDR_W{1'b0}};
      count_reg <= COUNT_ZERO;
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
      pf_count_reg <= pf_after + {1'b0, push_two};
    end
  end

  assign free = CAPACITY - count_reg;
  assign level = {1'b0, count_reg} + {{ADDR_W{1'b0}}, pf_count_reg} +
                 {{(ADDR_W + 1) {1'b0}}, fetch_reg};

endmodule
