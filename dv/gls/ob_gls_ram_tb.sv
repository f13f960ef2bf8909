`timescale 1ns / 1ps

// One single-port array under random traffic against a reference array. KIND
// selects one macro behind ob_ram_tile_fakeram, and -1 the whole wrapper
// ob_ram_1rw in its synthesis view.
module ob_gls_ram_1rw_check #(
    parameter integer KIND   = -1,
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 21,
    parameter integer ADDR_W = 6,
    parameter integer SEED   = 1
) (
    input  wire        clk,
    input  wire        run,
    output reg  [31:0] errors,
    output reg  [31:0] reads
);

  reg               en = 1'b0;
  reg               we = 1'b0;
  reg  [ADDR_W-1:0] addr = {ADDR_W{1'b0}};
  reg  [ WIDTH-1:0] wdata = {WIDTH{1'b0}};
  wire [ WIDTH-1:0] rdata;

  generate
    if (KIND < 0) begin : g_wrapper
      ob_ram_1rw #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else begin : g_macro
      ob_ram_tile_fakeram #(
          .KIND  (KIND),
          .ADDR_W(ADDR_W),
          .WIDTH (WIDTH)
      ) u_ram (
          .clk  (clk),
          .ce   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end
  endgenerate

  // REFERENCE
  reg     [WIDTH-1:0] ref_mem          [0:DEPTH-1];
  reg                 ref_written      [0:DEPTH-1];
  reg     [WIDTH-1:0] ref_rdata;
  reg                 ref_known = 1'b0;
  reg                 read_seen = 1'b0;
  integer             seed = SEED;
  integer             word;
  integer             chunk;

  initial begin
    errors = 0;
    reads  = 0;
    for (word = 0; word < DEPTH; word = word + 1) ref_written[word] = 1'b0;
  end

  // The operation taken at an edge is applied one unit later, then the next
  // one is driven.
  always @(posedge clk) begin
    #1;
    if (en && we) begin
      ref_mem[addr]     = wdata;
      ref_written[addr] = 1'b1;
    end else if (en) begin
      ref_rdata = ref_mem[addr];
      ref_known = ref_written[addr];
      read_seen = 1'b1;
      reads     = reads + 1;
    end
    en   = run && ($random(seed) % 4 != 0);
    we   = ($random(seed) % 2 == 0);
    addr = $unsigned($random(seed)) % DEPTH;
    for (chunk = 0; chunk < WIDTH; chunk = chunk + 32) wdata[chunk+:32] = $random(seed);
  end

  // Read data stays that of the last read, and is X for a word never written
  always @(posedge clk) begin
    #8;
    if (read_seen && ref_known && rdata !== ref_rdata) begin
      errors = errors + 1;
      if (errors <= 5)
        $display(
            "ERROR 1rw kind %0d %0dx%0d: read data %h, expected %h",
            KIND,
            DEPTH,
            WIDTH,
            rdata,
            ref_rdata
        );
    end
    if (read_seen && !ref_known && rdata !== {WIDTH{1'bx}}) begin
      errors = errors + 1;
      if (errors <= 5)
        $display("ERROR 1rw kind %0d %0dx%0d: unwritten word reads %h", KIND, DEPTH, WIDTH, rdata);
    end
  end

endmodule

// The same for a one-read one-write array, KIND behind
// ob_ram_tile_fakeregfile or -1 for ob_ram_1r1w.
module ob_gls_ram_1r1w_check #(
    parameter integer KIND   = -1,
    parameter integer DEPTH  = 32,
    parameter integer WIDTH  = 46,
    parameter integer ADDR_W = 5,
    parameter integer SEED   = 1
) (
    input  wire        clk,
    input  wire        run,
    output reg  [31:0] errors,
    output reg  [31:0] reads
);

  reg               rd_en = 1'b0;
  reg  [ADDR_W-1:0] rd_addr = {ADDR_W{1'b0}};
  reg               wr_en = 1'b0;
  reg  [ADDR_W-1:0] wr_addr = {ADDR_W{1'b0}};
  reg  [ WIDTH-1:0] wr_data = {WIDTH{1'b0}};
  wire [ WIDTH-1:0] rd_data;

  generate
    if (KIND < 0) begin : g_wrapper
      ob_ram_1r1w #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );
    end else begin : g_macro
      ob_ram_tile_fakeregfile #(
          .KIND  (KIND),
          .ADDR_W(ADDR_W),
          .WIDTH (WIDTH)
      ) u_ram (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );
    end
  endgenerate

  // REFERENCE
  reg     [WIDTH-1:0] ref_mem          [0:DEPTH-1];
  reg                 ref_written      [0:DEPTH-1];
  reg     [WIDTH-1:0] ref_rdata;
  reg                 ref_known = 1'b0;
  reg                 read_seen = 1'b0;
  integer             seed = SEED;
  integer             word;
  integer             chunk;

  initial begin
    errors = 0;
    reads  = 0;
    for (word = 0; word < DEPTH; word = word + 1) ref_written[word] = 1'b0;
  end

  // Read before write at one edge
  always @(posedge clk) begin
    #1;
    if (rd_en) begin
      ref_rdata = ref_mem[rd_addr];
      ref_known = ref_written[rd_addr];
      read_seen = 1'b1;
      reads     = reads + 1;
    end
    if (wr_en) begin
      ref_mem[wr_addr]     = wr_data;
      ref_written[wr_addr] = 1'b1;
    end
    rd_en   = run && ($random(seed) % 2 == 0);
    rd_addr = $unsigned($random(seed)) % DEPTH;
    wr_en   = run && ($random(seed) % 2 == 0);
    wr_addr = ($random(seed) % 4 == 0) ? rd_addr : $unsigned($random(seed)) % DEPTH;
    for (chunk = 0; chunk < WIDTH; chunk = chunk + 32) wr_data[chunk+:32] = $random(seed);
  end

  always @(posedge clk) begin
    #8;
    if (read_seen && ref_known && rd_data !== ref_rdata) begin
      errors = errors + 1;
      if (errors <= 5)
        $display(
            "ERROR 1r1w kind %0d %0dx%0d: read data %h, expected %h",
            KIND,
            DEPTH,
            WIDTH,
            rd_data,
            ref_rdata
        );
    end
    if (read_seen && !ref_known && rd_data !== {WIDTH{1'bx}}) begin
      errors = errors + 1;
      if (errors <= 5)
        $display(
            "ERROR 1r1w kind %0d %0dx%0d: unwritten word reads %h", KIND, DEPTH, WIDTH, rd_data
        );
    end
  end

endmodule

module ob_gls_ram_tb;

  localparam integer PERIOD = 10;
  localparam integer CYCLES = 4000;
  localparam integer CHECKS = 14;

  reg clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  reg run = 1'b0;
  wire [31:0] errors[0:CHECKS-1];
  wire [31:0] reads[0:CHECKS-1];

  // EVERY MACRO KIND
  ob_gls_ram_1rw_check #(
      .KIND  (0),
      .DEPTH (64),
      .WIDTH (21),
      .ADDR_W(6),
      .SEED  (1)
  ) u_ram_0 (
      .clk(clk),
      .run(run),
      .errors(errors[0]),
      .reads(reads[0])
  );
  ob_gls_ram_1rw_check #(
      .KIND  (1),
      .DEPTH (64),
      .WIDTH (25),
      .ADDR_W(6),
      .SEED  (2)
  ) u_ram_1 (
      .clk(clk),
      .run(run),
      .errors(errors[1]),
      .reads(reads[1])
  );
  ob_gls_ram_1rw_check #(
      .KIND  (2),
      .DEPTH (64),
      .WIDTH (28),
      .ADDR_W(6),
      .SEED  (3)
  ) u_ram_2 (
      .clk(clk),
      .run(run),
      .errors(errors[2]),
      .reads(reads[2])
  );
  ob_gls_ram_1rw_check #(
      .KIND  (3),
      .DEPTH (64),
      .WIDTH (256),
      .ADDR_W(6),
      .SEED  (4)
  ) u_ram_3 (
      .clk(clk),
      .run(run),
      .errors(errors[3]),
      .reads(reads[3])
  );
  ob_gls_ram_1rw_check #(
      .KIND  (4),
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7),
      .SEED  (5)
  ) u_ram_4 (
      .clk(clk),
      .run(run),
      .errors(errors[4]),
      .reads(reads[4])
  );
  ob_gls_ram_1rw_check #(
      .KIND  (5),
      .DEPTH (256),
      .WIDTH (32),
      .ADDR_W(8),
      .SEED  (6)
  ) u_ram_5 (
      .clk(clk),
      .run(run),
      .errors(errors[5]),
      .reads(reads[5])
  );
  ob_gls_ram_1rw_check #(
      .KIND  (6),
      .DEPTH (256),
      .WIDTH (34),
      .ADDR_W(8),
      .SEED  (7)
  ) u_ram_6 (
      .clk(clk),
      .run(run),
      .errors(errors[6]),
      .reads(reads[6])
  );
  ob_gls_ram_1rw_check #(
      .KIND  (7),
      .DEPTH (256),
      .WIDTH (256),
      .ADDR_W(8),
      .SEED  (8)
  ) u_ram_7 (
      .clk(clk),
      .run(run),
      .errors(errors[7]),
      .reads(reads[7])
  );
  ob_gls_ram_1rw_check #(
      .KIND  (8),
      .DEPTH (2048),
      .WIDTH (39),
      .ADDR_W(11),
      .SEED  (9)
  ) u_ram_8 (
      .clk(clk),
      .run(run),
      .errors(errors[8]),
      .reads(reads[8])
  );
  ob_gls_ram_1r1w_check #(
      .KIND  (0),
      .DEPTH (32),
      .WIDTH (46),
      .ADDR_W(5),
      .SEED  (10)
  ) u_rf_0 (
      .clk(clk),
      .run(run),
      .errors(errors[9]),
      .reads(reads[9])
  );
  ob_gls_ram_1r1w_check #(
      .KIND  (1),
      .DEPTH (64),
      .WIDTH (64),
      .ADDR_W(6),
      .SEED  (11)
  ) u_rf_1 (
      .clk(clk),
      .run(run),
      .errors(errors[10]),
      .reads(reads[10])
  );
  ob_gls_ram_1r1w_check #(
      .KIND  (2),
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7),
      .SEED  (12)
  ) u_rf_2 (
      .clk(clk),
      .run(run),
      .errors(errors[11]),
      .reads(reads[11])
  );

  // WRAPPERS OVER SEVERAL MACRO ROWS
  ob_gls_ram_1rw_check #(
      .KIND  (-1),
      .DEPTH (600),
      .WIDTH (40),
      .ADDR_W(10),
      .SEED  (13)
  ) u_wrap_1rw (
      .clk(clk),
      .run(run),
      .errors(errors[12]),
      .reads(reads[12])
  );
  ob_gls_ram_1r1w_check #(
      .KIND  (-1),
      .DEPTH (200),
      .WIDTH (100),
      .ADDR_W(8),
      .SEED  (14)
  ) u_wrap_1r1w (
      .clk(clk),
      .run(run),
      .errors(errors[13]),
      .reads(reads[13])
  );

  integer check;
  integer total;

  initial begin
    repeat (2) @(posedge clk);
    run = 1'b1;
    repeat (CYCLES) @(posedge clk);
    run = 1'b0;
    repeat (4) @(posedge clk);
    #9;
    total = 0;
    for (check = 0; check < CHECKS; check = check + 1) begin
      total = total + errors[check];
      if (reads[check] < CYCLES / 8) begin
        total = total + 1;
        $display("ERROR check %0d: only %0d reads", check, reads[check]);
      end
    end
    $display("wrapper 1rw 600x40: %0d rows of kind %0d, wrapper 1r1w 200x100: %0d rows of kind %0d",
             u_wrap_1rw.g_wrapper.u_ram.g_macro.u_tiles.ROWS,
             u_wrap_1rw.g_wrapper.u_ram.g_macro.u_tiles.KIND,
             u_wrap_1r1w.g_wrapper.u_ram.g_macro.u_tiles.ROWS,
             u_wrap_1r1w.g_wrapper.u_ram.g_macro.u_tiles.KIND);
    if (total == 0) $display("MACRO MODELS PASS");
    else $display("MACRO MODELS FAIL %0d errors", total);
    $finish;
  end

endmodule
