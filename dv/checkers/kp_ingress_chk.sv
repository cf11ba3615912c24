module kp_ingress_chk #(
    parameter int NUM_PORTS = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [  NUM_PORTS-1:0] mac_rx_tready,
    input logic                   cs_rx_hold,
    input logic                   ig_cell_valid,
    input logic [            1:0] ig_cell_port,
    input logic                   ig_cell_first,
    input logic                   ig_cell_last,
    input logic [            6:0] ig_cell_bytes,
    input logic [            2:0] ig_cell_err,
    input logic [  NUM_PORTS-1:0] ig_busy,
    input logic [NUM_PORTS*6-1:0] ig_ev,
    input logic [  NUM_PORTS-1:0] ig_ctrl_ev,
    input logic [  NUM_PORTS-1:0] ig_pause_valid,
    input logic [  NUM_PORTS-1:0] port_ctrl_ev,
    input logic [  NUM_PORTS-1:0] port_pause
);

  localparam int CELL_BYTES = 64;
  localparam int ERR_ABORT = 2;

  // ready falls only while held, and the hold covers reset
  a_tready :
  assert property (@(posedge clk) mac_rx_tready == {NUM_PORTS{!cs_rx_hold}});

  // cell shape
  a_port_range :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) ig_cell_valid |-> ig_cell_port < NUM_PORTS);

  a_cell_bytes :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) ig_cell_valid |-> ig_cell_bytes <= CELL_BYTES);

  a_full_unless_last :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      ig_cell_valid && !ig_cell_last |-> ig_cell_bytes == CELL_BYTES && ig_cell_err == 3'd0);

  a_empty_only_abort :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      ig_cell_valid && ig_cell_bytes == 7'd0 |-> ig_cell_last && ig_cell_err[ERR_ABORT]);

  a_runt_never :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      ig_cell_valid && ig_cell_first && ig_cell_last && !ig_cell_err[ERR_ABORT] |-> ig_cell_bytes == CELL_BYTES
      || ig_cell_err[1]);

  // frames of one port: first opens, last closes
  logic [NUM_PORTS-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (ig_cell_valid && ig_cell_port < NUM_PORTS) begin
      open_q[ig_cell_port] <= !ig_cell_last;
    end
  end

  a_first_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      ig_cell_valid && ig_cell_port < NUM_PORTS |-> ig_cell_first == !open_q[ig_cell_port]);

  // a port is busy while its frame is open on the bus
  a_busy_open :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) (open_q & ~ig_busy) == '0);

  a_busy_cell :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      ig_cell_valid && ig_cell_port < NUM_PORTS |-> ig_busy[ig_cell_port]);

  // one drop reason per frame
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_one_drop :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) $onehot0(ig_ev[p*6+1+:5]));

    // a control frame ends in one outcome, and never in the cycle of a data frame's drop
    a_one_outcome :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        $onehot0({ig_pause_valid[p], ig_ctrl_ev[p], ig_ev[p*6+1+:5]}));

    // one registered pulse for each acted-on or consumed frame, in the cycle after its last beat
    a_pause_pulse :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        ig_pause_valid[p] == $past(port_pause[p]));

    a_ctrl_pulse :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        ig_ctrl_ev[p] == $past(port_ctrl_ev[p]));

    // a KP4 control frame is at least four beats, so its pause pulses are four cycles apart
    if (NUM_PORTS > 1) begin : g_spaced
      a_pause_spaced :
      assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
          ig_pause_valid[p] |=> !ig_pause_valid[p] [* 3]);
    end
  end

endmodule

bind kp_ingress kp_ingress_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .mac_rx_tready(mac_rx_tready),
    .cs_rx_hold   (cs_rx_hold),
    .ig_cell_valid(ig_cell_valid),
    .ig_cell_port (ig_cell_port),
    .ig_cell_first(ig_cell_first),
    .ig_cell_last (ig_cell_last),
    .ig_cell_bytes(ig_cell_bytes),
    .ig_cell_err  (ig_cell_err),
    .ig_busy      (ig_busy),
    .ig_ev        (ig_ev),
    .ig_ctrl_ev   (ig_ctrl_ev),
    .ig_pause_valid(ig_pause_valid),
    .port_ctrl_ev (port_ctrl_ev),
    .port_pause   (port_pause)
);
