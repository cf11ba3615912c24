module kp_link_free_chk #(
    parameter int ROWS = 2048,
    parameter int PUSH_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic fl_sleep,
    input logic fl_bank_awake,
    input logic fl_pop,
    input logic fl_avail_next,
    input logic fl_free_nz,
    input logic [$clog2(ROWS)-1:0] fl_head,
    input logic fl_push0_valid,
    input logic [$clog2(ROWS)-1:0] fl_push0_row,
    input logic fl_push1_valid,
    input logic [$clog2(ROWS)-1:0] fl_push1_row,
    input logic fl_parity_err,
    input logic fl_busy,
    input logic ram_awake,
    input logic [2:0] head_count_q,
    input logic [$clog2(PUSH_DEPTH+1)-1:0] push_count_q,
    input logic [$clog2(PUSH_DEPTH+1)-1:0] push_next_count,
    input logic [$clog2(ROWS)-1:0] pair_count_q,
    input logic [$clog2(ROWS):0] bump_q,
    input logic [$clog2(ROWS):0] alloc_q,
    input logic read_pending_q,
    input logic ram_read,
    input logic ram_write
);

  // rows handed out and not yet freed
  logic [ROWS-1:0] allocated;
  logic [$clog2(ROWS):0] allocated_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated <= '0;
      allocated_count <= '0;
    end else begin
      if (fl_pop) allocated[fl_head] <= 1'b1;
      if (fl_push0_valid) allocated[fl_push0_row] <= 1'b0;
      if (fl_push1_valid) allocated[fl_push1_row] <= 1'b0;
      allocated_count <= allocated_count + ($clog2(ROWS) + 1)'(fl_pop)
          - ($clog2(ROWS) + 1)'(fl_push0_valid) - ($clog2(ROWS) + 1)'(fl_push1_valid);
    end
  end

  // a row is popped only while free and pushed only while allocated, once
  a_pop_free :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) fl_pop |-> !allocated[fl_head]);

  a_push0_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) fl_push0_valid |-> allocated[fl_push0_row]);

  a_push1_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) fl_push1_valid |-> allocated[fl_push1_row]);

  a_pushes_distinct :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      fl_push0_valid && fl_push1_valid |-> fl_push0_row != fl_push1_row);

  a_alloc_count :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) alloc_q == allocated_count);

  // every row of the bank is either allocated or in exactly one part of the free list
  a_conserve :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      32'(alloc_q) + 32'(head_count_q) + 32'(push_count_q) + 2 * 32'(pair_count_q)
      + (ROWS - 32'(bump_q)) + 2 * 32'(read_pending_q) == ROWS);

  a_pop_avail :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) fl_pop |-> head_count_q != '0);

  // The spills drain two rows whenever the head cache leaves two, so three rows
  // at most wait in the push buffer, whatever the pushes.
  a_push_bound :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) 32'(push_count_q) <= PUSH_DEPTH - 1);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) 32'(push_next_count) <= PUSH_DEPTH - 1);

  a_spill_pair :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) ram_write |-> push_count_q >= 2);

  // the ram is reached only while the bank is awake, which every pop and push needs
  a_access_awake :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      fl_pop || fl_push0_valid || fl_push1_valid |-> fl_bank_awake && ram_awake);

  a_bump_bound :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) 32'(bump_q) <= ROWS);

  a_pair_bound :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) 2 * 32'(pair_count_q) <= ROWS);

  a_write_below_top :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) ram_write |-> 2 * 32'(pair_count_q) < ROWS);

  a_read_below_top :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) read_pending_q |-> 2 * 32'(pair_count_q) < ROWS);

  // a pair read in flight finds room for both rows
  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) read_pending_q |-> head_count_q <= 3'd2);

  // the error injection tests corrupt stored words on purpose and turn this check off
`ifndef KP_CHK_ALLOW_PARITY
  a_no_parity_err :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) !fl_parity_err);
`endif

  // the head flag formed ahead for the write bank choice matches the head cache
  // The attempt starts only out of reset, because the synchronized reset rises at
  // a clock edge that the registers still take as reset.
  a_avail_next :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      rst_n |=> (head_count_q != '0) == $past(fl_avail_next));

  a_free_flag :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) fl_free_nz == (32'(alloc_q) != ROWS));

  a_head_bound :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) head_count_q <= 3'd4);

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) !(ram_read && ram_write));

  // an idle list holds at most one row in the push buffer, and only with a full head cache
  a_idle_parked :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      !fl_busy |-> push_count_q == '0 || (push_count_q == 1 && head_count_q == 3'd4));

  // only a bank without allocated cells is put to sleep
  a_sleep_empty :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      fl_sleep |-> alloc_q == '0 && !fl_pop && !fl_push0_valid && !fl_push1_valid);

endmodule

bind kp_link_free kp_link_free_chk #(
    .ROWS(ROWS),
    .PUSH_DEPTH(PUSH_DEPTH)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fl_sleep(fl_sleep),
    .fl_bank_awake(fl_bank_awake),
    .fl_pop(fl_pop),
    .fl_avail_next(fl_avail_next),
    .fl_free_nz(fl_free_nz),
    .fl_head(fl_head),
    .fl_push0_valid(fl_push0_valid),
    .fl_push0_row(fl_push0_row),
    .fl_push1_valid(fl_push1_valid),
    .fl_push1_row(fl_push1_row),
    .fl_parity_err(fl_parity_err),
    .fl_busy(fl_busy),
    .ram_awake(ram_awake),
    .head_count_q(head_count_q),
    .push_count_q(push_count_q),
    .push_next_count(push_next_count),
    .pair_count_q(pair_count_q),
    .bump_q(bump_q),
    .alloc_q(alloc_q),
    .read_pending_q(read_pending_q),
    .ram_read(ram_read),
    .ram_write(ram_write)
);
