// Cell conservation of one bank's free list against any traffic the unit can send it.
// This part is proved by induction; the whole unit is checked to a bound in
// kp_link_formal.
module kp_link_free_formal #(
    parameter int ROWS = 4
) (
    input logic clk,
    input logic in_pop,
    input logic in_push0,
    input logic [$clog2(ROWS)-1:0] in_push0_row,
    input logic in_push1,
    input logic [$clog2(ROWS)-1:0] in_push1_row,
    input logic in_sleep_go,
    input logic in_wake_go
);

  localparam int ROW_W = $clog2(ROWS);
  localparam int CNT_W = ROW_W + 1;
  localparam int PUSH_DEPTH = 4;
  localparam int PI_W = $clog2(PUSH_DEPTH);
  localparam int WAKE_CYCLES = 4;

  // reset in the first cycle
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  wire fl_avail_next;
  wire [ROW_W-1:0] fl_head;
  wire fl_push1_room;
  wire fl_live;
  wire fl_free_nz;
  wire fl_parity_err;
  wire fl_busy;

  // sleep and wake as the buffer drives them
  logic sleep_q;
  logic [2:0] wake_q;
  wire awake = !sleep_q && wake_q == 3'(WAKE_CYCLES);

  // the unit pops only an available head and frees only allocated rows
  // The unit registers the head flag from fl_avail_next, which the bound checker
  // holds equal to this one, so the proof takes the head cache's own count.
  logic [ROWS-1:0] allocated_q;
  wire fl_avail = dut.head_count_q != '0;
  wire pop = in_pop && fl_avail;
  wire push0 = in_push0;
  wire push1 = in_push1 && fl_push1_room;

  always_comb begin
    if (push0) assume (allocated_q[in_push0_row]);
    if (push1) assume (allocated_q[in_push1_row]);
    if (push0 && push1) assume (in_push0_row != in_push1_row);
    if (sleep_q) assume (!pop && !push0 && !push1);
  end

  kp_link_free #(
      .ROWS(ROWS),
      .PUSH_DEPTH(PUSH_DEPTH)
  ) dut (
      .clk(clk),
      .scan_en(1'b0),
      .rst_n(rst_n),
      .fl_sleep(sleep_q),
      .fl_bank_awake(awake),
      .fl_pop(pop),
      .fl_push0_valid(push0),
      .fl_push0_row(in_push0_row),
      .fl_push1_valid(push1),
      .fl_push1_row(in_push1_row),
      .fl_avail_next(fl_avail_next),
      .fl_head(fl_head),
      .fl_push1_room(fl_push1_room),
      .fl_live(fl_live),
      .fl_free_nz(fl_free_nz),
      .fl_parity_err(fl_parity_err),
      .fl_busy(fl_busy)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      sleep_q <= 1'b0;
      wake_q <= 3'(WAKE_CYCLES);
    end else begin
      if (pop) allocated_q[fl_head] <= 1'b1;
      if (push0) allocated_q[in_push0_row] <= 1'b0;
      if (push1) allocated_q[in_push1_row] <= 1'b0;
      if (!sleep_q && in_sleep_go && allocated_q == '0 && !pop) begin
        sleep_q <= 1'b1;
      end else if (sleep_q && in_wake_go) begin
        sleep_q <= 1'b0;
        wake_q <= 3'd0;
      end else if (!sleep_q && wake_q != 3'(WAKE_CYCLES)) begin
        wake_q <= wake_q + 3'd1;
      end
    end
  end

  // The free-list ram is modelled here by what was written to it, and its read data is
  // assumed to be that word. The ram itself is tested on its own, and the proof then does
  // not depend on where the ram wrapper keeps its array.
  logic [ROW_W:0] stack_q[ROWS];
  logic [ROW_W-1:0] read_addr_q;

  always_ff @(posedge clk) begin
    if (dut.ram_write) stack_q[dut.ram_addr] <= {^dut.spill_row, dut.spill_row};
    read_addr_q <= dut.ram_addr;
  end

  always_comb begin
    if (rst_n && dut.read_pending_q) assume (dut.ram_rdata == stack_q[read_addr_q]);
  end

  // count the copies of each row: allocated, in the head cache, the push buffer,
  // the ram stack, the read in flight or above the bump pointer
  logic [3:0] copies[ROWS];
  logic [CNT_W-1:0] allocated_count;

  always_comb begin
    allocated_count = '0;
    for (int r = 0; r < ROWS; r++) begin
      copies[r] = 4'(allocated_q[r]) + 4'(r >= dut.bump_q);
      for (int i = 0; i < 2; i++) copies[r] += 4'(i < dut.head_count_q && dut.head_q[i] == r);
      for (int i = 0; i < PUSH_DEPTH; i++) copies[r] += 4'(i < dut.push_count_q && dut.push_q[PI_W'(32'(dut.push_rd_q) + i)] == r);
      for (int i = 0; i < ROWS; i++) begin
        copies[r] += 4'(i < dut.stack_count_q && stack_q[i][ROW_W-1:0] == r);
      end
      copies[r] += 4'(dut.read_pending_q && dut.ram_rdata[ROW_W-1:0] == r);
      allocated_count += CNT_W'(allocated_q[r]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < ROWS; r++) assert (copies[r] == 4'd1);
      assert (dut.alloc_q == allocated_count);
      assert (dut.head_count_q <= 2'd2);
      assert (32'(dut.push_count_q) <= PUSH_DEPTH);
      assert (32'(dut.bump_q) <= ROWS);
      assert (fl_push1_room == (32'(dut.push_count_q) <= PUSH_DEPTH - 2));
      assert (!fl_parity_err);
      if (dut.read_pending_q) assert (32'(dut.stack_count_q) < ROWS);
      if (dut.read_pending_q) assert (!(^dut.ram_rdata));
      for (int i = 0; i < ROWS; i++) begin
        if (i < dut.stack_count_q) assert (!(^stack_q[i]));
      end
    end
  end

endmodule
