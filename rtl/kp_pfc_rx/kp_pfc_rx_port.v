module kp_pfc_rx_port (
    clk,
    rst_n,
    scan_en,
    ev_valid,
    ev_enable,
    ev_time,
    cs_en,
    cs_rate,
    cs_limit,
    cs_tick,
    pause,
    ev_xoff,
    stuck,
    busy
);

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam TIME_W = KP_PAUSE_TIME_W;
  localparam RATE_W = KP_PFC_RX_RATE_W;
  localparam LIMIT_W = KP_PFC_RX_LIMIT_W;
  localparam [TIME_W-1:0] TIME_ZERO = {TIME_W{1'b0}};
  localparam [TIME_W-1:0] TIME_LAST = {{(TIME_W - 1) {1'b0}}, 1'b1};
  localparam [LIMIT_W-1:0] LIMIT_OFF = {LIMIT_W{1'b0}};
  localparam [LIMIT_W-1:0] WATCH_FULL = {LIMIT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire ev_valid;
  input wire [KP_PRIOS-1:0] ev_enable;
  input wire [KP_PRIOS*TIME_W-1:0] ev_time;
  input wire [KP_PRIOS-1:0] cs_en;
  input wire [RATE_W-1:0] cs_rate;
  input wire [LIMIT_W-1:0] cs_limit;
  input wire cs_tick;
  output wire [KP_PRIOS-1:0] pause;
  output wire [KP_PRIOS-1:0] ev_xoff;
  output wire [KP_PRIOS-1:0] stuck;
  output wire busy;

  reg [RATE_W-1:0] acc_q;
  reg tick_q;
  reg [KP_PRIOS-1:0] pause_q;
  reg [KP_PRIOS-1:0] ev_xoff_q;
  reg watch_live_q;
  wire [KP_PRIOS-1:0] run;
  wire [KP_PRIOS-1:0] stuck_pulse;

  wire timer_clk;
  wire watch_clk;

  // clock gates
  // The watch gate stays open one cycle after the last pause bit falls, so that
  // the watch counts are cleared before the gate closes.
  wire timer_gate_en = ev_valid || (|run) || (|pause_q) || (|ev_xoff_q);
  wire watch_gate_en = (|pause_q) || watch_live_q || (|stuck_pulse);

  kp_clock_gate u_timer_gate (
      .clk(clk),
      .gate_en(timer_gate_en),
      .test_en(scan_en),
      .gate_clk(timer_clk)
  );

  kp_clock_gate u_watch_gate (
      .clk(clk),
      .gate_en(watch_gate_en),
      .test_en(scan_en),
      .gate_clk(watch_clk)
  );

  // quantum tick
  // The tick is the carry out of the accumulator, so at most one comes a cycle.
  // The accumulator is never restarted, because a restart on every frame would
  // stall the timers of the other priorities under back-to-back frames.
  wire [RATE_W:0] acc_sum = {1'b0, acc_q} + {1'b0, cs_rate};

  always @(posedge timer_clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q  <= {RATE_W{1'b0}};
      tick_q <= 1'b0;
    end else begin
      acc_q  <= acc_sum[RATE_W-1:0];
      tick_q <= acc_sum[RATE_W];
    end
  end

  // pause timers
  // A timer counts one tick more than its time, so the first tick after a load is
  // skipped rather than loading time + 1, which would wrap at 0xFFFF.
  wire [KP_PRIOS-1:0] load = ev_valid ? ev_enable : {KP_PRIOS{1'b0}};
  wire [KP_PRIOS-1:0] time_nonzero;
  wire [KP_PRIOS-1:0] expire;

  genvar i;
  generate
    for (i = 0; i < KP_PRIOS; i = i + 1) begin : g_timer
      reg run_q;
      reg skip_q;
      reg [TIME_W-1:0] count_q;
      wire [TIME_W-1:0] load_time = ev_time[i*TIME_W+:TIME_W];

      assign time_nonzero[i] = load_time != TIME_ZERO;
      assign expire[i] = run_q && tick_q && !skip_q && (count_q == TIME_LAST);

      always @(posedge timer_clk or negedge rst_n) begin
        if (!rst_n) begin
          run_q   <= 1'b0;
          skip_q  <= 1'b0;
          count_q <= TIME_ZERO;
        end else if (load[i]) begin
          run_q   <= time_nonzero[i];
          skip_q  <= time_nonzero[i];
          count_q <= load_time;
        end else if (run_q && tick_q) begin
          if (skip_q) begin
            skip_q <= 1'b0;
          end else begin
            run_q   <= !expire[i];
            count_q <= count_q - 1'b1;
          end
        end
      end

      assign run[i] = run_q;
    end
  endgenerate

  // pause level and xoff events
  always @(posedge timer_clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_q   <= {KP_PRIOS{1'b0}};
      ev_xoff_q <= {KP_PRIOS{1'b0}};
    end else begin
      pause_q   <= run & cs_en;
      ev_xoff_q <= load & time_nonzero;
    end
  end

  // stuck pause watch
  // A pause is stuck after more than LIMIT ticks, so the count stops at the limit
  // and the next tick fires; a count that saturates at all ones covers 0xFFFF.
  wire limit_on = cs_limit != LIMIT_OFF;

  generate
    for (i = 0; i < KP_PRIOS; i = i + 1) begin : g_watch
      reg [LIMIT_W-1:0] watch_q;
      reg fired_q;
      reg stuck_q;
      wire over = watch_q >= cs_limit;
      wire fire = cs_tick && limit_on && over && !fired_q;

      always @(posedge watch_clk or negedge rst_n) begin
        if (!rst_n) begin
          watch_q <= {LIMIT_W{1'b0}};
          fired_q <= 1'b0;
          stuck_q <= 1'b0;
        end else if (!pause_q[i]) begin
          watch_q <= {LIMIT_W{1'b0}};
          fired_q <= 1'b0;
          stuck_q <= 1'b0;
        end else begin
          if (cs_tick && (watch_q != WATCH_FULL)) begin
            watch_q <= watch_q + 1'b1;
          end
          fired_q <= fired_q || fire;
          stuck_q <= fire;
        end
      end

      assign stuck_pulse[i] = stuck_q;
    end
  endgenerate

  always @(posedge watch_clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_live_q <= 1'b0;
    end else begin
      watch_live_q <= |pause_q;
    end
  end

  assign pause = pause_q;
  assign ev_xoff = ev_xoff_q;
  assign stuck = stuck_pulse;
  assign busy = ev_valid || (|run) || (|pause_q);

endmodule
