// Overflow CAM of order-table slots held in flops.
`include "ob_defs.vh"

module ob_cam (
    input  wire                           clk,
    input  wire                           book_rst,
    input  wire [            `OB_SLOT_ID] look_id,
    input  wire [          `OB_SLOT_INST] look_inst,
    input  wire [           `OB_SLOT_INC] look_inc,
    output wire                           hit_any,
    output reg  [          `OB_CAM_W-1:0] hit_index,
    output reg  [         `OB_SLOT_W-1:0] hit_slot,
    output wire                           free_any,
    output wire [          `OB_CAM_W-1:0] free_index,
    input  wire                           wr_valid,
    input  wire [          `OB_CAM_W-1:0] wr_index,
    input  wire [         `OB_SLOT_W-1:0] wr_slot,
    input  wire                           kill_valid,
    input  wire [          `OB_SLOT_INST] kill_inst,
    input  wire [                    7:0] rd_row,
    output reg  [`OB_WAYS*`OB_SLOT_W-1:0] rd_image,
    output wire [            `OB_CAM_W:0] used
);

  localparam integer ENTRIES = `OB_CAM;
  localparam integer INDEX_W = `OB_CAM_W;
  localparam integer SLOT_W = `OB_SLOT_W;
  localparam integer WAYS = `OB_WAYS;

  // BANKS
  // Each bank holds one read row of entries, so ABC maps one bank and the
  // reductions across the banks rather than the whole CAM flat.
  localparam integer SIZE = (ENTRIES > WAYS) ? WAYS : ENTRIES;
  localparam integer BANKS = ENTRIES / SIZE;
  localparam integer LOCAL_W = (ENTRIES > WAYS) ? `OB_WAY_W : INDEX_W;
  localparam integer BANK_W = (BANKS > 1) ? INDEX_W - LOCAL_W : 1;

  wire [BANKS-1:0] bank_hit;
  wire [LOCAL_W-1:0] bank_hit_index[0:BANKS-1];
  wire [SLOT_W-1:0] bank_hit_slot[0:BANKS-1];
  wire [BANKS-1:0] bank_free;
  wire [LOCAL_W-1:0] bank_free_index[0:BANKS-1];
  wire [WAYS*SLOT_W-1:0] bank_image[0:BANKS-1];
  wire [LOCAL_W:0] bank_used[0:BANKS-1];
  wire [SIZE-1:0] bank_match[0:BANKS-1];
  reg [INDEX_W:0] used_reg;
  integer entry;

  // WRITE SELECT
  wire [INDEX_W:0] wr_wide = {1'b0, wr_index};
  reg [BANKS-1:0] wr_bank;
  integer write_bank;

  always @* begin
    for (write_bank = 0; write_bank < BANKS; write_bank = write_bank + 1) begin
      wr_bank[write_bank] = wr_valid && ((wr_wide >> LOCAL_W) == write_bank[INDEX_W:0]);
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      ob_cam_bank #(
          .SIZE   (SIZE),
          .INDEX_W(LOCAL_W)
      ) u_bank (
          .clk       (clk),
          .book_rst  (book_rst),
          .look_id   (look_id),
          .look_inst (look_inst),
          .look_inc  (look_inc),
          .match     (bank_match[bank]),
          .hit_any   (bank_hit[bank]),
          .hit_index (bank_hit_index[bank]),
          .hit_slot  (bank_hit_slot[bank]),
          .free_any  (bank_free[bank]),
          .free_index(bank_free_index[bank]),
          .wr_valid  (wr_bank[bank]),
          .wr_index  (wr_index[LOCAL_W-1:0]),
          .wr_slot   (wr_slot),
          .kill_valid(kill_valid),
          .kill_inst (kill_inst),
          .rd_image  (bank_image[bank]),
          .used      (bank_used[bank])
      );
    end
  endgenerate

  // The entry matches are read by the order-table checker.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ENTRIES-1:0] match;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      match[entry] = bank_match[entry/SIZE][entry%SIZE];
    end
  end

  // LOOKUP
  // A live key hits at most one entry, so the slot and the index are ORed
  // over the banks in a balanced tree.
  reg [SLOT_W-1:0] slot_tree[0:BANKS-1];
  reg [INDEX_W-1:0] index_tree[0:BANKS-1];
  /* verilator lint_off UNUSEDSIGNAL */
  reg [INDEX_W:0] hit_wide;  // one bit wider for the pnr and formal sizes
  /* verilator lint_on UNUSEDSIGNAL */
  integer look_bank;
  integer look_span;

  always @* begin
    for (look_bank = 0; look_bank < BANKS; look_bank = look_bank + 1) begin
      hit_wide = (look_bank[INDEX_W:0] << LOCAL_W) |
          {{(INDEX_W + 1 - LOCAL_W) {1'b0}}, bank_hit_index[look_bank]};
      slot_tree[look_bank] = bank_hit_slot[look_bank];
      index_tree[look_bank] = bank_hit[look_bank] ? hit_wide[INDEX_W-1:0] : {INDEX_W{1'b0}};
    end
    for (look_span = 1; look_span < BANKS; look_span = look_span * 2) begin
      for (look_bank = 0; look_bank < BANKS; look_bank = look_bank + 2 * look_span) begin
        slot_tree[look_bank]  = slot_tree[look_bank] | slot_tree[look_bank+look_span];
        index_tree[look_bank] = index_tree[look_bank] | index_tree[look_bank+look_span];
      end
    end
    hit_slot  = slot_tree[0];
    hit_index = index_tree[0];
  end

  assign hit_any = |bank_hit;

  // FIRST FREE ENTRY
  // The first bank with a free entry, then that bank's first free entry
  wire [BANKS-1:0] free_bank_grant;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANK_W-1:0] free_bank_index;
  reg [INDEX_W:0] free_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  integer free_bank;

  generate
    if (BANKS > 1) begin : g_free_pick
      ob_daisy #(
          .WIDTH  (BANKS),
          .INDEX_W(BANK_W)
      ) u_free (
          .req  (bank_free),
          .grant(free_bank_grant),
          .index(free_bank_index),
          .any  (free_any)
      );
    end else begin : g_free_one
      assign free_bank_grant = bank_free;
      assign free_bank_index = {BANK_W{1'b0}};
      assign free_any = bank_free[0];
    end
  endgenerate

  always @* begin
    free_wide = {(INDEX_W + 1) {1'b0}};
    for (free_bank = 0; free_bank < BANKS; free_bank = free_bank + 1) begin
      if (free_bank_grant[free_bank]) begin
        free_wide = free_wide | (free_bank[INDEX_W:0] << LOCAL_W) |
            {{(INDEX_W + 1 - LOCAL_W) {1'b0}}, bank_free_index[free_bank]};
      end
    end
  end

  assign free_index = free_wide[INDEX_W-1:0];

  // OCCUPANCY
  // Summed from the registered valid bits of the banks, so the count trails
  // the entries by one cycle.
  reg [INDEX_W:0] partial[0:BANKS-1];
  integer count_bank;
  integer span;

  always @* begin
    for (count_bank = 0; count_bank < BANKS; count_bank = count_bank + 1) begin
      partial[count_bank] = {(INDEX_W + 1) {1'b0}};
      partial[count_bank][LOCAL_W:0] = bank_used[count_bank];
    end
    for (span = 1; span < BANKS; span = span * 2) begin
      for (count_bank = 0; count_bank < BANKS; count_bank = count_bank + 2 * span) begin
        partial[count_bank] = partial[count_bank] + partial[count_bank+span];
      end
    end
  end

  always @(posedge clk) begin
    if (book_rst) begin
      used_reg <= {(INDEX_W + 1) {1'b0}};
    end else begin
      used_reg <= partial[0];
    end
  end

  assign used = used_reg;

  // SCAN READ PORT
  // Row r is bank r, and rows past the last bank are empty. It shows the
  // entries before this cycle's write.
  reg [SLOT_W-1:0] rd_slot;
  integer rd_way;
  integer rd_bank;

  always @* begin
    rd_image = {(WAYS * SLOT_W) {1'b0}};
    for (rd_way = 0; rd_way < WAYS; rd_way = rd_way + 1) begin
      rd_slot = {SLOT_W{1'b0}};
      for (rd_bank = 0; rd_bank < BANKS; rd_bank = rd_bank + 1) begin
        if (rd_row == rd_bank[7:0]) begin
          rd_slot = bank_image[rd_bank][rd_way*SLOT_W+:SLOT_W];
        end
      end
      rd_image[rd_way*SLOT_W+:SLOT_W] = rd_slot;
    end
  end

endmodule
