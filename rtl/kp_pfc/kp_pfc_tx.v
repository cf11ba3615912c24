module kp_pfc_tx (
    clk,
    rst_n,
    gnt_take,
    frame_cev,
    frame_xoff,
    cs_mac_addr,
    cs_pause_quanta,
    pfc_tdata,
    pfc_tkeep,
    pfc_tvalid,
    pfc_tready,
    pfc_tlast,
    tx_active,
    tx_ending,
    ev_xoff_frame,
    ev_xon_frame
);

  parameter MAC_W = 512;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam KEEP_W = MAC_W / 8;
  localparam FRAME_BYTES = 60;
  localparam BEATS = (FRAME_BYTES + KEEP_W - 1) / KEEP_W;
  localparam BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam LAST_BYTES = FRAME_BYTES - (BEATS - 1) * KEEP_W;
  localparam [BEAT_W-1:0] LAST_BEAT = BEATS[BEAT_W-1:0] - 1'b1;
  localparam [47:0] PFC_DA = 48'h0180C2000001;
  localparam [15:0] PFC_ETHERTYPE = 16'h8808;
  localparam [15:0] PFC_OPCODE = 16'h0101;

  input wire clk;
  input wire rst_n;
  input wire gnt_take;
  input wire [KP_PRIOS-1:0] frame_cev;
  input wire [KP_PRIOS-1:0] frame_xoff;
  input wire [47:0] cs_mac_addr;
  input wire [15:0] cs_pause_quanta;
  output wire [MAC_W-1:0] pfc_tdata;
  output wire [KEEP_W-1:0] pfc_tkeep;
  output wire pfc_tvalid;
  input wire pfc_tready;
  output wire pfc_tlast;
  output wire tx_active;
  output wire tx_ending;
  output wire ev_xoff_frame;
  output wire ev_xon_frame;

  // frame state taken at the grant
  reg active_q;
  reg [BEAT_W-1:0] beat_q;
  reg [KP_PRIOS-1:0] cev_q;
  reg [KP_PRIOS-1:0] paused_q;
  reg [15:0] quanta_q;
  reg ev_xoff_q;
  reg ev_xon_q;

  wire last_beat = beat_q == LAST_BEAT;
  wire beat_done = active_q && pfc_tready;
  wire ending = beat_done && last_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      beat_q <= {BEAT_W{1'b0}};
      cev_q <= {KP_PRIOS{1'b0}};
      paused_q <= {KP_PRIOS{1'b0}};
      quanta_q <= 16'd0;
      ev_xoff_q <= 1'b0;
      ev_xon_q <= 1'b0;
    end else begin
      ev_xoff_q <= gnt_take && (|frame_xoff);
      ev_xon_q  <= gnt_take && !(|frame_xoff);
      if (gnt_take) begin
        active_q <= 1'b1;
        beat_q <= {BEAT_W{1'b0}};
        cev_q <= frame_cev;
        paused_q <= frame_xoff;
        quanta_q <= cs_pause_quanta;
      end else if (ending) begin
        active_q <= 1'b0;
        beat_q   <= {BEAT_W{1'b0}};
      end else if (beat_done) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // frame image, byte 0 in bits 7:0
  reg [BEATS*MAC_W-1:0] frame;
  integer b;
  integer i;

  always @(*) begin
    frame = {(BEATS * MAC_W) {1'b0}};
    for (b = 0; b < 6; b = b + 1) begin
      frame[b*8+:8] = PFC_DA[47-8*b-:8];
      frame[(6+b)*8+:8] = cs_mac_addr[47-8*b-:8];
    end
    frame[12*8+:8] = PFC_ETHERTYPE[15:8];
    frame[13*8+:8] = PFC_ETHERTYPE[7:0];
    frame[14*8+:8] = PFC_OPCODE[15:8];
    frame[15*8+:8] = PFC_OPCODE[7:0];
    frame[16*8+:8] = 8'd0;
    frame[17*8+:8] = cev_q;
    for (i = 0; i < KP_PRIOS; i = i + 1) begin
      frame[(18+2*i)*8+:8] = paused_q[i] ? quanta_q[15:8] : 8'd0;
      frame[(19+2*i)*8+:8] = paused_q[i] ? quanta_q[7:0] : 8'd0;
    end
  end

  // beat select
  wire [KEEP_W-1:0] keep_full = {KEEP_W{1'b1}};
  wire [KEEP_W-1:0] keep_last = {{(KEEP_W - LAST_BYTES) {1'b0}}, {LAST_BYTES{1'b1}}};

  generate
    if (BEATS > 1) begin : g_multi_beat
      assign pfc_tdata = frame[beat_q*MAC_W+:MAC_W];
    end else begin : g_single_beat
      assign pfc_tdata = frame;
    end
  endgenerate

  assign pfc_tkeep = last_beat ? keep_last : keep_full;
  assign pfc_tvalid = active_q;
  assign pfc_tlast = active_q && last_beat;
  assign tx_active = active_q;
  assign tx_ending = ending;
  assign ev_xoff_frame = ev_xoff_q;
  assign ev_xon_frame = ev_xon_q;

endmodule
