module kp_pfc (
    clk,
    rst_n,
    scan_en,
    ad_pp_occ,
    ad_pp_hdrm_nz,
    ad_pp_pending,
    ad_enq_valid,
    ad_enq_qid,
    ad_enq_hdrm,
    lk_rel0_valid,
    lk_rel0_qid,
    cs_floor,
    cs_xoff,
    cs_xon,
    cs_lossless_mask,
    cs_mac_addr,
    cs_pause_quanta,
    cs_refresh,
    cs_wd_time,
    cs_tick,
    pfc_req,
    pfc_gnt,
    pfc_tdata,
    pfc_tkeep,
    pfc_tvalid,
    pfc_tready,
    pfc_tlast,
    pf_xoff,
    pf_drop_mode,
    pf_ev,
    pf_ev_storm,
    pf_busy
);

  parameter NUM_PORTS = 1;
  parameter MAC_W = 512;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_stats.vh"
  // verilator lint_on UNUSEDPARAM

  localparam KEEP_W = MAC_W / 8;
  localparam NQ = NUM_PORTS * KP_PRIOS;
  localparam REFRESH_W = 20;

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire [NQ*KP_CNT_W-1:0] ad_pp_occ;
  input wire [NQ-1:0] ad_pp_hdrm_nz;
  input wire [NQ-1:0] ad_pp_pending;
  input wire ad_enq_valid;
  input wire [KP_QID_W-1:0] ad_enq_qid;
  input wire ad_enq_hdrm;
  input wire lk_rel0_valid;
  input wire [KP_QID_W-1:0] lk_rel0_qid;
  input wire [NQ*KP_CNT_W-1:0] cs_floor;
  input wire [NQ*KP_CNT_W-1:0] cs_xoff;
  input wire [NQ*KP_CNT_W-1:0] cs_xon;
  input wire [NQ-1:0] cs_lossless_mask;
  input wire [NUM_PORTS*48-1:0] cs_mac_addr;
  input wire [NUM_PORTS*16-1:0] cs_pause_quanta;
  input wire [NUM_PORTS*REFRESH_W-1:0] cs_refresh;
  input wire [KP_TIME_W-1:0] cs_wd_time;
  input wire cs_tick;
  output wire [NUM_PORTS-1:0] pfc_req;
  input wire [NUM_PORTS-1:0] pfc_gnt;
  output wire [NUM_PORTS*MAC_W-1:0] pfc_tdata;
  output wire [NUM_PORTS*KEEP_W-1:0] pfc_tkeep;
  output wire [NUM_PORTS-1:0] pfc_tvalid;
  input wire [NUM_PORTS-1:0] pfc_tready;
  output wire [NUM_PORTS-1:0] pfc_tlast;
  output wire [NQ-1:0] pf_xoff;
  output wire [NQ-1:0] pf_drop_mode;
  output wire [NUM_PORTS*KP_PF_EV_W-1:0] pf_ev;
  output wire pf_ev_storm;
  output wire [NUM_PORTS-1:0] pf_busy;

  // per-queue threshold tests
  wire [NQ-1:0] q_above_xoff;
  wire [NQ-1:0] q_below_xon;
  wire [NQ-1:0] q_empty;
  wire [NQ-1:0] q_enq_hit;
  wire [NQ-1:0] q_rel;

  genvar q;
  generate
    for (q = 0; q < NQ; q = q + 1) begin : g_queue
      localparam [KP_QID_W-1:0] QID = q;
      wire [KP_CNT_W-1:0] occ = ad_pp_occ[q*KP_CNT_W+:KP_CNT_W];
      wire [KP_CNT_W:0] xoff_level = cs_floor[q*KP_CNT_W+:KP_CNT_W] + cs_xoff[q*KP_CNT_W+:KP_CNT_W];
      wire [KP_CNT_W:0] xon_level = cs_floor[q*KP_CNT_W+:KP_CNT_W] + cs_xon[q*KP_CNT_W+:KP_CNT_W];

      assign q_above_xoff[q] = {1'b0, occ} > xoff_level;
      assign q_empty[q] = occ == {KP_CNT_W{1'b0}};

      // an empty queue counts as below XON, because with FLOOR and XON at 0 the
      // comparison alone never holds and the queue would stay in XOFF
      assign q_below_xon[q] = ({1'b0, occ} < xon_level) || q_empty[q];

      assign q_enq_hit[q] = ad_enq_qid == QID;
      assign q_rel[q] = lk_rel0_valid && (lk_rel0_qid == QID);
    end
  endgenerate

  // enqueue stage
  reg enq_valid_s1;
  reg [NQ-1:0] enq_sel_s1;
  reg enq_cross_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_valid_s1 <= 1'b0;
      enq_sel_s1   <= {NQ{1'b0}};
      enq_cross_s1 <= 1'b0;
    end else begin
      enq_valid_s1 <= ad_enq_valid;
      if (ad_enq_valid) begin
        enq_sel_s1   <= q_enq_hit;
        enq_cross_s1 <= ad_enq_hdrm || |(q_enq_hit & q_above_xoff);
      end
    end
  end

  wire [NQ-1:0] enter_s1 = (enq_valid_s1 && enq_cross_s1) ? (enq_sel_s1 & cs_lossless_mask) : {NQ{1'b0}};

  // storm arbitration, one queue per cycle
  wire [NQ-1:0] storm_trip;
  wire [NQ-1:0] storm_grant = storm_trip & (~storm_trip + 1'b1);
  reg storm_ev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      storm_ev_q <= 1'b0;
    end else begin
      storm_ev_q <= |storm_trip;
    end
  end

  assign pf_ev_storm = storm_ev_q;

  // ports
  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      wire gate_clk;
      wire port_busy;
      wire [KP_PRIOS-1:0] enter = enter_s1[p*KP_PRIOS+:KP_PRIOS];
      wire gate_en = port_busy || (|enter);
      wire gnt_take;
      wire [KP_PRIOS-1:0] frame_cev;
      wire [KP_PRIOS-1:0] frame_xoff;
      wire tx_active;
      wire tx_ending;

      // pfc state runs only while this port has pause work
      kp_clock_gate u_clock_gate (
          .clk(clk),
          .gate_en(gate_en),
          .test_en(scan_en),
          .gate_clk(gate_clk)
      );

      kp_pfc_port #(
          .REFRESH_W(REFRESH_W)
      ) u_port (
          .clk(gate_clk),
          .rst_n(rst_n),
          .enter(enter),
          .below_xon(q_below_xon[p*KP_PRIOS+:KP_PRIOS]),
          .hdrm_nz(ad_pp_hdrm_nz[p*KP_PRIOS+:KP_PRIOS]),
          .pending(ad_pp_pending[p*KP_PRIOS+:KP_PRIOS]),
          .empty(q_empty[p*KP_PRIOS+:KP_PRIOS]),
          .lossless(cs_lossless_mask[p*KP_PRIOS+:KP_PRIOS]),
          .rel(q_rel[p*KP_PRIOS+:KP_PRIOS]),
          .storm_grant(storm_grant[p*KP_PRIOS+:KP_PRIOS]),
          .cs_refresh(cs_refresh[p*REFRESH_W+:REFRESH_W]),
          .cs_wd_time(cs_wd_time),
          .cs_tick(cs_tick),
          .pfc_gnt(pfc_gnt[p]),
          .tx_active(tx_active),
          .tx_ending(tx_ending),
          .pfc_req(pfc_req[p]),
          .gnt_take(gnt_take),
          .frame_cev(frame_cev),
          .frame_xoff(frame_xoff),
          .xoff(pf_xoff[p*KP_PRIOS+:KP_PRIOS]),
          .drop_mode(pf_drop_mode[p*KP_PRIOS+:KP_PRIOS]),
          .storm_trip(storm_trip[p*KP_PRIOS+:KP_PRIOS]),
          .busy(port_busy)
      );

      kp_pfc_tx #(
          .MAC_W(MAC_W)
      ) u_tx (
          .clk(gate_clk),
          .rst_n(rst_n),
          .gnt_take(gnt_take),
          .frame_cev(frame_cev),
          .frame_xoff(frame_xoff),
          .cs_mac_addr(cs_mac_addr[p*48+:48]),
          .cs_pause_quanta(cs_pause_quanta[p*16+:16]),
          .pfc_tdata(pfc_tdata[p*MAC_W+:MAC_W]),
          .pfc_tkeep(pfc_tkeep[p*KEEP_W+:KEEP_W]),
          .pfc_tvalid(pfc_tvalid[p]),
          .pfc_tready(pfc_tready[p]),
          .pfc_tlast(pfc_tlast[p]),
          .tx_active(tx_active),
          .tx_ending(tx_ending),
          .ev_xoff_frame(pf_ev[p*KP_PF_EV_W+KP_PS_PFC_XOFF_FRAMES-KP_PS_PFC_XOFF_FRAMES]),
          .ev_xon_frame(pf_ev[p*KP_PF_EV_W+KP_PS_PFC_XON_FRAMES-KP_PS_PFC_XOFF_FRAMES])
      );

      assign pf_busy[p] = port_busy;
    end
  endgenerate

endmodule
