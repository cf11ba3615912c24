// Cell conservation of one bank's free list against any traffic the unit can send it.
// This part is proved by induction; the whole unit is checked to a bound in
// kp_link_formal. Eight rows let the pushes outrun the four-entry push buffer.
module kp_link_free_formal #(
    parameter int ROWS = 8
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
  localparam int HALF_W = ROW_W + 1;
  localparam int PAIRS = ROWS / 2;
  localparam int PUSH_DEPTH = 4;
  localparam int PI_W = $clog2(PUSH_DEPTH);
  localparam int WAKE_CYCLES = 4;

  // reset in the first cycle
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  wire fl_avail_next;
  wire [ROW_W-1:0] fl_head;
  wire fl_live;
  wire fl_free_nz;
  wire fl_parity_err;
  wire fl_busy;

  // sleep and wake as the buffer drives them
  logic sleep_q;
  logic [2:0] wake_q;
  wire awake = !sleep_q && wake_q == 3'(WAKE_CYCLES);

  // The unit pops only a head flagged in the cycle before, and only in an awake
  // bank. It frees only allocated rows, so a bank that is not awake, having no
  // allocated row, takes no push either.
  logic [ROWS-1:0] allocated_q;
  logic avail_q;
  wire pop = in_pop && avail_q && awake;
  wire push0 = in_push0;
  wire push1 = in_push1;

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
      .fl_live(fl_live),
      .fl_free_nz(fl_free_nz),
      .fl_parity_err(fl_parity_err),
      .fl_busy(fl_busy)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      avail_q <= 1'b0;
      sleep_q <= 1'b0;
      wake_q <= 3'(WAKE_CYCLES);
    end else begin
      avail_q <= fl_avail_next;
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
  logic [2*HALF_W-1:0] stack_q[PAIRS];
  logic [ROW_W-1:0] read_addr_q;
  wire [HALF_W-1:0] write_low = dut.spill_low;
  wire [HALF_W-1:0] write_high = dut.spill_high;

  always_ff @(posedge clk) begin
    if (dut.ram_write) stack_q[dut.ram_addr[ROW_W-2:0]] <= {write_high, write_low};
    read_addr_q <= dut.ram_addr;
  end

  always_comb begin
    if (rst_n && dut.read_pending_q) assume (dut.ram_rdata == stack_q[read_addr_q[ROW_W-2:0]]);
  end

  // count the copies of each row: allocated, in the head cache, the push buffer,
  // the ram stack, the read in flight or above the bump pointer
  logic [3:0] copies[ROWS];
  logic [CNT_W-1:0] allocated_count;

  always_comb begin
    allocated_count = '0;
    for (int r = 0; r < ROWS; r++) begin
      copies[r] = 4'(allocated_q[r]) + 4'(r >= dut.bump_q);
      for (int i = 0; i < 4; i++) copies[r] += 4'(i < dut.head_count_q && dut.head_q[i] == r);
      for (int i = 0; i < PUSH_DEPTH; i++) copies[r] += 4'(i < dut.push_count_q && dut.push_q[PI_W'(32'(dut.push_rd_q) + i)] == r);
      for (int i = 0; i < PAIRS; i++) begin
        copies[r] += 4'(i < dut.pair_count_q && stack_q[i][ROW_W-1:0] == r);
        copies[r] += 4'(i < dut.pair_count_q && stack_q[i][HALF_W+:ROW_W] == r);
      end
      copies[r] += 4'(dut.read_pending_q && dut.ram_rdata[ROW_W-1:0] == r);
      copies[r] += 4'(dut.read_pending_q && dut.ram_rdata[HALF_W+:ROW_W] == r);
      allocated_count += CNT_W'(allocated_q[r]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < ROWS; r++) assert (copies[r] == 4'd1);
      if (pop) assert (!allocated_q[fl_head]);
      assert (avail_q == (dut.head_count_q != '0));
      assert (dut.alloc_q == allocated_count);
      assert (fl_live == (allocated_q != '0));
      assert (fl_free_nz == (allocated_count != CNT_W'(ROWS)));
      assert (dut.head_count_q <= 3'd4);
      assert (32'(dut.push_count_q) <= PUSH_DEPTH - 1);
      assert (32'(dut.push_next_count) <= PUSH_DEPTH - 1);
      assert (32'(dut.bump_q) <= ROWS);
      assert (32'(dut.pair_count_q) <= PAIRS);
      assert (!(dut.ram_write && dut.ram_read));
      if (dut.ram_write) assert (32'(dut.pair_count_q) < PAIRS);
      if (dut.read_pending_q) assert (32'(dut.pair_count_q) < PAIRS && dut.head_count_q <= 3'd2);
      assert (!fl_parity_err);
      if (dut.read_pending_q) assert (!(^dut.ram_rdata[HALF_W-1:0]) && !(^dut.ram_rdata[2*HALF_W-1:HALF_W]));
      for (int i = 0; i < PAIRS; i++) begin
        if (i < dut.pair_count_q) assert (!(^stack_q[i][HALF_W-1:0]) && !(^stack_q[i][2*HALF_W-1:HALF_W]));
      end
      if (dut.read_pending_q) assert (read_addr_q == dut.pair_count_q);

      // a bank with allocated rows is awake, and the wrapper agrees on it
      if (allocated_q != '0) assert (awake);
      assert (dut.ram_awake == awake);
      if (!sleep_q) assert (dut.u_ram.wake_count_q == wake_q);
      assert (dut.u_ram.awake_q == (dut.u_ram.wake_count_q == 3'(WAKE_CYCLES)));
    end
  end

  // reachability of the cases the proof is meant to cover
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (dut.ram_write);
      cover (dut.read_pending_q);
      cover (dut.ram_write && dut.take_push);
      cover (dut.push_count_q == 3'd3);
      cover (dut.push_count_q == 3'd1 && dut.head_count_q == 3'd4 && !fl_busy);
      cover (dut.read_pending_q && pop && push0 && push1);
    end
  end

endmodule
