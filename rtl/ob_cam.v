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

  reg     [ENTRIES-1:0] valid_reg;
  reg     [ SLOT_W-1:0] slot_reg     [0:ENTRIES-1];
  reg     [ENTRIES-1:0] valid_next;
  reg     [ENTRIES-1:0] match;
  reg     [ENTRIES-1:0] write_select;
  reg     [ENTRIES-1:0] kill;
  reg     [  INDEX_W:0] used_reg;
  // Only the index of the free entry is needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [ENTRIES-1:0] free_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [  INDEX_W:0] used_next;
  reg     [  INDEX_W:0] partial      [0:ENTRIES-1];
  integer               entry;
  integer               look_entry;
  integer               write_entry;
  integer               count_entry;
  integer               span;

  // POST-WRITE STATE
  // Lookups and the free search both see the state after this cycle's write
  // and kill, because the write belongs to the operation ahead of them.
  always @* begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      write_select[entry] = wr_valid && (wr_index == entry[INDEX_W-1:0]);
      kill[entry] = kill_valid && (slot_reg[entry][`OB_SLOT_INST] == kill_inst);
      if (write_select[entry]) begin
        valid_next[entry] = wr_slot[`OB_SLOT_VALID];
      end else begin
        valid_next[entry] = valid_reg[entry] && !kill[entry];
      end
    end
  end

  // LOOKUP
  // A live key hits at most one entry, so the slot and the index are ORed
  // over the entries in a balanced tree.
  reg     [ SLOT_W-1:0] look_slot;
  reg     [ SLOT_W-1:0] slot_tree [0:ENTRIES-1];
  reg     [INDEX_W-1:0] index_tree[0:ENTRIES-1];
  integer               look_span;

  always @* begin
    for (look_entry = 0; look_entry < ENTRIES; look_entry = look_entry + 1) begin
      look_slot = write_select[look_entry] ? wr_slot : slot_reg[look_entry];
      match[look_entry] = valid_next[look_entry] &&
          (look_slot[`OB_SLOT_ID] == look_id) &&
          (look_slot[`OB_SLOT_INST] == look_inst) &&
          (look_slot[`OB_SLOT_INC] == look_inc);
      slot_tree[look_entry] = match[look_entry] ? look_slot : {SLOT_W{1'b0}};
      index_tree[look_entry] = match[look_entry] ? look_entry[INDEX_W-1:0] : {INDEX_W{1'b0}};
    end
    for (look_span = 1; look_span < ENTRIES; look_span = look_span * 2) begin
      for (look_entry = 0; look_entry < ENTRIES; look_entry = look_entry + 2 * look_span) begin
        slot_tree[look_entry]  = slot_tree[look_entry] | slot_tree[look_entry+look_span];
        index_tree[look_entry] = index_tree[look_entry] | index_tree[look_entry+look_span];
      end
    end
    hit_slot  = slot_tree[0];
    hit_index = index_tree[0];
  end

  assign hit_any = |match;

  // FIRST FREE ENTRY
  ob_daisy #(
      .WIDTH  (ENTRIES),
      .INDEX_W(INDEX_W)
  ) u_free (
      .req  (~valid_next),
      .grant(free_grant),
      .index(free_index),
      .any  (free_any)
  );

  // ENTRY REGISTERS
  always @(posedge clk) begin
    if (book_rst) begin
      valid_reg <= {ENTRIES{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  always @(posedge clk) begin
    for (write_entry = 0; write_entry < ENTRIES; write_entry = write_entry + 1) begin
      if (write_select[write_entry]) begin
        slot_reg[write_entry] <= wr_slot;
      end
    end
  end

  // OCCUPANCY
  // Counted from the registered valid bits through an adder tree, so the
  // count trails the entries by one cycle.
  always @* begin
    for (count_entry = 0; count_entry < ENTRIES; count_entry = count_entry + 1) begin
      partial[count_entry] = {{INDEX_W{1'b0}}, valid_reg[count_entry]};
    end
    for (span = 1; span < ENTRIES; span = span * 2) begin
      for (count_entry = 0; count_entry < ENTRIES; count_entry = count_entry + 2 * span) begin
        partial[count_entry] = partial[count_entry] + partial[count_entry+span];
      end
    end
    used_next = partial[0];
  end

  always @(posedge clk) begin
    if (book_rst) begin
      used_reg <= {(INDEX_W + 1) {1'b0}};
    end else begin
      used_reg <= used_next;
    end
  end

  assign used = used_reg;

  // SCAN READ PORT
  // Row r holds entries r*WAYS to r*WAYS+WAYS-1 as a bucket image, with the
  // valid bit of each slot taken from its entry and entries past the end
  // empty. It shows the entries before this cycle's write.
  localparam integer WAYS = `OB_WAYS;
  reg [SLOT_W-1:0] rd_slot;
  integer rd_way;
  integer rd_entry;

  always @* begin
    rd_image = {(WAYS * SLOT_W) {1'b0}};
    for (rd_way = 0; rd_way < WAYS; rd_way = rd_way + 1) begin
      rd_slot = {SLOT_W{1'b0}};
      for (rd_entry = rd_way; rd_entry < ENTRIES; rd_entry = rd_entry + WAYS) begin
        if (rd_row == (rd_entry[7:0] >> `OB_WAY_W)) begin
          rd_slot = slot_reg[rd_entry];
          rd_slot[`OB_SLOT_VALID] = valid_reg[rd_entry];
        end
      end
      rd_image[rd_way*SLOT_W+:SLOT_W] = rd_slot;
    end
  end

endmodule
