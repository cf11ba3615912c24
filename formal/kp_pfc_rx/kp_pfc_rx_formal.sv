// Pause timers of PFC reception, one port.
// Every input is free except PFC_RX_RATE and PFC_RX_LIMIT, which are taken during
// reset and held. The rate is kept at 65,536 or more, so that a quantum is two cycles
// or less, and the limit at 3 or less. Pause times are kept at 7 or less, because
// the solver did not end within five minutes with the full 16 bits; the unit tests
// cover the larger times up to 0xFFFF.
// The properties: a priority is paused exactly when its timer ran and was enabled a
// cycle before, a timer starts only on a load, a running timer has seen no more ticks
// than its time and stops on the tick after that, and the port is busy while a timer
// runs.
module kp_pfc_rx_formal (
    input logic clk,
    input logic in_valid,
    input logic [7:0] in_enable,
    input logic [8*16-1:0] in_time,
    input logic [7:0] in_en,
    input logic [16:0] in_rate,
    input logic [15:0] in_limit,
    input logic in_tick
);

  localparam int PRIOS = 8;
  localparam int TIME_W = 16;
  localparam int PE_W = 136;
  localparam logic [16:0] RATE_MIN = 17'd65536;
  localparam logic [15:0] LIMIT_MAX = 16'd3;
  localparam logic [15:0] TIME_MAX = 16'd7;

  // reset for the first two cycles
  logic [1:0] boot_q = 2'd0;
  always_ff @(posedge clk) begin
    if (boot_q != 2'd2) boot_q <= boot_q + 2'd1;
  end
  wire rst_n = boot_q == 2'd2;

  // rate and limit are taken during reset and held
  logic [16:0] rate_q;
  logic [15:0] limit_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_q  <= in_rate;
      limit_q <= in_limit;
    end
  end
  always_comb begin
    assume (in_rate >= RATE_MIN);
    assume (in_limit <= LIMIT_MAX);
    for (int i = 0; i < PRIOS; i++) assume (in_time[i*TIME_W+:TIME_W] <= TIME_MAX);
    if (rst_n) begin
      assume (rate_q >= RATE_MIN);
      assume (limit_q <= LIMIT_MAX);
    end
  end

  wire [PRIOS-1:0] tx_pause;
  wire [PRIOS-1:0] pr_ev_xoff;
  wire [PRIOS-1:0] pr_stuck;
  wire pr_busy;

  kp_pfc_rx #(
      .NUM_PORTS(1)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .scan_en(1'b0),
      .ig_pause_valid(in_valid),
      .ig_pause_event({in_time, in_enable}),
      .cs_pfc_rx_en(in_en),
      .cs_pfc_rx_rate(rate_q),
      .cs_pfc_rx_limit(limit_q),
      .cs_tick(in_tick),
      .tx_pause(tx_pause),
      .pr_ev_xoff(pr_ev_xoff),
      .pr_stuck(pr_stuck),
      .pr_busy(pr_busy)
  );

  wire [PRIOS-1:0] run = u_rx.g_port[0].u_port.run;
  wire tick = u_rx.g_port[0].u_port.tick_q;
  wire [PRIOS-1:0] load = in_valid ? in_enable : '0;

  logic [PRIOS-1:0] run_q;
  logic [PRIOS-1:0] load_q;
  logic [PRIOS-1:0] paused_q;

  always_ff @(posedge clk) begin
    run_q <= run;
    load_q <= load;
    paused_q <= run & in_en;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (tx_pause == paused_q);
      assert ((run == '0) || pr_busy);
      assert ((run & ~run_q & ~load_q) == '0);
    end
  end

  // ticks seen by each timer since its last load
  for (genvar i = 0; i < PRIOS; i++) begin : g_prio
    logic [TIME_W-1:0] time_q;
    logic [TIME_W:0] ticks_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        time_q  <= '0;
        ticks_q <= '0;
      end else if (load[i]) begin
        time_q  <= in_time[i*TIME_W+:TIME_W];
        ticks_q <= '0;
      end else if (run[i] && tick && (ticks_q != '1)) begin
        ticks_q <= ticks_q + 1'b1;
      end
    end

    wire [TIME_W-1:0] count = u_rx.g_port[0].u_port.g_timer[i].count_q;
    wire skip = u_rx.g_port[0].u_port.g_timer[i].skip_q;

    always_ff @(posedge clk) begin
      if (rst_n) begin
        if (run[i]) assert (ticks_q <= {1'b0, time_q});
        if (run_q[i] && !run[i] && !load_q[i]) assert (ticks_q == {1'b0, time_q} + 1'b1);
      end
    end

    // the timer's own state against the ticks, which makes the properties inductive
    always_ff @(posedge clk) begin
      if (rst_n) begin
        if (run[i]) assert (ticks_q + {1'b0, count} == {1'b0, time_q} + {16'd0, !skip});
        if (run[i] && skip) assert (ticks_q == '0);
        if (!run[i]) assert ((count == '0) && !skip);
      end
    end
  end

endmodule
