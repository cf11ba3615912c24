module kp_pfc_rx_cov #(
    parameter int PRIOS  = 8,
    parameter int TIME_W = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [       PRIOS-1:0] load,
    input logic [       PRIOS-1:0] time_nonzero,
    input logic [PRIOS*TIME_W-1:0] ev_time,
    input logic [       PRIOS-1:0] run,
    input logic [       PRIOS-1:0] expire,
    input logic [       PRIOS-1:0] cs_en,
    input logic [       PRIOS-1:0] pause,
    input logic [       PRIOS-1:0] stuck
);

  localparam int LOAD_ZERO = 0;
  localparam int RELOAD = 1;
  localparam int EXPIRY = 2;
  localparam int EXPIRY_LOAD = 3;
  localparam int ENABLE_RELEASE = 4;
  localparam int STUCK = 5;
  localparam int LOAD_MAX = 6;

  covergroup cg_pfc_rx with function sample (int event_kind);
    cp_event: coverpoint event_kind {
      bins load_zero = {LOAD_ZERO};
      bins reload = {RELOAD};
      bins expiry = {EXPIRY};
      bins expiry_load = {EXPIRY_LOAD};
      bins enable_release = {ENABLE_RELEASE};
      bins stuck = {STUCK};
      bins load_max = {LOAD_MAX};
    }
  endgroup

  cg_pfc_rx u_events = new();

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < PRIOS; i++) begin
        if (load[i] && !time_nonzero[i]) u_events.sample(LOAD_ZERO);
        if (load[i] && time_nonzero[i] && run[i]) u_events.sample(RELOAD);
        if (expire[i] && !load[i]) u_events.sample(EXPIRY);
        if (expire[i] && load[i] && time_nonzero[i]) u_events.sample(EXPIRY_LOAD);
        if (pause[i] && run[i] && !cs_en[i]) u_events.sample(ENABLE_RELEASE);
        if (stuck[i]) u_events.sample(STUCK);
        if (load[i] && (ev_time[i*TIME_W+:TIME_W] == '1)) u_events.sample(LOAD_MAX);
      end
    end
  end

endmodule

module kp_pfc_rx_ports_cov #(
    parameter int NUM_PORTS = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_PORTS-1:0] ig_pause_valid
);

  // frames acted on at every port in one cycle
  covergroup cg_pfc_rx_ports with function sample (int ports);
    cp_ports: coverpoint ports {bins all = {NUM_PORTS};}
  endgroup

  cg_pfc_rx_ports u_ports = new();

  always @(posedge clk) begin
    if (rst_n && NUM_PORTS > 1 && (&ig_pause_valid)) u_ports.sample(NUM_PORTS);
  end

endmodule

bind kp_pfc_rx_port kp_pfc_rx_cov #(
    .PRIOS (KP_PRIOS),
    .TIME_W(TIME_W)
) u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .load(load),
    .time_nonzero(time_nonzero),
    .ev_time(ev_time),
    .run(run),
    .expire(expire),
    .cs_en(cs_en),
    .pause(pause_q),
    .stuck(stuck_pulse)
);

bind kp_pfc_rx kp_pfc_rx_ports_cov #(
    .NUM_PORTS(NUM_PORTS)
) u_ports_cov (
    .clk(clk),
    .rst_n(rst_n),
    .ig_pause_valid(ig_pause_valid)
);
