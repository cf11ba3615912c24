module kp_pfc_rx_chk #(
    parameter int PRIOS  = 8,
    parameter int TIME_W = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ev_valid,
    input logic [       PRIOS-1:0] load,
    input logic [PRIOS*TIME_W-1:0] ev_time,
    input logic [       PRIOS-1:0] run,
    input logic [PRIOS*TIME_W-1:0] count,
    input logic                    tick,
    input logic [       PRIOS-1:0] cs_en,
    input logic [       PRIOS-1:0] pause,
    input logic [       PRIOS-1:0] stuck,
    input logic                    busy
);

  // previous cycle, in flops as in the other checkers
  logic [PRIOS-1:0] run_q;
  logic [PRIOS-1:0] load_q;
  logic [PRIOS-1:0] paused_q;
  logic [PRIOS-1:0] pause_q;
  logic [PRIOS-1:0] stuck_q;
  logic tick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q    <= '0;
      load_q   <= '0;
      paused_q <= '0;
      pause_q  <= '0;
      stuck_q  <= '0;
      tick_q   <= 1'b0;
    end else begin
      run_q    <= run;
      load_q   <= load;
      paused_q <= run & cs_en;
      pause_q  <= pause;
      stuck_q  <= stuck;
      tick_q   <= tick;
    end
  end

  // paused exactly when the timer ran and was enabled a cycle before
  a_pause_level :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) pause == paused_q);

  // the port is busy while a timer runs and while an event arrives
  a_busy_run :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) (run != '0) |-> busy);

  a_busy_event :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) ev_valid |-> busy);

  a_load_needs_event :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) (load != '0) |-> ev_valid);

  for (genvar i = 0; i < PRIOS; i++) begin : g_prio
    logic [TIME_W-1:0] count_now;
    logic [TIME_W-1:0] load_time;
    logic [TIME_W-1:0] count_q;
    logic [TIME_W-1:0] time_q;
    logic [  TIME_W:0] ticks_q;

    assign count_now = count[i*TIME_W+:TIME_W];
    assign load_time = ev_time[i*TIME_W+:TIME_W];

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

    // stuck is a single-cycle pulse of a paused priority
    a_stuck_pulse :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) !(stuck[i] && stuck_q[i]));

    a_stuck_paused :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) stuck[i] |-> pause_q[i]);
  end

endmodule

bind kp_pfc_rx_port kp_pfc_rx_chk #(
    .PRIOS (KP_PRIOS),
    .TIME_W(TIME_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ev_valid(ev_valid),
    .load(load),
    .ev_time(ev_time),
    .run(run),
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
    .stuck(stuck_pulse),
    .busy(busy)
);
