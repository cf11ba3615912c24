module kp_admission_chk #(
    parameter int DEC_W = 102,
    parameter int NUM_PORTS = 1,
    parameter int GEV_W = 5,
    parameter int GEV_OVERRUN = 4,
    parameter int CNT_W = 15,
    parameter int DEPTH_W = 14,
    parameter int ENQD_LSB = 88
) (
    input logic clk,
    input logic rst_n,
    input logic pa_he_valid,
    input logic qc_overrun,
    input logic ad_dec_valid,
    input logic [DEC_W-1:0] ad_dec_data,
    input logic dq_push,
    input logic dq_ready,
    input logic mk_ready,
    input logic mk_drop,
    input logic ad_enq_valid,
    input logic ad_drop_valid,
    input logic [GEV_W-1:0] ad_gev,
    input logic [NUM_PORTS-1:0] ad_overrun_ev,
    input logic qc_he_valid_s2,
    input logic [$clog2(NUM_PORTS*8)-1:0] ad_qid_s2,
    input logic [NUM_PORTS*8*CNT_W-1:0] ad_pp_occ_all,
    input logic ec_dec_valid,
    input logic [DEC_W-1:0] ec_dec_data
);

  localparam int ADMIT_BIT = 2;

  // one decision per header event, in order
  int events;
  int decisions;
  int overruns;
  int drops_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= 0;
      decisions <= 0;
      overruns <= 0;
      drops_sent <= 0;
    end else begin
      events <= events + int'(pa_he_valid);
      decisions <= decisions + int'(ad_dec_valid);
      overruns <= overruns + int'(qc_overrun);
      drops_sent <= drops_sent + int'(ad_dec_valid && mk_drop);
    end
  end

  // four queued events, their turns with rollbacks and reserved cycles,
  // five pipeline stages and the decision queue
  a_decision_count :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      (decisions <= events) && (events - decisions <= 32));

  a_drops_sent :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) drops_sent <= overruns);

  a_overrun_decision :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      ad_dec_valid && mk_drop |-> !ad_dec_data[ADMIT_BIT]);

  // the queues never overflow
  a_mark_room :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) pa_he_valid |-> mk_ready);

  a_decision_room :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) dq_push |-> dq_ready);

  a_overrun_needs_event :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) qc_overrun |-> pa_he_valid);

  a_enqueue_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) !(ad_enq_valid && ad_drop_valid));

  // per-port overrun events add up to the global one
  a_overrun_ports :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      $countones(ad_overrun_ev) == int'(ad_gev[GEV_OVERRUN]));

  // The enqueue depth of a decision is the whole occupancy of its queue in
  // the cycle its header was in stage 2, saturated. The admission checker
  // holds the stage 2 depth of the ECN unit to the same counter.
  localparam int DEPTH_MAX = (1 << DEPTH_W) - 1;
  int occ_s2;
  logic [DEPTH_W-1:0] enq_depth_s2;

  always_comb begin
    occ_s2 = int'(ad_pp_occ_all[int'(ad_qid_s2)*CNT_W+:CNT_W]);
    enq_depth_s2 = DEPTH_W'((occ_s2 > DEPTH_MAX) ? DEPTH_MAX : occ_s2);
  end

  a_enq_depth :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      ec_dec_valid |-> $past(qc_he_valid_s2, 2) && (ec_dec_data[ENQD_LSB+:DEPTH_W] == $past(enq_depth_s2, 2)));

endmodule

bind kp_admission kp_admission_chk #(
    .DEC_W(KP_DEC_W),
    .NUM_PORTS(NUM_PORTS),
    .GEV_W(KP_AD_GEV_W),
    .GEV_OVERRUN(KP_AD_GEV_OVERRUN),
    .CNT_W(KP_CNT_W),
    .DEPTH_W(KP_DEPTH_W),
    .ENQD_LSB(KP_DEC_ENQD_LSB)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pa_he_valid   (pa_he_valid),
    .qc_overrun    (qc_overrun),
    .ad_dec_valid  (ad_dec_valid),
    .ad_dec_data   (ad_dec_data),
    .dq_push       (dq_push),
    .dq_ready      (dq_ready),
    .mk_ready      (mk_ready),
    .mk_drop       (mk_drop),
    .ad_enq_valid  (ad_enq_valid),
    .ad_drop_valid (ad_drop_valid),
    .ad_gev        (ad_gev),
    .ad_overrun_ev (ad_overrun_ev),
    .qc_he_valid_s2(qc_he_valid_s2),
    .ad_qid_s2     (ad_qid_s2),
    .ad_pp_occ_all (ad_pp_occ_all),
    .ec_dec_valid  (ec_dec_valid),
    .ec_dec_data   (ec_dec_data)
);
