module kp_ingress_port_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       take,
    input logic       overflow,
    input logic       fill_free,
    input logic       abort_close,
    input logic       abort_pend_q,
    input logic       slot_grant,
    input logic       slot_ready,
    input logic [1:0] acc_ready_q,
    input logic       port_busy,
    input logic       frame_start,
    input logic       abort_now
);

  // the accumulator never overflows at the rated load, and a beat only lands in a free slot;
  // an overload test turns the first check off to see the frame end with an abort cell instead
`ifndef KP_CHK_ALLOW_OVERLOAD
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow);
`endif

  a_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> fill_free);

  a_abort_free :
  assert property (@(posedge clk) disable iff (!rst_n) abort_close |-> fill_free);

  a_grant_ready :
  assert property (@(posedge clk) disable iff (!rst_n) slot_grant |-> slot_ready);

  a_busy_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (acc_ready_q != 2'b00 || abort_pend_q) |-> port_busy);

  a_no_start_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_start && abort_now));

endmodule

bind kp_ingress_port kp_ingress_port_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .take        (take),
    .overflow    (overflow),
    .fill_free   (fill_free),
    .abort_close (abort_close),
    .abort_pend_q(abort_pend_q),
    .slot_grant  (slot_grant),
    .slot_ready  (slot_ready),
    .acc_ready_q (acc_ready_q),
    .port_busy   (port_busy),
    .frame_start (frame_start),
    .abort_now   (abort_now)
);
