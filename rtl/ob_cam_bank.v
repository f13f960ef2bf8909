// One bank of overflow CAM entries, one read row wide.
`include "ob_defs.vh"

module ob_cam_bank #(
    parameter integer SIZE    = `OB_WAYS,
    parameter integer INDEX_W = `OB_WAY_W
) (
    input  wire                           clk,
    input  wire                           book_rst,
    input  wire [            `OB_SLOT_ID] look_id,
    input  wire [          `OB_SLOT_INST] look_inst,
    input  wire [           `OB_SLOT_INC] look_inc,
    output reg  [               SIZE-1:0] match,
    output wire                           hit_any,
    output reg  [            INDEX_W-1:0] hit_index,
    output reg  [         `OB_SLOT_W-1:0] hit_slot,
    output wire                           free_any,
    output wire [            INDEX_W-1:0] free_index,
    input  wire                           wr_valid,
    input  wire [            INDEX_W-1:0] wr_index,
    input  wire [         `OB_SLOT_W-1:0] wr_slot,
    input  wire                           kill_valid,
    input  wire [          `OB_SLOT_INST] kill_inst,
    output reg  [`OB_WAYS*`OB_SLOT_W-1:0] rd_image,
    output reg  [              INDEX_W:0] used
);

  localparam integer SLOT_W = `OB_SLOT_W;
  localparam integer WAYS = `OB_WAYS;

  reg     [   SIZE-1:0] valid_reg;
  reg     [ SLOT_W-1:0] slot_reg     [0:SIZE-1];
  reg     [   SIZE-1:0] valid_next;
  reg     [   SIZE-1:0] write_select;
  reg     [   SIZE-1:0] kill;
  // Only the index of the free entry is needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [   SIZE-1:0] free_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  integer               entry;
  integer               write_entry;
  integer               count_entry;

  // POST-WRITE STATE
  // Lookups and the free search both see the state after this cycle's write
  // and kill, because the write belongs to the operation ahead of them.
  always @* begin
    for (entry = 0; entry < SIZE; entry = entry + 1) begin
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
  reg     [ SLOT_W-1:0] slot_tree [0:SIZE-1];
  reg     [INDEX_W-1:0] index_tree[0:SIZE-1];
  integer               look_entry;
  integer               look_span;

  always @* begin
    for (look_entry = 0; look_entry < SIZE; look_entry = look_entry + 1) begin
      look_slot = write_select[look_entry] ? wr_slot : slot_reg[look_entry];
      match[look_entry] = valid_next[look_entry] &&
          (look_slot[`OB_SLOT_ID] == look_id) &&
          (look_slot[`OB_SLOT_INST] == look_inst) &&
          (look_slot[`OB_SLOT_INC] == look_inc);
      slot_tree[look_entry] = match[look_entry] ? look_slot : {SLOT_W{1'b0}};
      index_tree[look_entry] = match[look_entry] ? look_entry[INDEX_W-1:0] : {INDEX_W{1'b0}};
    end
    for (look_span = 1; look_span < SIZE; look_span = look_span * 2) begin
      for (look_entry = 0; look_entry < SIZE; look_entry = look_entry + 2 * look_span) begin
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
      .WIDTH  (SIZE),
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
      valid_reg <= {SIZE{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  always @(posedge clk) begin
    for (write_entry = 0; write_entry < SIZE; write_entry = write_entry + 1) begin
      if (write_select[write_entry]) begin
        slot_reg[write_entry] <= wr_slot;
      end
    end
  end

  // OCCUPANCY
  always @* begin
    used = {(INDEX_W + 1) {1'b0}};
    for (count_entry = 0; count_entry < SIZE; count_entry = count_entry + 1) begin
      used = used + {{INDEX_W{1'b0}}, valid_reg[count_entry]};
    end
  end

  // ROW IMAGE
  // The entries before this cycle's write, with the valid bit of each slot
  // taken from its entry and the ways past the bank empty.
  reg     [ SLOT_W-1:0] rd_slot;
  integer               rd_way;

  always @* begin
    for (rd_way = 0; rd_way < WAYS; rd_way = rd_way + 1) begin
      rd_slot = {SLOT_W{1'b0}};
      if (rd_way < SIZE) begin
        rd_slot = slot_reg[rd_way%SIZE];
        rd_slot[`OB_SLOT_VALID] = valid_reg[rd_way%SIZE];
      end
      rd_image[rd_way*SLOT_W+:SLOT_W] = rd_slot;
    end
  end

endmodule
