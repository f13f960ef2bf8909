// Purge table of cleared instruments and the order-table walk.
`include "ob_defs.vh"

// Low bit of a field range from the shared definitions
`define OB_REBUILD_LOW(range) (0 ? range)

module ob_rebuild (
    input  wire                            clk,
    input  wire                            book_rst,
    input  wire                            clr_req_valid,
    input  wire [          `OB_INST_W-1:0] clr_req_inst,
    input  wire [           `OB_INC_W-1:0] clr_req_inc,
    output wire                            clr_req_ready,
    input  wire                            dec_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the type, kind, instrument and bank of a decision matter here.
    input  wire [            `OB_OP_W-1:0] dec_op,
    input  wire [           `OB_DEC_W-1:0] dec_info,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [           `OB_PURGE-1:0] purge_valid,
    output wire [`OB_PURGE*`OB_INST_W-1:0] purge_inst,
    output wire [ `OB_PURGE*`OB_INC_W-1:0] purge_base,
    output wire [ `OB_PURGE*`OB_INC_W-1:0] purge_dead,
    output wire [                     1:0] walk_req_valid,
    output wire [      `OB_BANK_ROW_W-1:0] walk_req_row0,
    output wire [      `OB_BANK_ROW_W-1:0] walk_req_row1,
    input  wire [                     1:0] walk_req_ready,
    output wire [           `OB_PURGE_W:0] purge_used,
    // rescan walk
    input  wire [                     1:0] scan_walk,
    input  wire                            walk_hold
);

  // SIZES AND FIELDS
  localparam integer ENTRIES = `OB_PURGE;
  localparam integer INST_W = `OB_INST_W;
  localparam integer INC_W = `OB_INC_W;
  localparam integer ROW_W = `OB_BANK_ROW_W;
  localparam integer LAP_W = ROW_W + 1;  // top bit set once every row is seen
  localparam integer USED_W = `OB_PURGE_W + 1;
  localparam integer INST_LSB = `OB_REBUILD_LOW(`OB_OP_INST);

  // Eight incarnations exist, so at most seven can be held dead or reserved
  // while the eighth is live.
  localparam [INC_W-1:0] RESERVE_MAX = {INC_W{1'b1}};

  // TABLE STATE
  reg [ENTRIES-1:0] valid_reg;
  reg [INST_W-1:0] inst_reg[0:ENTRIES-1];
  reg [INC_W-1:0] base_reg[0:ENTRIES-1];
  reg [INC_W-1:0] reserved_reg[0:ENTRIES-1];
  reg [INC_W-1:0] dead_reg[0:ENTRIES-1];
  reg [LAP_W-1:0] lap0_reg[0:ENTRIES-1];
  reg [LAP_W-1:0] lap1_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] fresh_reg;  // committed in the previous cycle

  // WALK STATE
  reg [ROW_W-1:0] cursor0_reg;
  reg [ROW_W-1:0] cursor1_reg;
  reg [1:0] walk_valid_reg;
  reg [USED_W-1:0] used_reg;

  // DECISION DECODE
  wire [INST_W-1:0] dec_inst = dec_op[INST_LSB+:INST_W];
  wire               dec_clear = (dec_op[`OB_OP_TYPE] == `OB_T_CLEAR) ||
                                 (dec_op[`OB_OP_TYPE] == `OB_T_SNAP_BEGIN);
  wire               commit_valid = dec_valid && dec_op[`OB_OP_IS_MSG] && dec_clear &&
                                    (dec_info[`OB_DEC_REJ] == `OB_R_NONE);
  wire visit_valid = dec_valid && !dec_op[`OB_OP_IS_MSG] && (dec_op[`OB_OP_KIND] == `OB_K_WALK);
  wire visit_bank = dec_op[`OB_OP_BANK];

  // INSTRUMENT LOOKUP
  reg [ENTRIES-1:0] req_match;
  reg [ENTRIES-1:0] dec_match;
  reg [INC_W-1:0] hit_reserved;
  integer look_entry;

  always @* begin
    hit_reserved = {INC_W{1'b0}};
    for (look_entry = 0; look_entry < ENTRIES; look_entry = look_entry + 1) begin
      req_match[look_entry] = valid_reg[look_entry] && (inst_reg[look_entry] == clr_req_inst);
      dec_match[look_entry] = valid_reg[look_entry] && (inst_reg[look_entry] == dec_inst);
      hit_reserved = hit_reserved | (reserved_reg[look_entry] & {INC_W{req_match[look_entry]}});
    end
  end

  wire req_hit = |req_match;

  // FIRST FREE ENTRY
  wire [ENTRIES-1:0] free_grant;
  wire free_any;
  /* verilator lint_off UNUSEDSIGNAL */
  // The allocation uses the one-hot grant.
  wire [`OB_PURGE_W-1:0] free_index;
  /* verilator lint_on UNUSEDSIGNAL */

  ob_daisy #(
      .WIDTH  (ENTRIES),
      .INDEX_W(`OB_PURGE_W)
  ) u_free (
      .req  (~valid_reg),
      .grant(free_grant),
      .index(free_index),
      .any  (free_any)
  );

  // RESERVATION
  assign clr_req_ready = req_hit ? (hit_reserved != RESERVE_MAX) : free_any;

  wire clr_accept = clr_req_valid && clr_req_ready;
  wire [ENTRIES-1:0] reserve = req_match & {ENTRIES{clr_accept}};
  wire [ENTRIES-1:0] alloc = free_grant & {ENTRIES{clr_accept && !req_hit}};
  wire [ENTRIES-1:0] commit = dec_match & {ENTRIES{commit_valid}};

  // ENTRY UPDATE
  // A visit decided before a commit is visible saw the old dead range, so only
  // visits arriving two or more cycles after the commit count toward its lap.
  reg [ENTRIES-1:0] lap_done;
  reg [ENTRIES-1:0] settled;  // every reservation committed
  wire [ENTRIES-1:0] retire;
  reg [ENTRIES-1:0] need0;
  reg [ENTRIES-1:0] need1;
  integer rule_entry;

  always @* begin
    for (rule_entry = 0; rule_entry < ENTRIES; rule_entry = rule_entry + 1) begin
      lap_done[rule_entry] = lap0_reg[rule_entry][LAP_W-1] && lap1_reg[rule_entry][LAP_W-1];
      settled[rule_entry] = (dead_reg[rule_entry] == reserved_reg[rule_entry]);
      need0[rule_entry] = valid_reg[rule_entry] && (dead_reg[rule_entry] != {INC_W{1'b0}}) &&
          !lap0_reg[rule_entry][LAP_W-1];
      need1[rule_entry] = valid_reg[rule_entry] && (dead_reg[rule_entry] != {INC_W{1'b0}}) &&
          !lap1_reg[rule_entry][LAP_W-1];
    end
  end

  assign retire = valid_reg & lap_done & settled & ~reserve & ~commit;

  integer entry;

  always @(posedge clk) begin
    if (book_rst) begin
      valid_reg <= {ENTRIES{1'b0}};
      fresh_reg <= {ENTRIES{1'b0}};
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        inst_reg[entry]     <= {INST_W{1'b0}};
        base_reg[entry]     <= {INC_W{1'b0}};
        reserved_reg[entry] <= {INC_W{1'b0}};
        dead_reg[entry]     <= {INC_W{1'b0}};
        lap0_reg[entry]     <= {LAP_W{1'b0}};
        lap1_reg[entry]     <= {LAP_W{1'b0}};
      end
    end else begin
      fresh_reg <= commit;
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (alloc[entry]) begin
          valid_reg[entry]    <= 1'b1;
          inst_reg[entry]     <= clr_req_inst;
          base_reg[entry]     <= clr_req_inc;
          reserved_reg[entry] <= {{(INC_W - 1) {1'b0}}, 1'b1};
          dead_reg[entry]     <= {INC_W{1'b0}};
          lap0_reg[entry]     <= {LAP_W{1'b0}};
          lap1_reg[entry]     <= {LAP_W{1'b0}};
        end else begin
          if (retire[entry]) begin
            valid_reg[entry] <= 1'b0;
          end
          if (reserve[entry]) begin
            reserved_reg[entry] <= reserved_reg[entry] + 1'b1;
          end
          if (commit[entry]) begin
            dead_reg[entry] <= dead_reg[entry] + 1'b1;
            lap0_reg[entry] <= {LAP_W{1'b0}};
            lap1_reg[entry] <= {LAP_W{1'b0}};
          end else if (visit_valid && !fresh_reg[entry]) begin
            if (!visit_bank && !lap0_reg[entry][LAP_W-1]) begin
              lap0_reg[entry] <= lap0_reg[entry] + 1'b1;
            end
            if (visit_bank && !lap1_reg[entry][LAP_W-1]) begin
              lap1_reg[entry] <= lap1_reg[entry] + 1'b1;
            end
          end
        end
      end
    end
  end

  // WALK CURSORS
  always @(posedge clk) begin
    if (book_rst) begin
      cursor0_reg    <= {ROW_W{1'b0}};
      cursor1_reg    <= {ROW_W{1'b0}};
      walk_valid_reg <= 2'b00;
    end else begin
      if (walk_req_ready[0]) begin
        cursor0_reg <= cursor0_reg + 1'b1;
      end
      if (walk_req_ready[1]) begin
        cursor1_reg <= cursor1_reg + 1'b1;
      end
      walk_valid_reg <= {|need1, |need0} | scan_walk;
    end
  end

  // RESCAN WALK
  // A rescan lap runs the walk on a bank too, and holds every visit while
  // its collect buffer has no room for one more.
  assign walk_req_valid = walk_valid_reg & ~{2{walk_hold}};
  assign walk_req_row0  = cursor0_reg;
  assign walk_req_row1  = cursor1_reg;

  // OCCUPANCY
  reg [USED_W-1:0] used_sum;
  integer used_entry;

  always @* begin
    used_sum = {USED_W{1'b0}};
    for (used_entry = 0; used_entry < ENTRIES; used_entry = used_entry + 1) begin
      used_sum = used_sum + {{(USED_W - 1) {1'b0}}, valid_reg[used_entry]};
    end
  end

  always @(posedge clk) begin
    if (book_rst) begin
      used_reg <= {USED_W{1'b0}};
    end else begin
      used_reg <= used_sum;
    end
  end

  assign purge_used = used_reg;

  // TABLE OUTPUTS
  genvar slot;
  generate
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_out
      assign purge_inst[slot*INST_W+:INST_W] = inst_reg[slot];
      assign purge_base[slot*INC_W+:INC_W]   = base_reg[slot];
      assign purge_dead[slot*INC_W+:INC_W]   = dead_reg[slot];
    end
  endgenerate

  assign purge_valid = valid_reg;

endmodule

`undef OB_REBUILD_LOW
