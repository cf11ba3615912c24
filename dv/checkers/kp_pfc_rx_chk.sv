module kp_pfc_rx_chk #(
    parameter int PRIOS   = 8,
    parameter int TIME_W  = 16,
    parameter int RATE_W  = 17,
    parameter int LIMIT_W = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    scan_en,
    input logic                    ev_valid,
    input logic [       PRIOS-1:0] ev_enable,
    input logic [       PRIOS-1:0] load,
    input logic [PRIOS*TIME_W-1:0] ev_time,
    input logic [      RATE_W-1:0] cs_rate,
    input logic [     LIMIT_W-1:0] cs_limit,
    input logic                    cs_tick,
    input logic                    timer_gate,
    input logic [       PRIOS-1:0] run,
    input logic [       PRIOS-1:0] skip,
    input logic [PRIOS*TIME_W-1:0] count,
    input logic                    tick,
    input logic [       PRIOS-1:0] cs_en,
    input logic [       PRIOS-1:0] pause,
    input logic [       PRIOS-1:0] ev_xoff,
    input logic [       PRIOS-1:0] stuck,
    input logic                    busy
);

  localparam logic [RATE_W-1:0] PHASE_TOP = '1;

  logic [PRIOS-1:0] timer_on;
  logic [PRIOS-1:0] event_xoff;

  // previous cycle, in flops as in the other checkers
  logic [PRIOS-1:0] run_q;
  logic [PRIOS-1:0] skip_q;
  logic [PRIOS-1:0] load_q;
  logic [PRIOS-1:0] paused_q;
  logic [PRIOS-1:0] paused_count_q;
  logic [PRIOS-1:0] event_xoff_q;
  logic [PRIOS-1:0] pause_q;
  logic [PRIOS-1:0] stuck_q;
  logic [LIMIT_W-1:0] limit_q;
  logic timer_on_q;
  logic tick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q          <= '0;
      skip_q         <= '0;
      load_q         <= '0;
      paused_q       <= '0;
      paused_count_q <= '0;
      event_xoff_q   <= '0;
      pause_q        <= '0;
      stuck_q        <= '0;
      limit_q        <= '0;
      timer_on_q     <= 1'b0;
      tick_q         <= 1'b0;
    end else begin
      run_q          <= run;
      skip_q         <= skip;
      load_q         <= load;
      paused_q       <= run & cs_en;
      paused_count_q <= timer_on & cs_en;
      event_xoff_q   <= event_xoff;
      pause_q        <= pause;
      stuck_q        <= stuck;
      limit_q        <= cs_limit;
      timer_on_q     <= timer_on != '0;
      tick_q         <= tick;
    end
  end

  // paused exactly when the timer ran and was enabled a cycle before
  a_pause_level :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) pause == paused_q);

  a_pause_count :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) pause == paused_count_q);

  // the port is busy while a timer runs and while an event arrives
  a_busy_run :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) (run != '0) |-> busy);

  a_busy_event :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) ev_valid |-> busy);

  a_busy_count :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) (timer_on != '0) |-> busy);

  // and idle from the second cycle after the last timer stops
  a_busy_idle :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      busy |-> ev_valid || (timer_on != '0) || timer_on_q);

  // loads and xoff events
  a_load_needs_event :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) (load != '0) |-> ev_valid);

  a_load_enable :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      ev_valid |-> load == ev_enable);

  a_xoff_event :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) ev_xoff == event_xoff_q);

  // timer gate
  // The accumulator and the timers sit behind one gate, so the gate must be open
  // in every cycle in which a timer runs or an event arrives, or the timers would
  // miss the rate of that cycle.
  a_timer_gate :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      ev_valid || (run != '0) || (timer_on != '0) |-> timer_gate);

  // tick cadence
  // The unit's accumulator phase is not observed, so the checker keeps the range
  // of phases that agree with every tick seen since reset, stepping it by
  // PFC_RX_RATE in each cycle in which the gate passes an edge. A tick outside
  // that range, or a missing one, fires.
  logic gate_q;
  logic [RATE_W-1:0] rate_q;
  logic [RATE_W-1:0] phase_low_q;
  logic [RATE_W-1:0] phase_high_q;
  logic [RATE_W:0] low_sum;
  logic [RATE_W:0] high_sum;
  logic carry_possible;
  logic hold_possible;

  assign low_sum = {1'b0, phase_low_q} + {1'b0, rate_q};
  assign high_sum = {1'b0, phase_high_q} + {1'b0, rate_q};
  assign carry_possible = high_sum[RATE_W];
  assign hold_possible = !low_sum[RATE_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q       <= 1'b0;
      rate_q       <= '0;
      phase_low_q  <= '0;
      phase_high_q <= PHASE_TOP;
    end else begin
      gate_q <= timer_gate || scan_en;
      rate_q <= cs_rate;
      if (gate_q) begin
        if (tick ? !carry_possible : !hold_possible) begin
          phase_low_q  <= '0;
          phase_high_q <= PHASE_TOP;
        end else if (tick) begin
          phase_low_q  <= low_sum[RATE_W] ? low_sum[RATE_W-1:0] : '0;
          phase_high_q <= high_sum[RATE_W-1:0];
        end else begin
          phase_low_q  <= low_sum[RATE_W-1:0];
          phase_high_q <= high_sum[RATE_W] ? PHASE_TOP : high_sum[RATE_W-1:0];
        end
      end
    end
  end

  a_tick_cadence :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      gate_q |-> (tick ? carry_possible : hold_possible));

  for (genvar i = 0; i < PRIOS; i++) begin : g_prio
    logic [TIME_W-1:0] count_now;
    logic [TIME_W-1:0] load_time;
    logic [TIME_W-1:0] count_q;
    logic [TIME_W-1:0] time_q;
    logic [  TIME_W:0] ticks_q;
    logic [ LIMIT_W:0] watch_q;
    logic              stuck_seen_q;

    assign count_now = count[i*TIME_W+:TIME_W];
    assign load_time = ev_time[i*TIME_W+:TIME_W];
    assign timer_on[i] = count_now != '0;
    assign event_xoff[i] = ev_valid && ev_enable[i] && (load_time != '0);

    // ticks seen by the timer since its last load, and that load's time
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
        time_q  <= '0;
        ticks_q <= '0;
      end else begin
        count_q <= count_now;
        if (load[i]) begin
          time_q  <= load_time;
          ticks_q <= '0;
        end else if (run[i] && tick && (ticks_q != '1)) begin
          ticks_q <= ticks_q + 1'b1;
        end
      end
    end

    // a timer starts, and its count grows, only on a load
    a_run_rises_on_load :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) run[i] && !run_q[i] |-> load_q[i]);

    a_count_rises_on_load :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) count_now > count_q |-> load_q[i]);

    // a timer runs exactly while its count is not zero
    a_run_count :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) run[i] == timer_on[i]);

    // the skip bit is set by a load and lasts until the timer's first tick
    a_skip_rises_on_load :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) skip[i] && !skip_q[i] |-> load_q[i]);

    a_skip_run :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) skip[i] |-> run[i]);

    a_skip_first_tick :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        skip_q[i] && tick_q && !load_q[i] |-> !skip[i]);

    // one step of the count a cycle, and only on a tick
    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        !load_q[i] && (count_now != count_q) |-> tick_q && (count_now == count_q - 1'b1));

    a_zero_time_stops :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) load_q[i] && (time_q == '0) |-> !run[i]);

    // a running timer has seen no more ticks than its time, and stops on tick time + 1
    a_run_bound :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) run[i] |-> ticks_q <= {1'b0, time_q});

    a_stop_count :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        run_q[i] && !run[i] && !load_q[i] |-> ticks_q == {1'b0, time_q} + 1'b1);

    // TIME_US ticks of the present unbroken pause, and its stuck pulse so far
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        watch_q      <= '0;
        stuck_seen_q <= 1'b0;
      end else if (!pause[i]) begin
        watch_q      <= '0;
        stuck_seen_q <= 1'b0;
      end else begin
        if (cs_tick && (watch_q != '1)) begin
          watch_q <= watch_q + 1'b1;
        end
        stuck_seen_q <= stuck_seen_q || stuck[i];
      end
    end

    // stuck is a single-cycle pulse of a paused priority
    a_stuck_pulse :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) !(stuck[i] && stuck_q[i]));

    a_stuck_paused :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) stuck[i] |-> pause_q[i]);

    // one stuck pulse an unbroken pause, after more than PFC_RX_LIMIT ticks
    a_stuck_once :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) stuck[i] |-> !stuck_seen_q);

    a_stuck_limit :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        stuck[i] |-> (limit_q != '0) && (watch_q > {1'b0, limit_q}));

    // and on the tick that passes the limit
    a_stuck_due :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        pause[i] && cs_tick && (cs_limit != '0) && (watch_q >= {1'b0, cs_limit}) && !stuck_seen_q && !stuck[i]
        |=> stuck[i]);
  end

endmodule

bind kp_pfc_rx_port kp_pfc_rx_chk #(
    .PRIOS  (KP_PRIOS),
    .TIME_W (TIME_W),
    .RATE_W (RATE_W),
    .LIMIT_W(LIMIT_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .scan_en(scan_en),
    .ev_valid(ev_valid),
    .ev_enable(ev_enable),
    .load(load),
    .ev_time(ev_time),
    .cs_rate(cs_rate),
    .cs_limit(cs_limit),
    .cs_tick(cs_tick),
    .timer_gate(timer_gate_en),
    .run(run),
    .skip({
      g_timer[7].skip_q,
      g_timer[6].skip_q,
      g_timer[5].skip_q,
      g_timer[4].skip_q,
      g_timer[3].skip_q,
      g_timer[2].skip_q,
      g_timer[1].skip_q,
      g_timer[0].skip_q
    }),
    .count({
      g_timer[7].count_q,
      g_timer[6].count_q,
      g_timer[5].count_q,
      g_timer[4].count_q,
      g_timer[3].count_q,
      g_timer[2].count_q,
      g_timer[1].count_q,
      g_timer[0].count_q
    }),
    .tick(tick_q),
    .cs_en(cs_en),
    .pause(pause_q),
    .ev_xoff(ev_xoff_q),
    .stuck(stuck_pulse),
    .busy(busy)
);
