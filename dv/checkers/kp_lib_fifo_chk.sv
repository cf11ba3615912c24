module kp_lib_fifo_chk #(
    parameter int DEPTH  = 4,
    parameter int BYPASS = 0,
    parameter int ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   wr_valid,
    input logic                   wr_ready,
    input logic                   rd_valid,
    input logic                   rd_ready,
    input logic [$clog2(DEPTH):0] count,
    input logic                   full,
    input logic                   empty,
    input logic [ADDR_WIDTH-1:0]  wr_ptr_q,
    input logic [ADDR_WIDTH-1:0]  rd_ptr_q,
    input logic [ADDR_WIDTH:0]    count_q,
    input logic                   full_q,
    input logic                   empty_q
);

  localparam int COUNT_WIDTH = $clog2(DEPTH) + 1;
  localparam logic [COUNT_WIDTH-1:0] COUNT_FULL = COUNT_WIDTH'(DEPTH);

  logic push;
  logic pop;

  assign push = wr_valid && wr_ready;
  assign pop  = rd_valid && rd_ready;

  generate
    if (BYPASS != 0) begin : g_bypass
      // a full queue takes a write only while it is read, and an empty one
      // offers the write on its read side
      a_ready_full :
      assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) wr_ready == (!full || rd_ready));

      a_valid_empty :
      assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) rd_valid == (!empty || wr_valid));
    end else begin : g_plain
      // no write when full
      a_no_write_full :
      assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) full |-> !wr_ready);

      a_no_push_full :
      assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) push |-> !full);

      // no read when empty
      a_no_read_empty :
      assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) empty |-> !rd_valid);

      a_no_pop_empty :
      assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) pop |-> !empty);
    end
  endgenerate

  // count in range
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) count <= COUNT_FULL);

  a_full_count :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) full == (count == COUNT_FULL));

  a_empty_count :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) empty == (count == '0));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) push && !pop |=> count == $past(
      count
  ) + 1'b1);

  a_count_step_pop :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) pop && !push |=> count == $past(
      count
  ) - 1'b1);

  a_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) push == pop |=> count == $past(count));

  // state held without a stored push or pop
  // A bypass write that meets an empty queue being read is passed through and
  // stored nowhere, so it is no event for the pointers.
  logic store_push;
  logic store_pop;

  assign store_push = push && !(BYPASS != 0 && empty && rd_ready);
  assign store_pop  = rd_ready && !empty;

  a_state_hold :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      !store_push && !store_pop |=> $stable(wr_ptr_q) && $stable(rd_ptr_q) && $stable(count_q) &&
      $stable(full_q) && $stable(empty_q));

  a_wr_ptr_step :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      store_push |=> wr_ptr_q == $past(wr_ptr_q) + 1'b1);

  a_rd_ptr_step :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      store_pop |=> rd_ptr_q == $past(rd_ptr_q) + 1'b1);

endmodule

bind kp_fifo kp_lib_fifo_chk #(
    .DEPTH (DEPTH),
    .BYPASS(BYPASS)
) u_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .count   (count),
    .full    (full),
    .empty   (empty),
    .wr_ptr_q(wr_ptr_q),
    .rd_ptr_q(rd_ptr_q),
    .count_q (count_q),
    .full_q  (full_q),
    .empty_q (empty_q)
);
