module kp_ingress_tb #(
    parameter NUM_PORTS = 1,
    parameter MAC_W = 512
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [  NUM_PORTS*MAC_W-1:0] mac_rx_tdata,
    input  logic [NUM_PORTS*MAC_W/8-1:0] mac_rx_tkeep,
    input  logic [        NUM_PORTS-1:0] mac_rx_tvalid,
    output logic [        NUM_PORTS-1:0] mac_rx_tready,
    input  logic [        NUM_PORTS-1:0] mac_rx_tlast,
    input  logic [        NUM_PORTS-1:0] mac_rx_tuser,
    input  logic [        NUM_PORTS-1:0] cs_port_en,
    input  logic [     NUM_PORTS*14-1:0] cs_max_frame,
    input  logic [     NUM_PORTS*48-1:0] cs_mac_addr,
    input  logic [        NUM_PORTS-1:0] cs_mac_set,
    input  logic                         cs_rx_hold,
    input  logic [        NUM_PORTS-1:0] clk_en_extra,
    input  logic [        NUM_PORTS-1:0] merge_hold,
    output logic                         ig_cell_valid,
    output logic [                511:0] ig_cell_data,
    output logic [                  1:0] ig_cell_port,
    output logic                         ig_cell_first,
    output logic                         ig_cell_last,
    output logic [                  6:0] ig_cell_bytes,
    output logic [                  2:0] ig_cell_err,
    output logic [        NUM_PORTS-1:0] ig_busy,
    output logic [      NUM_PORTS*6-1:0] ig_ev,
    output logic [        NUM_PORTS-1:0] ig_ctrl_ev,
    output logic [        NUM_PORTS-1:0] ig_pause_valid,
    output logic [    NUM_PORTS*136-1:0] ig_pause_event,
    output logic [        NUM_PORTS-1:0] cs_rx_clk_en
);

  // receive clock enables as the power controller forms them, with other units' demand added
  assign cs_rx_clk_en = mac_rx_tvalid | ig_busy | clk_en_extra;

  // a held port is left out of the merge, as if the head of its queue were empty,
  // so that its queue fills while its MAC keeps sending. The force is repeated on
  // every change because Verilator takes the value of a forced expression only once.
  always @(u_dut.port_ready or merge_hold) force u_dut.request = u_dut.port_ready & ~merge_hold;

  kp_ingress #(
      .NUM_PORTS(NUM_PORTS),
      .MAC_W    (MAC_W)
  ) u_dut (
      .clk           (clk),
      .scan_en       (1'b0),
      .rst_n         (rst_n),
      .mac_rx_tdata  (mac_rx_tdata),
      .mac_rx_tkeep  (mac_rx_tkeep),
      .mac_rx_tvalid (mac_rx_tvalid),
      .mac_rx_tready (mac_rx_tready),
      .mac_rx_tlast  (mac_rx_tlast),
      .mac_rx_tuser  (mac_rx_tuser),
      .cs_port_en    (cs_port_en),
      .cs_max_frame  (cs_max_frame),
      .cs_mac_addr   (cs_mac_addr),
      .cs_mac_set    (cs_mac_set),
      .cs_rx_hold    (cs_rx_hold),
      .cs_rx_clk_en  (cs_rx_clk_en),
      .ig_cell_valid (ig_cell_valid),
      .ig_cell_data  (ig_cell_data),
      .ig_cell_port  (ig_cell_port),
      .ig_cell_first (ig_cell_first),
      .ig_cell_last  (ig_cell_last),
      .ig_cell_bytes (ig_cell_bytes),
      .ig_cell_err   (ig_cell_err),
      .ig_busy       (ig_busy),
      .ig_ev         (ig_ev),
      .ig_ctrl_ev    (ig_ctrl_ev),
      .ig_pause_valid(ig_pause_valid),
      .ig_pause_event(ig_pause_event)
  );

endmodule
