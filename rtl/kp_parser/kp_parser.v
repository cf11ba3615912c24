module kp_parser (
    clk,
    rst_n,
    scan_en,
    ig_cell_valid,
    ig_cell_data,
    ig_cell_port,
    ig_cell_first,
    ig_cell_last,
    ig_cell_bytes,
    cs_trust_dscp,
    cs_default_prio,
    cs_pcp_map,
    cs_dscp_map,
    cs_max_frame,
    cs_rx_clk_en,
    pa_he_valid,
    pa_he_data,
    pa_busy
);

  parameter NUM_PORTS = 1;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_records.vh"
  // verilator lint_on UNUSEDPARAM

  localparam SEL_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam HDR_W = 2 + 3 + KP_L3OFF_W + 1 + 1 + 4 + 8 + 16 + 8 + 1;
  localparam HDR_CELL_BYTES = 32;
  localparam UPPER_LO = 34;
  localparam UPPER_BYTES = KP_CELL_BYTES - UPPER_LO;
  localparam LOWER_BYTES = 38;
  localparam WIN_BYTES = 80;
  localparam WIN1_BYTES = 32;
  localparam L4_BYTES = 20;
  localparam DSCP_COUNT = 64;
  localparam [15:0] ROCE_PORT = 16'd4791;
  localparam [7:0] PROTO_UDP = 8'd17;
  localparam [16:0] PAD_FLOOR = 17'd60;
  localparam [16:0] CHARGE_ROUND = 17'd67;
  localparam [KP_LEN_W:0] MAX_ROUND = 63;
  localparam [6:0] L4_BASE = 7'd34;
  localparam [6:0] IPV6_HDR = 7'd40;

  localparam [1:0] CS_IDLE = 2'd0;
  localparam [1:0] CS_SECOND = 2'd1;
  localparam [1:0] CS_BODY = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire ig_cell_valid;
  input wire [KP_CELL_W-1:0] ig_cell_data;
  // verilator lint_off UNUSEDSIGNAL
  input wire [KP_PORT_W-1:0] ig_cell_port;
  // verilator lint_on UNUSEDSIGNAL
  input wire ig_cell_first;
  input wire ig_cell_last;
  input wire [KP_CELL_BYTES_W-1:0] ig_cell_bytes;
  input wire [NUM_PORTS-1:0] cs_trust_dscp;
  input wire [NUM_PORTS*KP_PRIO_W-1:0] cs_default_prio;
  input wire [NUM_PORTS*KP_PRIOS*KP_PRIO_W-1:0] cs_pcp_map;
  input wire [NUM_PORTS*DSCP_COUNT*KP_PRIO_W-1:0] cs_dscp_map;
  input wire [NUM_PORTS*KP_LEN_W-1:0] cs_max_frame;
  input wire [NUM_PORTS-1:0] cs_rx_clk_en;
  output reg pa_he_valid;
  output reg [KP_HE_W-1:0] pa_he_data;
  output wire [NUM_PORTS-1:0] pa_busy;

  wire [SEL_W-1:0] cell_sel = ig_cell_port[SEL_W-1:0];

  // first-cell fields
  wire [1:0] hdr_ntags;
  wire [2:0] hdr_pcp;
  wire [KP_L3OFF_W-1:0] hdr_l3off;
  wire hdr_v4;
  wire hdr_v6;
  wire [3:0] hdr_ihl;
  wire [7:0] hdr_tclass;
  wire [15:0] hdr_iplen;
  wire [7:0] hdr_proto;
  wire hdr_frag;

  kp_parser_hdr u_hdr (
      .hdr_cell(ig_cell_data[HDR_CELL_BYTES*8-1:0]),
      .hdr_ntags(hdr_ntags),
      .hdr_pcp(hdr_pcp),
      .hdr_l3off(hdr_l3off),
      .hdr_v4(hdr_v4),
      .hdr_v6(hdr_v6),
      .hdr_ihl(hdr_ihl),
      .hdr_tclass(hdr_tclass),
      .hdr_iplen(hdr_iplen),
      .hdr_proto(hdr_proto),
      .hdr_frag(hdr_frag)
  );

  wire [HDR_W-1:0] hdr_fields = {
    hdr_ntags,
    hdr_pcp,
    hdr_l3off,
    hdr_v4,
    hdr_v6,
    hdr_ihl,
    hdr_tclass,
    hdr_iplen,
    hdr_proto,
    hdr_frag
  };

  // per-port contexts
  wire [NUM_PORTS*2-1:0] ctx_state;
  wire [NUM_PORTS*HDR_W-1:0] ctx_hdr;
  wire [NUM_PORTS*UPPER_BYTES*8-1:0] ctx_upper;
  reg pa_valid_s1;
  reg [SEL_W-1:0] pa_port_s1;
  reg pa_valid_s2;
  reg [SEL_W-1:0] pa_port_s2;

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_ctx
      wire ctx_clk;
      wire ctx_hit = ig_cell_valid && (cell_sel == p);
      reg [1:0] state_q;
      reg [HDR_W-1:0] hdr_q;
      reg [UPPER_BYTES*8-1:0] upper_q;

      kp_clock_gate u_gate (
          .clk(clk),
          .gate_en(cs_rx_clk_en[p]),
          .test_en(scan_en),
          .gate_clk(ctx_clk)
      );

      always @(posedge ctx_clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q <= CS_IDLE;
        end else if (ctx_hit) begin
          if (ig_cell_last) begin
            state_q <= CS_IDLE;
          end else if (ig_cell_first) begin
            state_q <= CS_SECOND;
          end else begin
            state_q <= CS_BODY;
          end
        end
      end

      always @(posedge ctx_clk) begin
        if (ctx_hit && ig_cell_first) begin
          hdr_q   <= hdr_fields;
          upper_q <= ig_cell_data[UPPER_LO*8+:UPPER_BYTES*8];
        end
      end

      assign ctx_state[p*2+:2] = state_q;
      assign ctx_hdr[p*HDR_W+:HDR_W] = hdr_q;
      assign ctx_upper[p*UPPER_BYTES*8+:UPPER_BYTES*8] = upper_q;
      assign pa_busy[p] = (state_q != CS_IDLE) || (pa_valid_s1 && (pa_port_s1 == p))
                       || (pa_valid_s2 && (pa_port_s2 == p));
    end
  endgenerate

  // stage 1: one header event per frame, at its second cell or its only cell
  reg [1:0] cell_state;
  integer state_port;

  always @(*) begin
    cell_state = CS_IDLE;
    for (state_port = 0; state_port < NUM_PORTS; state_port = state_port + 1) begin
      if (cell_sel == state_port[SEL_W-1:0]) begin
        cell_state = ctx_state[state_port*2+:2];
      end
    end
  end
  wire cell_trigger = ig_cell_valid && (ig_cell_first ? ig_cell_last : (cell_state == CS_SECOND));

  reg pa_first_s1;
  reg [KP_CELL_BYTES_W-1:0] pa_bytes_s1;
  reg [HDR_W-1:0] pa_hdr_s1;
  reg [KP_CELL_W-1:0] pa_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pa_valid_s1 <= 1'b0;
      pa_port_s1  <= {SEL_W{1'b0}};
      pa_first_s1 <= 1'b0;
      pa_bytes_s1 <= {KP_CELL_BYTES_W{1'b0}};
      pa_hdr_s1   <= {HDR_W{1'b0}};
    end else begin
      pa_valid_s1 <= cell_trigger;
      if (cell_trigger) begin
        pa_port_s1  <= cell_sel;
        pa_first_s1 <= ig_cell_first;
        pa_bytes_s1 <= ig_cell_bytes;
        pa_hdr_s1   <= hdr_fields;
      end
    end
  end

  wire pa_data_clk;

  kp_clock_gate u_data_gate (
      .clk(clk),
      .gate_en(cell_trigger),
      .test_en(scan_en),
      .gate_clk(pa_data_clk)
  );

  always @(posedge pa_data_clk) begin
    pa_data_s1 <= ig_cell_data;
  end

  // stage 2: header fields of the frame
  reg [HDR_W-1:0] port_hdr;
  reg [UPPER_BYTES*8-1:0] port_upper;
  reg [KP_LEN_W-1:0] port_max;
  reg [KP_PRIOS*KP_PRIO_W-1:0] pcp_table;
  reg [DSCP_COUNT*KP_PRIO_W-1:0] dscp_table;
  reg port_trust;
  reg [KP_PRIO_W-1:0] port_default;
  integer cfg_port;

  always @(*) begin
    port_hdr = {HDR_W{1'b0}};
    port_upper = {UPPER_BYTES * 8{1'b0}};
    port_max = {KP_LEN_W{1'b0}};
    pcp_table = {KP_PRIOS * KP_PRIO_W{1'b0}};
    dscp_table = {DSCP_COUNT * KP_PRIO_W{1'b0}};
    port_trust = 1'b0;
    port_default = {KP_PRIO_W{1'b0}};
    for (cfg_port = 0; cfg_port < NUM_PORTS; cfg_port = cfg_port + 1) begin
      if (pa_port_s1 == cfg_port[SEL_W-1:0]) begin
        port_hdr = ctx_hdr[cfg_port*HDR_W+:HDR_W];
        port_upper = ctx_upper[cfg_port*UPPER_BYTES*8+:UPPER_BYTES*8];
        port_max = cs_max_frame[cfg_port*KP_LEN_W+:KP_LEN_W];
        pcp_table = cs_pcp_map[cfg_port*KP_PRIOS*KP_PRIO_W+:KP_PRIOS*KP_PRIO_W];
        dscp_table = cs_dscp_map[cfg_port*DSCP_COUNT*KP_PRIO_W+:DSCP_COUNT*KP_PRIO_W];
        port_trust = cs_trust_dscp[cfg_port];
        port_default = cs_default_prio[cfg_port*KP_PRIO_W+:KP_PRIO_W];
      end
    end
  end

  wire [HDR_W-1:0] hdr_sel = pa_first_s1 ? pa_hdr_s1 : port_hdr;

  // l4 window bytes, zero past the end of the frame
  reg [UPPER_BYTES*8-1:0] upper_sel;
  reg [LOWER_BYTES*8-1:0] lower_sel;
  integer win_byte;

  // a frame that ends in its first cell fills it, because runts never reach the
  // parser and MAX_FRAME is at least 64, so only a second cell can end early
  always @(*) begin
    upper_sel = pa_first_s1 ? pa_data_s1[UPPER_LO*8+:UPPER_BYTES*8] : port_upper;
    for (win_byte = 0; win_byte < LOWER_BYTES; win_byte = win_byte + 1) begin
      if (!pa_first_s1 && (win_byte < pa_bytes_s1)) begin
        lower_sel[win_byte*8+:8] = pa_data_s1[win_byte*8+:8];
      end else begin
        lower_sel[win_byte*8+:8] = 8'd0;
      end
    end
  end

  wire [1:0] f_ntags;
  wire [2:0] f_pcp;
  wire [KP_L3OFF_W-1:0] f_l3off;
  wire f_v4;
  wire f_v6;
  wire [3:0] f_ihl;
  wire [7:0] f_tclass;
  wire [15:0] f_iplen;
  wire [7:0] f_proto;
  wire f_frag;

  assign {f_ntags, f_pcp, f_l3off, f_v4, f_v6, f_ihl, f_tclass, f_iplen, f_proto, f_frag} = hdr_sel;

  // header and l4 offsets
  wire [6:0] hdr_len = f_v4 ? {1'b0, f_ihl, 2'b00} : 7'd40;
  wire [6:0] l4off = {2'b00, f_l3off} + hdr_len;
  wire is_ip = (f_v4 && (f_ihl >= 4'd5)) || f_v6;
  wire udp_ok = (f_v6 || !f_frag) && (f_proto == PROTO_UDP);
  // verilator lint_off UNUSEDSIGNAL
  wire [6:0] l4_delta = l4off - L4_BASE;
  // verilator lint_on UNUSEDSIGNAL
  wire [3:0] l4_index = l4_delta[5:2];

  // charge in cells, with the small offsets summed first so that each sum takes one adder
  wire [6:0] ip_base = {2'b00, f_l3off} + (f_v6 ? IPV6_HDR : 7'd0);
  wire [7:0] round_base = {1'b0, ip_base} + CHARGE_ROUND[7:0];
  wire [16:0] ip_end = {1'b0, f_iplen} + {10'd0, ip_base};
  wire [16:0] pad_end = PAD_FLOOR + {13'd0, f_ntags, 2'b00};
  // verilator lint_off UNUSEDSIGNAL
  wire [16:0] ip_round = {1'b0, f_iplen} + {9'd0, round_base};
  wire [16:0] pad_round = pad_end + CHARGE_ROUND;
  wire [16:0] charge_end = (ip_end > pad_end) ? ip_round : pad_round;
  // verilator lint_on UNUSEDSIGNAL
  wire [KP_LEN_W:0] max_round = {1'b0, port_max} + MAX_ROUND;
  wire [KP_PKT_CELLS_W-1:0] ip_cells = (|charge_end[16:14]) ? {KP_PKT_CELLS_W{1'b1}} : charge_end[13:6];
  wire [KP_PKT_CELLS_W-1:0] other_cells = max_round[KP_LEN_W] ? {KP_PKT_CELLS_W{1'b1}}
                                                                 : max_round[KP_LEN_W-1:6];

  // priority tables of the port
  wire [KP_PRIO_W-1:0] pcp_prio = pcp_table[f_pcp*KP_PRIO_W+:KP_PRIO_W];
  wire [KP_PRIO_W-1:0] dscp_prio = dscp_table[f_tclass[7:2]*KP_PRIO_W+:KP_PRIO_W];
  wire [KP_PRIO_W-1:0] mapped_prio = port_trust ? dscp_prio : pcp_prio;

  // first shift of the l4 window by whole 16-byte steps
  wire [WIN_BYTES*8-1:0] window = {
    {(WIN_BYTES - UPPER_BYTES - LOWER_BYTES) * 8{1'b0}}, lower_sel, upper_sel
  };
  // verilator lint_off UNUSEDSIGNAL
  wire [WIN_BYTES*8-1:0] window_shift = window >> {l4_index[3:2], 7'd0};
  // verilator lint_on UNUSEDSIGNAL

  reg [WIN1_BYTES*8-1:0] pa_win_s2;
  reg [1:0] pa_step_s2;
  reg pa_udp_s2;
  reg pa_ip_s2;
  reg pa_v6_s2;
  reg [KP_L3OFF_W-1:0] pa_l3off_s2;
  reg [1:0] pa_ecn_s2;
  reg [KP_PKT_CELLS_W-1:0] pa_cells_s2;
  reg [KP_PRIO_W-1:0] pa_mapped_s2;
  reg [KP_PRIO_W-1:0] pa_default_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pa_valid_s2 <= 1'b0;
      pa_port_s2 <= {SEL_W{1'b0}};
      pa_step_s2 <= 2'd0;
      pa_udp_s2 <= 1'b0;
      pa_ip_s2 <= 1'b0;
      pa_v6_s2 <= 1'b0;
      pa_l3off_s2 <= {KP_L3OFF_W{1'b0}};
      pa_ecn_s2 <= 2'd0;
      pa_cells_s2 <= {KP_PKT_CELLS_W{1'b0}};
      pa_mapped_s2 <= {KP_PRIO_W{1'b0}};
      pa_default_s2 <= {KP_PRIO_W{1'b0}};
    end else begin
      pa_valid_s2 <= pa_valid_s1;
      if (pa_valid_s1) begin
        pa_port_s2 <= pa_port_s1;
        pa_step_s2 <= l4_index[1:0];
        pa_udp_s2 <= is_ip && udp_ok;
        pa_ip_s2 <= is_ip;
        pa_v6_s2 <= f_v6;
        pa_l3off_s2 <= f_l3off;
        pa_ecn_s2 <= is_ip ? f_tclass[1:0] : 2'd0;
        pa_cells_s2 <= is_ip ? ip_cells : other_cells;
        pa_mapped_s2 <= mapped_prio;
        pa_default_s2 <= port_default;
      end
    end
  end

  wire pa_win_clk;

  kp_clock_gate u_win_gate (
      .clk(clk),
      .gate_en(pa_valid_s1),
      .test_en(scan_en),
      .gate_clk(pa_win_clk)
  );

  always @(posedge pa_win_clk) begin
    pa_win_s2 <= window_shift[WIN1_BYTES*8-1:0];
  end

  // stage 3: udp and bth fields
  // verilator lint_off UNUSEDSIGNAL
  wire [WIN1_BYTES*8-1:0] win_step = pa_win_s2 >> {pa_step_s2, 5'd0};
  wire [L4_BYTES*8-1:0] l4 = win_step[L4_BYTES*8-1:0];
  // verilator lint_on UNUSEDSIGNAL
  wire [15:0] udp_dport = {l4[2*8+:8], l4[3*8+:8]};
  wire roce = pa_udp_s2 && (udp_dport == ROCE_PORT);
  wire [7:0] bth_opcode = l4[8*8+:8];
  wire [KP_QPN_W-1:0] bth_qpn = {l4[13*8+:8], l4[14*8+:8], l4[15*8+:8]};
  wire [23:0] bth_psn = {l4[17*8+:8], l4[18*8+:8], l4[19*8+:8]};
  wire [1:0] ipv = !pa_ip_s2 ? KP_IPV_NONE : (pa_v6_s2 ? KP_IPV_6 : KP_IPV_4);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pa_he_valid <= 1'b0;
      pa_he_data  <= {KP_HE_W{1'b0}};
    end else begin
      pa_he_valid <= pa_valid_s2;
      if (pa_valid_s2) begin
        pa_he_data <= {KP_HE_W{1'b0}};
        pa_he_data[KP_HE_PORT_LSB+:KP_PORT_W] <= {{(KP_PORT_W - SEL_W) {1'b0}}, pa_port_s2};
        pa_he_data[KP_HE_PRIO_LSB+:KP_PRIO_W] <= roce ? pa_mapped_s2 : pa_default_s2;
        pa_he_data[KP_HE_ROCE] <= roce;
        pa_he_data[KP_HE_QPN_LSB+:KP_QPN_W] <= roce ? bth_qpn : {KP_QPN_W{1'b0}};
        pa_he_data[KP_HE_OPCODE_LSB+:8] <= roce ? bth_opcode : 8'd0;
        pa_he_data[KP_HE_PSN_LSB+:24] <= roce ? bth_psn : 24'd0;
        pa_he_data[KP_HE_IPV_LSB+:2] <= ipv;
        pa_he_data[KP_HE_L3OFF_LSB+:KP_L3OFF_W] <= pa_l3off_s2;
        pa_he_data[KP_HE_ECN_LSB+:2] <= pa_ecn_s2;
        pa_he_data[KP_HE_CELLS_LSB+:KP_PKT_CELLS_W] <= pa_cells_s2;
        pa_he_data[KP_HE_READRSP] <= roce && (bth_opcode >= KP_BTH_READ_RSP_FIRST) &&
            (bth_opcode <= KP_BTH_READ_RSP_ONLY);
      end
    end
  end

endmodule
