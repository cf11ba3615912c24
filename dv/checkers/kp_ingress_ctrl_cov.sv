module kp_ingress_ctrl_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        port_en,
    input logic        ctrl_first,
    input logic        ctrl_open,
    input logic        ctrl_runt,
    input logic        ctrl_fcs,
    input logic        ctrl_pause,
    input logic        ctrl_discard,
    input logic        frame_exact,
    input logic        dest_match,
    input logic        group_match,
    input logic [15:0] beat_opcode
);

  localparam int PAUSE = 0;
  localparam int RUNT = 1;
  localparam int FCS = 2;
  localparam int BY_OPCODE = 3;
  localparam int BY_DESTINATION = 4;
  localparam int BY_LENGTH = 5;
  localparam logic [15:0] PFC_OPCODE = 16'h0101;

  // control frame outcomes, a consumed frame by its first failing field
  covergroup cg_ingress_ctrl with function sample (int outcome, bit enabled);
    cp_outcome: coverpoint outcome {
      bins pause = {PAUSE};
      bins runt = {RUNT};
      bins fcs = {FCS};
      bins consumed_opcode = {BY_OPCODE};
      bins consumed_destination = {BY_DESTINATION};
      bins consumed_length = {BY_LENGTH};
    }
    cp_port: coverpoint enabled {
      bins disabled = {1'b0};
      bins enabled = {1'b1};
    }
  endgroup

  // acted-on frames by destination, and one whose first beat follows the last beat of another
  covergroup cg_ingress_pause with function sample (bit group, bit back_to_back);
    cp_destination: coverpoint group {
      bins port_address = {1'b0};
      bins pfc_group = {1'b1};
    }
    cp_spacing: coverpoint back_to_back {
      bins back_to_back = {1'b1};
    }
  endgroup

  cg_ingress_ctrl u_ctrl_cg = new();
  cg_ingress_pause u_pause_cg = new();

  // header matches of the first beat, held through the frame
  logic dest_q;
  logic group_q;
  logic opcode_q;
  logic follows_q;
  logic pause_seen_q;

  wire opcode_now = (beat_opcode == PFC_OPCODE);
  wire dest_ok = ctrl_open ? dest_q : dest_match;
  wire group_ok = ctrl_open ? group_q : group_match;
  wire opcode_ok = ctrl_open ? opcode_q : opcode_now;
  wire follows = ctrl_open ? follows_q : pause_seen_q;

  // the port clock runs in the cycle after any beat, so the previous edge is the previous cycle here
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dest_q <= 1'b0;
      group_q <= 1'b0;
      opcode_q <= 1'b0;
      follows_q <= 1'b0;
      pause_seen_q <= 1'b0;
    end else begin
      pause_seen_q <= ctrl_pause;
      if (ctrl_first) begin
        dest_q <= dest_match;
        group_q <= group_match;
        opcode_q <= opcode_now;
        follows_q <= pause_seen_q;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !kp_scan_pkg::scan_dirty) begin
      if (ctrl_pause) begin
        u_ctrl_cg.sample(PAUSE, port_en);
        u_pause_cg.sample(group_ok, follows);
      end
      if (ctrl_runt) u_ctrl_cg.sample(RUNT, port_en);
      if (ctrl_fcs) u_ctrl_cg.sample(FCS, port_en);
      if (ctrl_discard) begin
        if (!frame_exact) u_ctrl_cg.sample(BY_LENGTH, port_en);
        else if (!dest_ok) u_ctrl_cg.sample(BY_DESTINATION, port_en);
        else if (!opcode_ok) u_ctrl_cg.sample(BY_OPCODE, port_en);
      end
    end
  end

endmodule

bind kp_ingress_port kp_ingress_ctrl_cov u_ctrl_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .port_en     (ig_en_s1),
    .ctrl_first  (u_ctrl.ctrl_first),
    .ctrl_open   (u_ctrl.open_q),
    .ctrl_runt   (u_ctrl.ctrl_runt),
    .ctrl_fcs    (u_ctrl.ctrl_fcs),
    .ctrl_pause  (u_ctrl.ctrl_pause),
    .ctrl_discard(u_ctrl.ctrl_discard),
    .frame_exact (u_ctrl.count_total == 64),
    .dest_match  (u_ctrl.dest_match),
    .group_match (u_ctrl.beat_dest == 48'h0180_C200_0001),
    .beat_opcode (u_ctrl.beat_opcode)
);
