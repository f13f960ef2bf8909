// Output record queue in two-port RAM with a two-entry AXI4-Stream head and a pass-through when empty.
`include "ob_defs.vh"

module ob_outq #(
    parameter integer WIDTH = 256
) (
    input  wire             clk,
    input  wire             book_rst,
    input  wire             book_hold,
    input  wire             in_valid,
    input  wire [WIDTH-1:0] in_data,
    output wire             m_tvalid,
    input  wire             m_tready,
    output wire [WIDTH-1:0] m_tdata
);

  localparam integer DEPTH = `OB_OUTQ;
  localparam integer PTR_W = `OB_OUTQ_W;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [PTR_W:0] COUNT_ONE = 1;
  localparam [1:0] HEAD_EMPTY = 2'd0;
  localparam [1:0] HEAD_ONE = 2'd1;
  localparam [1:0] HEAD_FULL = 2'd2;

  // QUEUE STATE
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] wr_ptr_next;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_next;
  reg [PTR_W:0] ram_count_reg;
  reg [PTR_W:0] ram_count_next;
  reg inflight_reg;  // RAM read data arrives this cycle
  reg inflight_next;
  reg [1:0] head_count_reg;
  reg [1:0] head_count_next;
  reg [WIDTH-1:0] head0_reg;  // drives m_tdata
  reg [WIDTH-1:0] head0_next;
  reg [WIDTH-1:0] head1_reg;
  reg [WIDTH-1:0] head1_next;

  wire [WIDTH-1:0] ram_rd_data;

  // FLOW
  // A record that finds the queue empty is presented in its own cycle, and
  // the head takes it only if it is not taken at once. A record bypasses
  // the RAM only when nothing older is in the RAM or on its way out of it,
  // so the head stays in arrival order.
  wire head_empty = head_count_reg == HEAD_EMPTY;
  wire ram_empty = ram_count_reg == {(PTR_W + 1) {1'b0}};
  wire direct = in_valid && head_empty && ram_empty && !inflight_reg;
  wire pop = m_tvalid && m_tready;
  wire pop_head = pop && !head_empty;
  wire head_room = (head_count_reg != HEAD_FULL) || pop_head;
  wire bypass = in_valid && ram_empty && !inflight_reg && head_room;
  wire ram_write = in_valid && !bypass;

  // A read is issued only if its data will find room in the head next cycle
  // even when nothing is taken then.
  wire [2:0] head_after = {1'b0, head_count_reg} + {2'b00, inflight_reg} - {2'b00, pop_head};
  wire ram_read = !ram_empty && (head_after <= 3'd1);

  wire arrive = (inflight_reg || bypass) && !(direct && pop);
  wire [WIDTH-1:0] arrive_data = inflight_reg ? ram_rd_data : in_data;

  always @* begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    ram_count_next = ram_count_reg;
    inflight_next = ram_read;
    head_count_next = head_count_reg;
    head0_next = head0_reg;
    head1_next = head1_reg;

    if (ram_write) begin
      wr_ptr_next = wr_ptr_reg + PTR_ONE;
    end
    if (ram_read) begin
      rd_ptr_next = rd_ptr_reg + PTR_ONE;
    end
    if (ram_write && !ram_read) begin
      ram_count_next = ram_count_reg + COUNT_ONE;
    end else if (!ram_write && ram_read) begin
      ram_count_next = ram_count_reg - COUNT_ONE;
    end

    // HEAD REGISTERS
    case ({
      pop_head, arrive
    })
      2'b01: begin
        if (head_count_reg == HEAD_EMPTY) begin
          head0_next = arrive_data;
        end else begin
          head1_next = arrive_data;
        end
        head_count_next = head_count_reg + 2'd1;
      end
      2'b10: begin
        head0_next = head1_reg;
        head_count_next = head_count_reg - 2'd1;
      end
      2'b11: begin
        if (head_count_reg == HEAD_ONE) begin
          head0_next = arrive_data;
        end else begin
          head0_next = head1_reg;
          head1_next = arrive_data;
        end
      end
      default: begin
      end
    endcase
  end

  always @(posedge clk) begin
    if (book_rst) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      ram_count_reg <= {(PTR_W + 1) {1'b0}};
      inflight_reg <= 1'b0;
      head_count_reg <= HEAD_EMPTY;
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      ram_count_reg <= ram_count_next;
      inflight_reg <= inflight_next;
      head_count_reg <= head_count_next;
    end
  end

  // Head data needs no reset, because head_count guards it.
  always @(posedge clk) begin
    head0_reg <= head0_next;
    head1_reg <= head1_next;
  end

  // QUEUE RAM
  ob_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(PTR_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rd_data),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr_reg),
      .wr_data(in_data)
  );

  // Nothing is presented while the book reset is held. The queue itself is
  // cleared by book_rst a cycle later.
  assign m_tvalid = (!head_empty || direct) && !book_hold;
  assign m_tdata  = head_empty ? in_data : head0_reg;

endmodule
