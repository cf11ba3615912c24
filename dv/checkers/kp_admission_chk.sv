module kp_admission_chk (
    input logic clk,
    input logic rst_n,
    input logic pa_he_valid,
    input logic ad_dec_valid,
    input logic ad_enq_valid,
    input logic ad_drop_valid
);

  localparam int DEC_LATENCY = 4;

  // one decision per header event, in order, a fixed time later
  int events;
  int decisions;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= 0;
      decisions <= 0;
    end else begin
      events <= events + int'(pa_he_valid);
      decisions <= decisions + int'(ad_dec_valid);
    end
  end

  a_decision_latency :
  assert property (@(posedge clk) disable iff (!rst_n) pa_he_valid |-> ##DEC_LATENCY ad_dec_valid);

  a_decision_has_event :
  assert property (@(posedge clk) disable iff (!rst_n) ad_dec_valid |-> $past(
      pa_he_valid, DEC_LATENCY
  ));

  a_decision_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (decisions <= events) && (events - decisions <= DEC_LATENCY));

  a_enqueue_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(ad_enq_valid && ad_drop_valid));

endmodule

bind kp_admission kp_admission_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .pa_he_valid  (pa_he_valid),
    .ad_dec_valid (ad_dec_valid),
    .ad_enq_valid (ad_enq_valid),
    .ad_drop_valid(ad_drop_valid)
);
