module kp_ingress_ctrl (
    clk,
    rst_n,
    scan_en,
    beat_valid,
    frame_idle,
    beat_ctrl,
    beat_data,
    beat_bytes,
    beat_last,
    beat_user,
    mac_addr,
    mac_set,
    ctrl_beat,
    ctrl_open,
    ctrl_runt,
    ctrl_fcs,
    ctrl_pause,
    ctrl_discard,
    pause_event
);

  parameter MAC_W = 512;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_records.vh"
  // verilator lint_on UNUSEDPARAM

  localparam BEAT_BYTES = MAC_W / 8;
  localparam BEAT_BYTES_W = $clog2(BEAT_BYTES) + 1;

  // frame length, held at one past the minimum once the frame is longer
  localparam COUNT_OVER_INT = KP_MIN_FRAME + 1;
  localparam COUNT_W = $clog2(COUNT_OVER_INT + BEAT_BYTES + 1);
  localparam [COUNT_W-1:0] COUNT_OVER = COUNT_OVER_INT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] FRAME_EXACT = KP_MIN_FRAME[COUNT_W-1:0];

  // header fields
  localparam [15:0] PFC_OPCODE = 16'h0101;
  localparam [47:0] PFC_GROUP = 48'h0180_C200_0001;

  // held bytes: the low byte of the class-enable vector and the eight times
  localparam FIELD_LO = 17;
  localparam FIELD_HI = 33;
  localparam FIELD_W = (FIELD_HI - FIELD_LO + 1) * 8;
  localparam FIELD_FIRST_BEAT = FIELD_LO / BEAT_BYTES;
  localparam FIELD_LAST_BEAT = FIELD_HI / BEAT_BYTES;

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire beat_valid;
  input wire frame_idle;
  input wire beat_ctrl;
  // only the first 34 bytes of a beat carry fields
  // verilator lint_off UNUSEDSIGNAL
  input wire [MAC_W-1:0] beat_data;
  // verilator lint_on UNUSEDSIGNAL
  input wire [BEAT_BYTES_W-1:0] beat_bytes;
  input wire beat_last;
  input wire beat_user;
  input wire [47:0] mac_addr;
  input wire mac_set;
  output wire ctrl_beat;
  output wire ctrl_open;
  output wire ctrl_runt;
  output wire ctrl_fcs;
  output wire ctrl_pause;
  output wire ctrl_discard;
  output wire [KP_PE_W-1:0] pause_event;

  reg open_q;
  reg [COUNT_W-1:0] count_q;
  reg header_q;

  // first beat
  wire [15:0] beat_opcode = {beat_data[14*8+:8], beat_data[15*8+:8]};
  wire [47:0] beat_dest = {
    beat_data[0*8+:8],
    beat_data[1*8+:8],
    beat_data[2*8+:8],
    beat_data[3*8+:8],
    beat_data[4*8+:8],
    beat_data[5*8+:8]
  };
  // an address of zero is one not yet set, and matches no frame
  wire dest_match = (beat_dest == PFC_GROUP) || (mac_set && (beat_dest == mac_addr));
  wire header_match = dest_match && (beat_opcode == PFC_OPCODE);

  wire ctrl_first = beat_valid && frame_idle && !open_q && beat_ctrl;
  assign ctrl_beat = ctrl_first || (beat_valid && open_q);
  assign ctrl_open = open_q;

  // length so far
  wire [COUNT_W-1:0] count_before = open_q ? count_q : {COUNT_W{1'b0}};
  wire [COUNT_W-1:0] count_total = count_before + {{(COUNT_W - BEAT_BYTES_W) {1'b0}}, beat_bytes};
  wire [COUNT_W-1:0] count_next = (count_total > COUNT_OVER) ? COUNT_OVER : count_total;

  // outcome at the last beat, first matching row
  wire ctrl_end = ctrl_beat && beat_last;
  wire short_frame = (count_total < FRAME_EXACT);
  wire header_ok = open_q ? header_q : header_match;
  wire pause_ok = (count_total == FRAME_EXACT) && header_ok;

  assign ctrl_runt = ctrl_end && short_frame;
  assign ctrl_fcs = ctrl_end && !short_frame && beat_user;
  assign ctrl_pause = ctrl_end && !short_frame && !beat_user && pause_ok;
  assign ctrl_discard = ctrl_end && !short_frame && !beat_user && !pause_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= 1'b0;
      count_q  <= {COUNT_W{1'b0}};
      header_q <= 1'b0;
    end else if (ctrl_beat) begin
      open_q  <= !beat_last;
      count_q <= count_next;
      if (ctrl_first) begin
        header_q <= header_match;
      end
    end
  end

  // held fields, one gate for each beat that carries some of them
  wire [FIELD_W-1:0] field;

  genvar beat;
  generate
    for (beat = FIELD_FIRST_BEAT; beat <= FIELD_LAST_BEAT; beat = beat + 1) begin : g_field
      localparam BASE = beat * BEAT_BYTES;
      localparam LO = (BASE > FIELD_LO) ? BASE : FIELD_LO;
      localparam HI = (BASE + BEAT_BYTES - 1 < FIELD_HI) ? BASE + BEAT_BYTES - 1 : FIELD_HI;
      localparam PART_W = (HI - LO + 1) * 8;
      localparam [COUNT_W-1:0] BEAT_AT = BASE[COUNT_W-1:0];
      wire field_take = ctrl_beat && (count_before == BEAT_AT);
      wire field_clk;
      reg [PART_W-1:0] part_q;

      kp_clock_gate u_field_gate (
          .clk(clk),
          .gate_en(field_take),
          .test_en(scan_en),
          .gate_clk(field_clk)
      );

      always @(posedge field_clk) begin
        part_q <= beat_data[(LO-BASE)*8+:PART_W];
      end

      assign field[(LO-FIELD_LO)*8+:PART_W] = part_q;
    end
  endgenerate

  // pause event record, times turned from big-endian bytes into numbers
  assign pause_event[KP_PE_ENABLE_LSB+:KP_PRIOS] = field[7:0];

  genvar prio;
  generate
    for (prio = 0; prio < KP_PRIOS; prio = prio + 1) begin : g_time
      assign pause_event[KP_PE_TIME_LSB+KP_PAUSE_TIME_W*prio+:KP_PAUSE_TIME_W] = {
        field[(1+2*prio)*8+:8], field[(2+2*prio)*8+:8]
      };
    end
  endgenerate

endmodule
