module kp_ingress (
    clk,
    rst_n,
    scan_en,
    mac_rx_tdata,
    mac_rx_tkeep,
    mac_rx_tvalid,
    mac_rx_tready,
    mac_rx_tlast,
    mac_rx_tuser,
    cs_port_en,
    cs_max_frame,
    cs_mac_addr,
    cs_mac_set,
    cs_rx_hold,
    cs_rx_clk_en,
    ig_cell_valid,
    ig_cell_data,
    ig_cell_port,
    ig_cell_first,
    ig_cell_last,
    ig_cell_bytes,
    ig_cell_err,
    ig_busy,
    ig_ev,
    ig_ctrl_ev,
    ig_pause_valid,
    ig_pause_event
);

  parameter NUM_PORTS = 1;
  parameter MAC_W = 512;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_cell.vh"
  `include "kp_stats.vh"
  `include "kp_records.vh"
  // verilator lint_on UNUSEDPARAM

  localparam KEEP_W = MAC_W / 8;
  localparam SEL_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam [SEL_W:0] PORTS = NUM_PORTS[SEL_W:0];

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire [NUM_PORTS*MAC_W-1:0] mac_rx_tdata;
  input wire [NUM_PORTS*KEEP_W-1:0] mac_rx_tkeep;
  input wire [NUM_PORTS-1:0] mac_rx_tvalid;
  output wire [NUM_PORTS-1:0] mac_rx_tready;
  input wire [NUM_PORTS-1:0] mac_rx_tlast;
  input wire [NUM_PORTS-1:0] mac_rx_tuser;
  input wire [NUM_PORTS-1:0] cs_port_en;
  input wire [NUM_PORTS*KP_LEN_W-1:0] cs_max_frame;
  input wire [NUM_PORTS*48-1:0] cs_mac_addr;
  input wire [NUM_PORTS-1:0] cs_mac_set;
  input wire cs_rx_hold;
  input wire [NUM_PORTS-1:0] cs_rx_clk_en;
  output reg ig_cell_valid;
  output reg [KP_CELL_W-1:0] ig_cell_data;
  output reg [KP_PORT_W-1:0] ig_cell_port;
  output reg ig_cell_first;
  output reg ig_cell_last;
  output reg [KP_CELL_BYTES_W-1:0] ig_cell_bytes;
  output reg [KP_CERR_W-1:0] ig_cell_err;
  output wire [NUM_PORTS-1:0] ig_busy;
  output reg [NUM_PORTS*KP_IG_EV_W-1:0] ig_ev;
  output reg [NUM_PORTS-1:0] ig_ctrl_ev;
  output reg [NUM_PORTS-1:0] ig_pause_valid;
  output wire [NUM_PORTS*KP_PE_W-1:0] ig_pause_event;

  // the hold covers reset, because the qp init-done flag resets low
  wire rx_ready = !cs_rx_hold;
  assign mac_rx_tready = {NUM_PORTS{rx_ready}};

  // per-port cell queues
  wire [NUM_PORTS-1:0] port_ready;
  wire [NUM_PORTS*KP_CELL_W-1:0] port_data;
  wire [NUM_PORTS-1:0] port_first;
  wire [NUM_PORTS-1:0] port_last;
  wire [NUM_PORTS*KP_CELL_BYTES_W-1:0] port_bytes;
  wire [NUM_PORTS*KP_CERR_W-1:0] port_err;
  wire [NUM_PORTS*KP_IG_EV_W-1:0] port_ev;
  wire [NUM_PORTS-1:0] port_ctrl_ev;
  wire [NUM_PORTS-1:0] port_pause;
  wire [NUM_PORTS-1:0] port_busy;
  reg [NUM_PORTS-1:0] grant;

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      wire port_clk;

      kp_clock_gate u_gate (
          .clk(clk),
          .gate_en(cs_rx_clk_en[p]),
          .test_en(scan_en),
          .gate_clk(port_clk)
      );

      kp_ingress_port #(
          .MAC_W(MAC_W)
      ) u_port (
          .clk(port_clk),
          .scan_en(scan_en),
          .rst_n(rst_n),
          .beat_offer(mac_rx_tvalid[p]),
          .beat_valid(mac_rx_tvalid[p] && rx_ready),
          .beat_data(mac_rx_tdata[p*MAC_W+:MAC_W]),
          .beat_keep(mac_rx_tkeep[p*KEEP_W+:KEEP_W]),
          .beat_last(mac_rx_tlast[p]),
          .beat_user(mac_rx_tuser[p]),
          .port_en(cs_port_en[p]),
          .max_frame(cs_max_frame[p*KP_LEN_W+:KP_LEN_W]),
          .mac_addr(cs_mac_addr[p*48+:48]),
          .mac_set(cs_mac_set[p]),
          .slot_grant(grant[p]),
          .slot_ready(port_ready[p]),
          .slot_data(port_data[p*KP_CELL_W+:KP_CELL_W]),
          .slot_first(port_first[p]),
          .slot_last(port_last[p]),
          .slot_bytes(port_bytes[p*KP_CELL_BYTES_W+:KP_CELL_BYTES_W]),
          .slot_err(port_err[p*KP_CERR_W+:KP_CERR_W]),
          .port_ev(port_ev[p*KP_IG_EV_W+:KP_IG_EV_W]),
          .ctrl_ev(port_ctrl_ev[p]),
          .pause_valid(port_pause[p]),
          .pause_event(ig_pause_event[p*KP_PE_W+:KP_PE_W]),
          .port_busy(port_busy[p])
      );

      // the port stays busy while its cell is on the bus so that the taps are clocked
      assign ig_busy[p] = port_busy[p] || (ig_cell_valid && (ig_cell_port == p));
    end
  endgenerate

  // round-robin merge over the ports with a cell at the head of their queue
  reg [SEL_W-1:0] last_port_q;
  wire [NUM_PORTS-1:0] request = port_ready;
  reg [SEL_W-1:0] grant_port;
  reg grant_any;
  reg [SEL_W:0] scan;
  integer step;
  integer candidate;

  always @(*) begin
    grant = {NUM_PORTS{1'b0}};
    grant_port = {SEL_W{1'b0}};
    grant_any = 1'b0;
    for (step = 1; step <= NUM_PORTS; step = step + 1) begin
      scan = {1'b0, last_port_q} + step[SEL_W:0];
      if (scan >= PORTS) begin
        scan = scan - PORTS;
      end
      for (candidate = 0; candidate < NUM_PORTS; candidate = candidate + 1) begin
        if (!grant_any && (scan == candidate[SEL_W:0]) && request[candidate]) begin
          grant_any = 1'b1;
          grant_port = candidate[SEL_W-1:0];
          grant[candidate] = 1'b1;
        end
      end
    end
  end

  // granted cell
  reg [KP_CELL_W-1:0] pick_data;
  reg pick_first;
  reg pick_last;
  reg [KP_CELL_BYTES_W-1:0] pick_bytes;
  reg [KP_CERR_W-1:0] pick_err;
  integer pick;

  always @(*) begin
    pick_data  = {KP_CELL_W{1'b0}};
    pick_first = 1'b0;
    pick_last  = 1'b0;
    pick_bytes = {KP_CELL_BYTES_W{1'b0}};
    pick_err   = {KP_CERR_W{1'b0}};
    for (pick = 0; pick < NUM_PORTS; pick = pick + 1) begin
      if (grant[pick]) begin
        pick_data  = port_data[pick*KP_CELL_W+:KP_CELL_W];
        pick_first = port_first[pick];
        pick_last  = port_last[pick];
        pick_bytes = port_bytes[pick*KP_CELL_BYTES_W+:KP_CELL_BYTES_W];
        pick_err   = port_err[pick*KP_CERR_W+:KP_CERR_W];
      end
    end
  end

  // cell bus register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_port_q <= {SEL_W{1'b0}};
      ig_cell_valid <= 1'b0;
      ig_cell_port <= {KP_PORT_W{1'b0}};
      ig_cell_first <= 1'b0;
      ig_cell_last <= 1'b0;
      ig_cell_bytes <= {KP_CELL_BYTES_W{1'b0}};
      ig_cell_err <= {KP_CERR_W{1'b0}};
      ig_ev <= {(NUM_PORTS * KP_IG_EV_W) {1'b0}};
      ig_ctrl_ev <= {NUM_PORTS{1'b0}};
      ig_pause_valid <= {NUM_PORTS{1'b0}};
    end else begin
      ig_cell_valid <= grant_any;
      ig_ev <= port_ev;
      ig_ctrl_ev <= port_ctrl_ev;
      ig_pause_valid <= port_pause;
      if (grant_any) begin
        last_port_q   <= grant_port;
        ig_cell_port  <= {{(KP_PORT_W - SEL_W) {1'b0}}, grant_port};
        ig_cell_first <= pick_first;
        ig_cell_last  <= pick_last;
        ig_cell_bytes <= pick_bytes;
        ig_cell_err   <= pick_err;
      end
    end
  end

  // cell data, clocked only when a cell is granted
  wire cell_clk;

  kp_clock_gate u_cell_gate (
      .clk(clk),
      .gate_en(grant_any),
      .test_en(scan_en),
      .gate_clk(cell_clk)
  );

  always @(posedge cell_clk) begin
    ig_cell_data <= pick_data;
  end

endmodule
