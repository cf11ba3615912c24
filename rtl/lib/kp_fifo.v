module kp_fifo #(
    parameter WIDTH  = 8,
    parameter DEPTH  = 4,
    parameter BYPASS = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   scan_en,
    input  wire                   wr_valid,
    output wire                   wr_ready,
    input  wire [      WIDTH-1:0] wr_data,
    output wire                   rd_valid,
    input  wire                   rd_ready,
    output wire [      WIDTH-1:0] rd_data,
    output wire [$clog2(DEPTH):0] count,
    output wire                   full,
    output wire                   empty
);

  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam [ADDR_WIDTH:0] COUNT_FULL = DEPTH;

  reg  [ADDR_WIDTH-1:0] wr_ptr_q;
  reg  [ADDR_WIDTH-1:0] rd_ptr_q;
  reg  [  ADDR_WIDTH:0] count_q;
  reg                   full_q;
  reg                   empty_q;

  wire                  push;
  wire                  pop = rd_ready && !empty_q;
  reg  [  ADDR_WIDTH:0] count_next;

  // occupancy
  always @(*) begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  // pointers, count and flags, clocked only on a push or a pop
  wire state_clk;

  kp_clock_gate u_state_gate (
      .clk(clk),
      .gate_en(push || pop),
      .test_en(scan_en),
      .gate_clk(state_clk)
  );

  always @(posedge state_clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {ADDR_WIDTH{1'b0}};
      rd_ptr_q <= {ADDR_WIDTH{1'b0}};
      count_q  <= {(ADDR_WIDTH + 1) {1'b0}};
      full_q   <= 1'b0;
      empty_q  <= 1'b1;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_next;
      full_q  <= (count_next == COUNT_FULL);
      empty_q <= (count_next == {(ADDR_WIDTH + 1) {1'b0}});
    end
  end

  // storage
  wire [WIDTH-1:0] head_data;

  kp_entry_store #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_store (
      .clk(clk),
      .scan_en(scan_en),
      .wr_en(push),
      .wr_addr(wr_ptr_q),
      .wr_data(wr_data),
      .rd_addr(rd_ptr_q),
      .rd_data(head_data)
  );

  // With BYPASS a write that meets an empty queue and a read in the same
  // cycle goes straight to the read side and is not stored, and a full queue
  // takes a write in a cycle in which it is read.
  generate
    if (BYPASS != 0) begin : g_bypass
      assign wr_ready = !full_q || rd_ready;
      assign rd_valid = !empty_q || wr_valid;
      assign rd_data  = empty_q ? wr_data : head_data;
      assign push     = wr_valid && wr_ready && !(empty_q && rd_ready);
    end else begin : g_plain
      assign wr_ready = !full_q;
      assign rd_valid = !empty_q;
      assign rd_data  = head_data;
      assign push     = wr_valid && !full_q;
    end
  endgenerate

  assign count = count_q;
  assign full  = full_q;
  assign empty = empty_q;

endmodule
