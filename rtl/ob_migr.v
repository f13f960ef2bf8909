// Hot-engine binding table and the copy sequence of an APPLY.
`include "ob_defs.vh"

module ob_migr (
    input wire clk,
    input wire book_rst,

    input wire [           `OB_ENGINES-1:0] hot_valid,
    input wire [`OB_ENGINES*`OB_INST_W-1:0] hot_inst,
    input wire                              hot_apply,

    output wire [           `OB_ENGINES-1:0] bind_valid,
    output wire [`OB_ENGINES*`OB_INST_W-1:0] bind_inst,
    output wire                              bind_busy,

    output wire                copy_req_valid,
    output wire [`OB_OP_W-1:0] copy_req_op,
    input  wire                copy_req_ready
);

  localparam integer ENGINES = `OB_ENGINES;
  localparam integer ENGINE_W = `OB_ENGINE_W;
  localparam integer INST_W = `OB_INST_W;
  localparam integer OP_W = `OB_OP_W;

  // A copy is written in B0+3, seven cycles after it issues. Busy is held
  // nine cycles past the handshake, which also covers a ready given one
  // cycle before the issue bus shows the copy.
  localparam integer DRAIN_W = 4;
  localparam [DRAIN_W-1:0] COPY_WRITTEN = 4'd9;
  localparam [DRAIN_W-1:0] DRAIN_ONE = 1;
  localparam [DRAIN_W-1:0] DRAIN_LOAD = COPY_WRITTEN - DRAIN_ONE;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_MATCH = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;

  // STATE
  reg [1:0] state_reg;
  reg [DRAIN_W-1:0] drain_reg;
  reg [ENGINES-1:0] bind_valid_reg;
  reg [INST_W-1:0] bind_inst_reg[0:ENGINES-1];
  reg [ENGINES-1:0] hot_valid_reg;  // hot list taken at the APPLY
  reg [INST_W-1:0] hot_inst_reg[0:ENGINES-1];
  reg [ENGINES-1:0] unbind_mask_reg;  // engines still to unbind
  reg [ENGINES-1:0] need_mask_reg;  // hot slots still to bind
  reg [ENGINES*ENGINES-1:0] before_reg;  // bit k*E+j: slot j binds before slot k

  reg copy_valid_reg;
  reg copy_bind_reg;
  reg [ENGINE_W-1:0] copy_engine_reg;
  reg [INST_W-1:0] copy_inst_reg;

  integer engine;
  integer slot;
  integer other;

  // HOT LIST AGAINST THE TABLE
  reg [ENGINES-1:0] listed;  // engine serves an instrument of the hot list
  reg [ENGINES-1:0] has_engine;  // hot slot already served by an engine
  reg [ENGINES*ENGINES-1:0] before_next;

  always @* begin
    listed = {ENGINES{1'b0}};
    has_engine = {ENGINES{1'b0}};
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin
      for (slot = 0; slot < ENGINES; slot = slot + 1) begin
        if (bind_valid_reg[engine] && hot_valid_reg[slot] &&
            (bind_inst_reg[engine] == hot_inst_reg[slot])) begin
          listed[engine]   = 1'b1;
          has_engine[slot] = 1'b1;
        end
      end
    end
  end

  // Equal instruments are ordered by slot, so the order is total.
  always @* begin
    before_next = {(ENGINES * ENGINES) {1'b0}};
    for (slot = 0; slot < ENGINES; slot = slot + 1) begin
      for (other = 0; other < ENGINES; other = other + 1) begin
        if (other != slot) begin
          before_next[slot*ENGINES+other] = (hot_inst_reg[other] < hot_inst_reg[slot]) ||
              ((hot_inst_reg[other] == hot_inst_reg[slot]) && (other < slot));
        end
      end
    end
  end

  // NEXT UNBIND
  wire [ ENGINES-1:0] unbind_grant;
  wire [ENGINE_W-1:0] unbind_engine;
  wire                unbind_any;

  ob_daisy #(
      .WIDTH  (ENGINES),
      .INDEX_W(ENGINE_W)
  ) u_unbind_pick (
      .req  (unbind_mask_reg),
      .grant(unbind_grant),
      .index(unbind_engine),
      .any  (unbind_any)
  );

  // NEXT BIND
  // The lowest instrument still to bind, and the lowest engine that is free
  // once the copy now presented has issued.
  reg [ENGINES-1:0] bind_first;
  reg [ INST_W-1:0] bind_first_inst;
  reg [ENGINES-1:0] free_mask;
  reg [ENGINES-1:0] current_onehot;

  always @* begin
    bind_first = {ENGINES{1'b0}};
    bind_first_inst = {INST_W{1'b0}};
    for (slot = 0; slot < ENGINES; slot = slot + 1) begin
      bind_first[slot] = need_mask_reg[slot] &&
          !(|(need_mask_reg & before_reg[slot*ENGINES+:ENGINES]));
      if (bind_first[slot]) begin
        bind_first_inst = bind_first_inst | hot_inst_reg[slot];
      end
    end
  end

  always @* begin
    current_onehot = {ENGINES{1'b0}};
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin
      current_onehot[engine] = copy_valid_reg && (copy_engine_reg == engine[ENGINE_W-1:0]);
    end
    if (copy_bind_reg) begin
      free_mask = ~bind_valid_reg & ~current_onehot;
    end else begin
      free_mask = ~bind_valid_reg | current_onehot;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The grant and the any flag of the engine pick are implied by need_mask.
  wire [ ENGINES-1:0] free_grant;
  wire                free_any;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ENGINE_W-1:0] free_engine;

  ob_daisy #(
      .WIDTH  (ENGINES),
      .INDEX_W(ENGINE_W)
  ) u_free_pick (
      .req  (free_mask),
      .grant(free_grant),
      .index(free_engine),
      .any  (free_any)
  );

  // COPY SEQUENCE
  wire copy_fire = copy_valid_reg && copy_req_ready;
  wire copy_load = (state_reg == ST_RUN) && (!copy_valid_reg || copy_req_ready);
  wire load_unbind = copy_load && unbind_any;
  wire load_bind = copy_load && !unbind_any && (need_mask_reg != {ENGINES{1'b0}});
  wire run_done = copy_load && !unbind_any && (need_mask_reg == {ENGINES{1'b0}});

  always @(posedge clk) begin
    if (book_rst) begin
      state_reg <= ST_IDLE;
      drain_reg <= {DRAIN_W{1'b0}};
      unbind_mask_reg <= {ENGINES{1'b0}};
      need_mask_reg <= {ENGINES{1'b0}};
      before_reg <= {(ENGINES * ENGINES) {1'b0}};
      copy_valid_reg <= 1'b0;
      copy_bind_reg <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (hot_apply) begin
            state_reg <= ST_MATCH;
          end
        end
        ST_MATCH: begin
          unbind_mask_reg <= bind_valid_reg & ~listed;
          need_mask_reg <= hot_valid_reg & ~has_engine;
          before_reg <= before_next;
          state_reg <= ST_RUN;
        end
        ST_RUN: begin
          if (load_unbind) begin
            copy_valid_reg  <= 1'b1;
            copy_bind_reg   <= 1'b0;
            unbind_mask_reg <= unbind_mask_reg & ~unbind_grant;
          end else if (load_bind) begin
            copy_valid_reg <= 1'b1;
            copy_bind_reg  <= 1'b1;
            need_mask_reg  <= need_mask_reg & ~bind_first;
          end else if (run_done) begin
            copy_valid_reg <= 1'b0;
            drain_reg <= DRAIN_LOAD;
            state_reg <= ST_DRAIN;
          end
        end
        default: begin
          if (drain_reg == {DRAIN_W{1'b0}}) begin
            state_reg <= ST_IDLE;
          end else begin
            drain_reg <= drain_reg - DRAIN_ONE;
          end
        end
      endcase
    end
  end

  // Copy fields and the hot list are guarded by the state and need no reset.
  always @(posedge clk) begin
    if (state_reg == ST_IDLE) begin
      hot_valid_reg <= hot_valid;
      for (slot = 0; slot < ENGINES; slot = slot + 1) begin
        hot_inst_reg[slot] <= hot_inst[slot*INST_W+:INST_W];
      end
    end
    if (load_unbind) begin
      copy_engine_reg <= unbind_engine;
      copy_inst_reg   <= bind_inst_reg[unbind_engine];
    end else if (load_bind) begin
      copy_engine_reg <= free_engine;
      copy_inst_reg   <= bind_first_inst;
    end
  end

  // BINDING TABLE
  // An entry changes in the cycle its copy issues.
  always @(posedge clk) begin
    if (book_rst) begin
      bind_valid_reg <= {ENGINES{1'b0}};
      for (engine = 0; engine < ENGINES; engine = engine + 1) begin
        bind_inst_reg[engine] <= {INST_W{1'b0}};
      end
    end else if (copy_fire) begin
      bind_valid_reg[copy_engine_reg] <= copy_bind_reg;
      bind_inst_reg[copy_engine_reg]  <= copy_bind_reg ? copy_inst_reg : {INST_W{1'b0}};
    end
  end

  // OUTPUTS
  reg [OP_W-1:0] copy_op;
  always @* begin
    copy_op = {OP_W{1'b0}};
    copy_op[`OB_OP_TYPE] = copy_bind_reg ? `OB_COPY_BIND : `OB_COPY_UNBIND;
    copy_op[`OB_OP_IS_MSG] = 1'b0;
    copy_op[`OB_OP_KIND] = `OB_K_COPY;
    copy_op[`OB_OP_INST] = {{(16 - INST_W) {1'b0}}, copy_inst_reg};
    copy_op[`OB_OP_PATH] = {{(4 - ENGINE_W) {1'b0}}, copy_engine_reg} + 4'd1;
    copy_op[`OB_OP_USE_OTAB] = 1'b0;
    copy_op[`OB_OP_USE_ROW] = 1'b1;
  end

  genvar entry;
  generate
    for (entry = 0; entry < ENGINES; entry = entry + 1) begin : g_bind_out
      assign bind_inst[entry*INST_W+:INST_W] = bind_inst_reg[entry];
    end
  endgenerate

  assign bind_valid = bind_valid_reg;
  assign bind_busy = (state_reg != ST_IDLE) || hot_apply;
  assign copy_req_valid = copy_valid_reg;
  assign copy_req_op = copy_op;

endmodule
