module kp_pfc_port_cov #(
    parameter int PRIOS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [PRIOS-1:0] went_on,
    input logic [PRIOS-1:0] went_off,
    input logic [PRIOS-1:0] xoff_q,
    input logic [PRIOS-1:0] drop_q,
    input logic [PRIOS-1:0] empty,
    input logic [PRIOS-1:0] storm_grant,
    input logic [PRIOS-1:0] frame_cev,
    input logic [PRIOS-1:0] frame_xoff,
    input logic gnt_take,
    input logic timer_fire
);

  localparam int XOFF = 0;
  localparam int REFRESH = 1;
  localparam int XON = 2;
  localparam int STORM_ENTRY = 3;
  localparam int STORM_EXIT = 4;

  // pause events of each priority; an XON is a frame that enables the priority with time 0
  covergroup cg_pfc_prio with function sample (int event_kind, int prio);
    cp_event: coverpoint event_kind {
      bins xoff = {XOFF};
      bins refresh = {REFRESH};
      bins xon = {XON};
      bins storm_entry = {STORM_ENTRY};
      bins storm_exit = {STORM_EXIT};
    }
    cp_prio: coverpoint prio {bins prio[] = {[0 : PRIOS - 1]};}
    x_event_prio: cross cp_event, cp_prio;
  endgroup

  // the refresh timer expires in the cycle of a threshold crossing
  covergroup cg_pfc_refresh_crossing with function sample (bit entering);
    cp_crossing: coverpoint entering {
      bins xon_crossing = {1'b0};
      bins xoff_crossing = {1'b1};
    }
  endgroup

  cg_pfc_prio u_prio = new();
  cg_pfc_refresh_crossing u_crossing = new();

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < PRIOS; i++) begin
        if (went_on[i]) u_prio.sample(XOFF, i);
        if (timer_fire && xoff_q[i]) u_prio.sample(REFRESH, i);
        if (gnt_take && frame_cev[i] && !frame_xoff[i]) u_prio.sample(XON, i);
        if (storm_grant[i]) u_prio.sample(STORM_ENTRY, i);
        if (drop_q[i] && empty[i] && !storm_grant[i]) u_prio.sample(STORM_EXIT, i);
      end
      if (timer_fire && (|xoff_q) && (|went_on)) u_crossing.sample(1'b1);
      if (timer_fire && (|xoff_q) && (|went_off)) u_crossing.sample(1'b0);
    end
  end

endmodule

bind kp_pfc_port kp_pfc_port_cov #(
    .PRIOS(KP_PRIOS)
) u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .went_on(went_on),
    .went_off(went_off),
    .xoff_q(xoff_q),
    .drop_q(drop_q),
    .empty(empty),
    .storm_grant(storm_grant),
    .frame_cev(frame_cev),
    .frame_xoff(frame_xoff),
    .gnt_take(gnt_take),
    .timer_fire(timer_fire)
);
