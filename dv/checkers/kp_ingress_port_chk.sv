module kp_ingress_port_chk #(
    parameter int PTR_W = 8,
    parameter int DEPTH = 128
) (
    input logic             clk,
    input logic             rst_n,
    input logic             take,
    input logic             overflow,
    input logic             overflow_abort,
    input logic             cell_first,
    input logic [      1:0] queued_q,
    input logic             close_ok,
    input logic             push,
    input logic             push_abort,
    input logic             pop,
    input logic             abort_rewind,
    input logic             abort_pend_q,
    input logic             sync_q,
    input logic [PTR_W-1:0] wr_ptr_q,
    input logic [PTR_W-1:0] commit_ptr_q,
    input logic [PTR_W-1:0] rd_ptr_q,
    input logic [PTR_W-1:0] count_q,
    input logic             head_valid_q,
    input logic             slot_grant,
    input logic             slot_ready,
    input logic             port_busy,
    input logic             frame_start,
    input logic             abort_now,
    input logic             ctrl_beat,
    input logic             ctrl_open,
    input logic             beat_valid,
    input logic             beat_last,
    input logic             close_cell,
    input logic             close_last,
    input logic             runt,
    input logic             overflow_event
);

  // queue pointers
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) count_q == PTR_W'(wr_ptr_q - rd_ptr_q));

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) count_q <= DEPTH);

  a_commit_between :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) PTR_W'(commit_ptr_q - rd_ptr_q) <= count_q);

  a_uncommitted_one :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) PTR_W'(wr_ptr_q - commit_ptr_q) <= 1);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) push |-> count_q < DEPTH);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) !(close_ok && push_abort));

  a_rewind_alone :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) abort_rewind |-> !push && wr_ptr_q != commit_ptr_q);

  a_pop_committed :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) pop |-> commit_ptr_q != rd_ptr_q);

  // cell queue overflow
  localparam logic [PTR_W-1:0] FULL = PTR_W'(DEPTH);
  localparam logic [PTR_W-1:0] TWO_FREE = PTR_W'(DEPTH - 2);

  logic discard_q;
  logic abort_owed_q;
  logic frame_queued_q;

  wire frame_end = beat_valid && sync_q && beat_last;
  wire queued_before = frame_queued_q && !frame_start;
  wire no_room = close_cell && !runt && !close_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
      abort_owed_q <= 1'b0;
      frame_queued_q <= 1'b0;
    end else begin
      if (no_room && !beat_last) begin
        discard_q <= 1'b1;
      end else if (frame_end) begin
        discard_q <= 1'b0;
      end
      if (no_room && queued_before) begin
        abort_owed_q <= 1'b1;
      end else if (push_abort) begin
        abort_owed_q <= 1'b0;
      end
      if (take) begin
        frame_queued_q <= queued_before || close_ok;
      end
    end
  end

  // a first cell needs room for the second, and waits behind no abort cell
  a_first_room :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      close_cell && !runt && !queued_before
      |-> close_ok == (!abort_pend_q && (count_q <= TWO_FREE || (close_last && count_q != FULL))));

  a_later_room :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      close_cell && !runt && queued_before |-> close_ok == (count_q != FULL));

  a_overflow_event :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) overflow_event == no_room);

  // the rest of an overflowed frame is discarded up to its last beat
  a_discard_rest :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) discard_q |-> !take && !overflow_event);

  // the abort cell of a later overflow is queued in the first cycle with a free entry
  a_abort_owed :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) abort_owed_q |-> abort_pend_q);

  a_abort_at_room :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) abort_owed_q && count_q != FULL |-> push_abort);

  // a frame that overflows after its first cell has its header cells queued
  a_abort_after_headers :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) overflow && !cell_first |-> queued_q == 2'd2);

  a_abort_kind :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) overflow_abort |-> !abort_pend_q);

  // merge handshake and clocking
  a_grant_ready :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) slot_grant |-> slot_ready);

  a_ready_head :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) slot_ready == head_valid_q);

  a_busy_pending :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      (count_q != '0 || head_valid_q || abort_pend_q || !sync_q) |-> port_busy);

  a_take_in_sync :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) take |-> sync_q);

  // a control frame leaves no cell and holds the port's clock while it is open
  a_ctrl_no_cell :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) ctrl_beat |-> !take && !close_ok);

  a_busy_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) ctrl_open |-> port_busy);

  a_no_start_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) !(frame_start && abort_now));

endmodule

bind kp_ingress_port kp_ingress_port_chk #(
    .PTR_W(QUEUE_PTR_W),
    .DEPTH(QUEUE_DEPTH)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .take          (take),
    .overflow      (overflow),
    .overflow_abort(overflow_abort),
    .cell_first    (cell_first),
    .queued_q      (queued_q),
    .close_ok      (close_ok),
    .push          (push),
    .push_abort    (push_abort),
    .pop           (pop),
    .abort_rewind  (abort_rewind),
    .abort_pend_q  (abort_pend_q),
    .sync_q        (sync_q),
    .wr_ptr_q      (wr_ptr_q),
    .commit_ptr_q  (commit_ptr_q),
    .rd_ptr_q      (rd_ptr_q),
    .count_q       (count_q),
    .head_valid_q  (head_valid_q),
    .slot_grant    (slot_grant),
    .slot_ready    (slot_ready),
    .port_busy     (port_busy),
    .frame_start   (frame_start),
    .abort_now     (abort_now),
    .ctrl_beat     (ctrl_beat),
    .ctrl_open     (ctrl_open),
    .beat_valid    (ig_valid_s1),
    .beat_last     (ig_last_s1),
    .close_cell    (close_cell),
    .close_last    (close_last),
    .runt          (runt),
    .overflow_event(port_ev[KP_IG_EV_OVERFLOW])
);
