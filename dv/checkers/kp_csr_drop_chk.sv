module kp_csr_drop_chk (
    input logic clk,
    input logic rst_n,
    input logic ad_drop_valid,
    input logic event_in_ready,
    input logic event_full,
    input logic clear_q,
    input logic rd_req,
    input logic rd_grant,
    input logic rd_data_valid,
    input logic event_pop,
    input logic op_event_s1,
    input logic op_valid_s1
);

  // an event is never refused, so no increment is lost
  a_event_taken :
  assert property (@(posedge clk) disable iff (!rst_n) ad_drop_valid |-> event_in_ready && !event_full);

  // events come only after the counter clear, because the receive path is held until the qp clear
  a_no_event_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) ad_drop_valid |-> !clear_q);

  // one user of the read port a cycle, and read data one cycle after the grant
  a_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_grant && event_pop));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_req && !clear_q);

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |=> rd_data_valid);

  a_read_data_only :
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid |-> op_valid_s1 && !op_event_s1);

endmodule

bind kp_csr_drop kp_csr_drop_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ad_drop_valid(ad_drop_valid),
    .event_in_ready(event_in_ready),
    .event_full(event_full),
    .clear_q(clear_q),
    .rd_req(rd_req),
    .rd_grant(rd_grant),
    .rd_data_valid(rd_data_valid),
    .event_pop(event_pop),
    .op_event_s1(op_event_s1),
    .op_valid_s1(op_valid_s1)
);
