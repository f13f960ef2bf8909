// Migration copies at the book paths: every copy moves both sides of its book once.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_copy_chk (
    input logic                    clk,
    input logic                    book_rst,
    input logic                    iss_valid,
    input logic [    `OB_OP_W-1:0] iss_op,
    input logic                    load_valid,
    input logic [`OB_ENGINE_W-1:0] load_engine,
    input logic [   `OB_ROW_W-1:0] load_bid_row,
    input logic [   `OB_ROW_W-1:0] load_ask_row,
    input logic [  `OB_SIDE_W-1:0] load_bid_state,
    input logic [  `OB_SIDE_W-1:0] load_ask_state,
    input logic                    unload_valid,
    input logic [   `OB_ROW_W-1:0] unload_bid_row,
    input logic [   `OB_ROW_W-1:0] unload_ask_row,
    input logic [  `OB_SIDE_W-1:0] unload_bid_state,
    input logic [  `OB_SIDE_W-1:0] unload_ask_state,
    // row write requests inside ob_cold, two cycles ahead of the RAM, and the
    // write data and unbind select of the access
    input logic                    wr_valid_early,
    input logic [  `OB_INST_W-1:0] wr_inst_early,
    input logic                    wr_bid_row_en_early,
    input logic                    wr_ask_row_en_early,
    input logic [   `OB_ROW_W-1:0] wr_bid_row,
    input logic [   `OB_ROW_W-1:0] wr_ask_row,
    input logic [  `OB_SIDE_W-1:0] wr_bid_state,
    input logic [  `OB_SIDE_W-1:0] wr_ask_state,
    input logic                    write_unbind
);

  localparam int Engines = `OB_ENGINES;
  localparam int Insts = `OB_INST;
  localparam int InstW = `OB_INST_W;
  localparam int RowW = `OB_ROW_W;
  localparam int SideW = `OB_SIDE_W;
  localparam int ImageW = 2 * RowW + 2 * SideW;
  localparam int CopyLoad = 5;  // B0+1
  localparam int CopyDone = 8;  // F+8, the first cycle after the last row write

  typedef logic [ImageW-1:0] image_t;

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire checks_off = book_rst || !reset_seen;

  // COLD BOOKS
  // The last rows and states written for each instrument. The init walk
  // writes every row empty, so an instrument with no entry holds zero.
  image_t cold_book[int];
  logic [1:0] wr_valid_pipe;
  logic [1:0][InstW-1:0] wr_inst_pipe;
  logic [1:0] wr_bid_pipe;
  logic [1:0] wr_ask_pipe;

  always_ff @(posedge clk) begin
    if (book_rst) wr_valid_pipe <= '0;
    else wr_valid_pipe <= {wr_valid_pipe[0], wr_valid_early};
    wr_inst_pipe <= {wr_inst_pipe[0], wr_inst_early};
    wr_bid_pipe  <= {wr_bid_pipe[0], wr_bid_row_en_early};
    wr_ask_pipe  <= {wr_ask_pipe[0], wr_ask_row_en_early};
  end

  wire write_now = wr_valid_pipe[1];
  wire [InstW-1:0] write_inst = wr_inst_pipe[1];
  wire write_both = wr_bid_pipe[1] && wr_ask_pipe[1];
  wire [ImageW-1:0] write_image = {wr_bid_row, wr_ask_row, wr_bid_state, wr_ask_state};

  function automatic image_t cold_of(input int inst);
    return cold_book.exists(inst) ? cold_book[inst] : image_t'(0);
  endfunction

  image_t written;
  always_comb begin
    written = cold_of(int'(write_inst));
    if (wr_bid_pipe[1]) written[ImageW-1-:RowW] = wr_bid_row;
    if (wr_ask_pipe[1]) written[ImageW-1-RowW-:RowW] = wr_ask_row;
    written[2*SideW-1:0] = {wr_bid_state, wr_ask_state};
  end

  // An associative array takes no nonblocking assignment.
  /* verilator lint_off BLKSEQ */
  always_ff @(posedge clk) begin
    if (book_rst) cold_book.delete();
    else if (write_now) cold_book[int'(write_inst)] = written;
  end
  /* verilator lint_on BLKSEQ */

  // BACKDOOR
  // A test that writes a side state past the write port calls this, as it
  // tells the model, so that a later bind copy is compared with that state.
  function automatic void backdoor_state(input int inst, input int side,
                                         input logic [SideW-1:0] state);
    image_t image = cold_of(inst);
    if (side == 0) image[2*SideW-1-:SideW] = state;
    else image[SideW-1:0] = state;
    cold_book[inst] = image;
  endfunction

  // ISSUE BUS
  wire [15:0] iss_inst = iss_op[`OB_OP_INST];
  wire [3:0] iss_path = iss_op[`OB_OP_PATH];
  wire iss_copy = iss_valid && !iss_op[`OB_OP_IS_MSG] && iss_op[`OB_OP_KIND] == `OB_K_COPY;
  wire iss_fill = iss_valid && !iss_op[`OB_OP_IS_MSG] && iss_op[`OB_OP_KIND] == `OB_K_FILL;
  wire iss_bind = iss_op[`OB_OP_TYPE] == `OB_COPY_BIND;

  // BOOK LOCATION
  logic [3:0] location[Insts];

  always_ff @(posedge clk) begin
    if (book_rst) begin
      for (int inst = 0; inst < Insts; inst++) location[inst] <= `OB_PATH_COLD;
    end else if (iss_copy && 32'(iss_inst) < Insts) begin
      location[iss_inst[InstW-1:0]] <= iss_bind ? iss_path : `OB_PATH_COLD;
    end
  end

  // TRACKED COPY
  // One copy at a time, from the issue bus to F+8, with the book it must
  // move: the cold book of its instrument as it stands at issue, or the
  // book its engine drives out in B0+1. The engines are verilated apart
  // from the top, so their registers are checked by ob_hot_chk
  // (a_hot_load_data, a_hot_unload_row) and not read here.
  int copy_age;  // cycles since the last copy issued, 0 with none
  logic copy_bind;
  int copy_inst;
  int copy_engine;
  image_t moved_image;
  int copy_writes;  // row writes of the instrument since the copy issued
  logic copy_wrote_moved;

  wire copy_live = copy_age >= 1 && copy_age <= CopyDone;
  wire copy_write = copy_live && write_now && int'(write_inst) == copy_inst;

  always_ff @(posedge clk) begin
    if (book_rst) begin
      copy_age <= 0;
    end else if (iss_copy) begin
      copy_age <= 1;
      copy_bind <= iss_bind;
      copy_inst <= int'(iss_inst);
      copy_engine <= int'(iss_path) - 1;
      moved_image <= cold_of(int'(iss_inst));
      copy_writes <= 0;
      copy_wrote_moved <= 1'b0;
    end else begin
      if (copy_age != 0 && copy_age <= CopyDone) copy_age <= copy_age + 1;
      if (unload_valid)
        moved_image <= {unload_bid_row, unload_ask_row, unload_bid_state, unload_ask_state};
      if (copy_write) begin
        copy_writes <= copy_writes + 1;
        if (write_both && write_image == moved_image) copy_wrote_moved <= 1'b1;
      end
    end
  end

  wire bind_at_load = copy_age == CopyLoad && copy_bind;
  wire unbind_at_load = copy_age == CopyLoad && !copy_bind;
  wire copy_done = copy_age == CopyDone;

  // COPY RULES
  // Copies are at least nine frames apart, and a fill goes to the path of
  // its book, as ob_migr, ob_hzd and ob_rescan issue them.
  a_copy_apart :
  assert property (@(posedge clk) disable iff (checks_off) iss_copy |-> !copy_live)
  else
    $error(
        "ob_copy_chk a_copy_apart: copy of %0d %0d cycles after the last copy", iss_inst, copy_age
    );

  a_copy_fill_path :
  assert property (@(posedge clk) disable iff (checks_off)
      iss_fill |-> 32'(iss_inst) < Insts && iss_path == location[iss_inst[InstW-1:0]])
  else $error("ob_copy_chk a_copy_fill_path: fill of %0d on path %0d", iss_inst, iss_path);

  // BIND
  // The engine is loaded once, in B0+1 of its bind copy, with the cold book
  // of the instrument.
  a_copy_load_once :
  assert property (@(posedge clk) disable iff (checks_off)
      load_valid == bind_at_load && (!load_valid || int'(load_engine) == copy_engine))
  else
    $error(
        "ob_copy_chk a_copy_load_once: load_valid %0b of engine %0d, copy age %0d",
        load_valid,
        load_engine,
        copy_age
    );

  a_copy_load_image :
  assert property (@(posedge clk) disable iff (checks_off)
      load_valid |-> {load_bid_row, load_ask_row, load_bid_state, load_ask_state} == moved_image)
  else
    $error(
        "ob_copy_chk a_copy_load_image: engine %0d loaded with another book than %0d held",
        load_engine,
        copy_inst
    );

  a_copy_unload_once :
  assert property (@(posedge clk) disable iff (checks_off) unload_valid == unbind_at_load)
  else
    $error(
        "ob_copy_chk a_copy_unload_once: unload_valid %0b, copy age %0d", unload_valid, copy_age
    );

  a_copy_bind_no_write :
  assert property (@(posedge clk) disable iff (checks_off)
      copy_done && copy_bind |-> copy_writes == 0)
  else $error("ob_copy_chk a_copy_bind_no_write: bind copy of %0d wrote its rows", copy_inst);

  // UNBIND
  // The engine answers once, in B0+1. The rows of the instrument are then
  // written once with its book, and the unbind data goes nowhere else.
  a_copy_unbind_write :
  assert property (@(posedge clk) disable iff (checks_off)
      copy_done && !copy_bind |-> copy_writes == 1 && copy_wrote_moved)
  else
    $error(
        "ob_copy_chk a_copy_unbind_write: unbind copy of %0d made %0d row writes",
        copy_inst,
        copy_writes
    );

  a_copy_unbind_image :
  assert property (@(posedge clk) disable iff (checks_off) copy_done && !copy_bind |-> cold_of(
      copy_inst
  ) == moved_image)
  else
    $error(
        "ob_copy_chk a_copy_unbind_image: rows of %0d do not hold the book of engine %0d",
        copy_inst,
        copy_engine
    );

  a_copy_unbind_data :
  assert property (@(posedge clk) disable iff (checks_off)
      write_unbind |-> write_now && copy_write && !copy_bind)
  else
    $error(
        "ob_copy_chk a_copy_unbind_data: unbind data written to %0d outside its copy", write_inst
    );

  c_copy_bind :
  cover property (@(posedge clk) disable iff (checks_off) load_valid);
  c_copy_unbind :
  cover property (@(posedge clk) disable iff (checks_off) copy_done && !copy_bind);

endmodule

bind ob_top ob_copy_chk u_copy_chk (
    .clk                (clk),
    .book_rst           (u_hzd.book_rst),
    .iss_valid          (iss_valid),
    .iss_op             (iss_op),
    .load_valid         (u_cold.load_valid),
    .load_engine        (u_cold.load_engine),
    .load_bid_row       (u_cold.load_bid_row),
    .load_ask_row       (u_cold.load_ask_row),
    .load_bid_state     (u_cold.load_bid_state),
    .load_ask_state     (u_cold.load_ask_state),
    .unload_valid       (u_cold.unload_valid),
    .unload_bid_row     (u_cold.unload_bid_row),
    .unload_ask_row     (u_cold.unload_ask_row),
    .unload_bid_state   (u_cold.unload_bid_state),
    .unload_ask_state   (u_cold.unload_ask_state),
    .wr_valid_early     (u_cold.wr_valid_early),
    .wr_inst_early      (u_cold.wr_inst_early),
    .wr_bid_row_en_early(u_cold.wr_bid_row_en_early),
    .wr_ask_row_en_early(u_cold.wr_ask_row_en_early),
    .wr_bid_row         (u_cold.wr_bid_row),
    .wr_ask_row         (u_cold.wr_ask_row),
    .wr_bid_state       (u_cold.wr_bid_state),
    .wr_ask_state       (u_cold.wr_ask_state),
    .write_unbind       (u_cold.write_unbind_reg)
);
