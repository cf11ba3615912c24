module kp_csr_stats (
    clk,
    rst_n,
    scan_en,
    ig_ev,
    ic_ev,
    ad_ev,
    ad_carve_ev,
    pf_ev,
    ad_gev,
    ad_overrun_ev,
    ig_pause_valid,
    ig_ctrl_ev,
    pr_ev_xoff,
    sc_ev_host_pkt,
    bf_ev_ecc_corr,
    bf_ev_ecc_uncorr,
    bf_wr_nofree,
    pf_ev_storm,
    rd_pstat,
    rd_port_idx,
    rd_counter,
    stat_value
);

  parameter NUM_PORTS = 1;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_stats.vh"
  // verilator lint_on UNUSEDPARAM

  localparam STAT_W = 64;
  localparam GSTAT_USED = KP_GS_DROP_OVERRUN + 1;

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire [NUM_PORTS*KP_IG_EV_W-1:0] ig_ev;
  input wire [NUM_PORTS*KP_IC_EV_W-1:0] ic_ev;
  input wire [NUM_PORTS*KP_AD_EV_W-1:0] ad_ev;
  input wire [NUM_PORTS*KP_AD_CARVE_EV_W-1:0] ad_carve_ev;
  input wire [NUM_PORTS*KP_PF_EV_W-1:0] pf_ev;
  input wire [KP_AD_GEV_W-1:0] ad_gev;
  input wire [NUM_PORTS-1:0] ad_overrun_ev;
  input wire [NUM_PORTS-1:0] ig_pause_valid;
  input wire [NUM_PORTS-1:0] ig_ctrl_ev;
  input wire [NUM_PORTS*KP_PRIOS-1:0] pr_ev_xoff;
  input wire sc_ev_host_pkt;
  input wire bf_ev_ecc_corr;
  input wire bf_ev_ecc_uncorr;
  input wire bf_wr_nofree;
  input wire pf_ev_storm;
  input wire rd_pstat;
  input wire [KP_PORT_W-1:0] rd_port_idx;
  input wire [4:0] rd_counter;
  output reg [STAT_W-1:0] stat_value;

  // event vectors in counter order
  wire [NUM_PORTS*KP_PS_COUNT-1:0] port_inc;
  wire [GSTAT_USED-1:0] global_inc;

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port_events
      assign port_inc[p*KP_PS_COUNT+:KP_PS_COUNT] = {
        ad_carve_ev[p*KP_AD_CARVE_EV_W+:KP_AD_CARVE_EV_W],
        pr_ev_xoff[p*KP_PRIOS+:KP_PRIOS],
        ig_ctrl_ev[p],
        ig_pause_valid[p],
        ad_overrun_ev[p],
        ig_ev[p*KP_IG_EV_W+KP_IG_EV_OVERFLOW],
        pf_ev[p*KP_PF_EV_W+:KP_PF_EV_W],
        ad_ev[p*KP_AD_EV_W+:KP_AD_EV_W],
        ic_ev[p*KP_IC_EV_W+:KP_IC_EV_W],
        ig_ev[p*KP_IG_EV_W+:KP_IG_EV_OVERFLOW]
      };
    end
  endgenerate

  assign global_inc = {
    ad_gev[KP_AD_GEV_OVERRUN],
    pf_ev_storm,
    bf_wr_nofree,
    bf_ev_ecc_uncorr,
    bf_ev_ecc_corr,
    ad_gev[KP_AD_GEV_OVERRUN-1:0],
    sc_ev_host_pkt
  };

  // counters
  wire [NUM_PORTS*KP_PS_COUNT*STAT_W-1:0] port_count;
  wire [GSTAT_USED*STAT_W-1:0] global_count;

  genvar c;
  generate
    for (c = 0; c < NUM_PORTS * KP_PS_COUNT; c = c + 1) begin : g_port_counter
      kp_csr_counter #(
          .WIDTH(STAT_W)
      ) u_counter (
          .clk(clk),
          .scan_en(scan_en),
          .rst_n(rst_n),
          .inc(port_inc[c]),
          .value(port_count[c*STAT_W+:STAT_W])
      );
    end
    for (c = 0; c < GSTAT_USED; c = c + 1) begin : g_global_counter
      kp_csr_counter #(
          .WIDTH(STAT_W)
      ) u_counter (
          .clk(clk),
          .scan_en(scan_en),
          .rst_n(rst_n),
          .inc(global_inc[c]),
          .value(global_count[c*STAT_W+:STAT_W])
      );
    end
  endgenerate

  // read select
  integer n;
  integer sel_port;

  always @(*) begin
    stat_value = {STAT_W{1'b0}};
    for (sel_port = 0; sel_port < NUM_PORTS; sel_port = sel_port + 1) begin
      for (n = 0; n < KP_PS_COUNT; n = n + 1) begin
        if (rd_pstat && (rd_port_idx == sel_port[KP_PORT_W-1:0]) && (rd_counter == n[4:0])) begin
          stat_value = port_count[(sel_port*KP_PS_COUNT+n)*STAT_W+:STAT_W];
        end
      end
    end
    for (n = 0; n < GSTAT_USED; n = n + 1) begin
      if (!rd_pstat && (rd_counter == n[4:0])) begin
        stat_value = global_count[n*STAT_W+:STAT_W];
      end
    end
  end

endmodule
