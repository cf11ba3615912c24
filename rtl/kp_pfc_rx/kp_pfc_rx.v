module kp_pfc_rx (
    clk,
    rst_n,
    scan_en,
    ig_pause_valid,
    ig_pause_event,
    cs_pfc_rx_en,
    cs_pfc_rx_rate,
    cs_pfc_rx_limit,
    cs_tick,
    tx_pause,
    pr_ev_xoff,
    pr_stuck,
    pr_busy
);

  parameter NUM_PORTS = 1;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_records.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NQ = NUM_PORTS * KP_PRIOS;

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire [NUM_PORTS-1:0] ig_pause_valid;
  input wire [NUM_PORTS*KP_PE_W-1:0] ig_pause_event;
  input wire [NQ-1:0] cs_pfc_rx_en;
  input wire [NUM_PORTS*KP_PFC_RX_RATE_W-1:0] cs_pfc_rx_rate;
  input wire [NUM_PORTS*KP_PFC_RX_LIMIT_W-1:0] cs_pfc_rx_limit;
  input wire cs_tick;
  output wire [NQ-1:0] tx_pause;
  output wire [NQ-1:0] pr_ev_xoff;
  output wire [NQ-1:0] pr_stuck;
  output wire [NUM_PORTS-1:0] pr_busy;

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      wire [KP_PE_W-1:0] pause_event = ig_pause_event[p*KP_PE_W+:KP_PE_W];

      kp_pfc_rx_port u_port (
          .clk(clk),
          .rst_n(rst_n),
          .scan_en(scan_en),
          .ev_valid(ig_pause_valid[p]),
          .ev_enable(pause_event[KP_PE_ENABLE_LSB+:KP_PRIOS]),
          .ev_time(pause_event[KP_PE_TIME_LSB+:KP_PRIOS*KP_PAUSE_TIME_W]),
          .cs_en(cs_pfc_rx_en[p*KP_PRIOS+:KP_PRIOS]),
          .cs_rate(cs_pfc_rx_rate[p*KP_PFC_RX_RATE_W+:KP_PFC_RX_RATE_W]),
          .cs_limit(cs_pfc_rx_limit[p*KP_PFC_RX_LIMIT_W+:KP_PFC_RX_LIMIT_W]),
          .cs_tick(cs_tick),
          .pause(tx_pause[p*KP_PRIOS+:KP_PRIOS]),
          .ev_xoff(pr_ev_xoff[p*KP_PRIOS+:KP_PRIOS]),
          .stuck(pr_stuck[p*KP_PRIOS+:KP_PRIOS]),
          .busy(pr_busy[p])
      );
    end
  endgenerate

endmodule
