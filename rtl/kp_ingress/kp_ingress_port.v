module kp_ingress_port (
    clk,
    rst_n,
    beat_valid,
    beat_data,
    beat_keep,
    beat_last,
    beat_user,
    beat_held,
    port_en,
    max_frame,
    slot_grant,
    slot_ready,
    slot_urgent,
    slot_soon,
    slot_data,
    slot_first,
    slot_last,
    slot_bytes,
    slot_err,
    port_ev,
    port_busy
);

  parameter MAC_W = 512;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_cell.vh"
  `include "kp_stats.vh"
  // verilator lint_on UNUSEDPARAM

  localparam BEAT_BYTES = MAC_W / 8;
  localparam BEATS = KP_CELL_W / MAC_W;
  localparam SEG_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam BEAT_BYTES_W = $clog2(BEAT_BYTES) + 1;
  localparam ROOM_W = KP_LEN_W + 1;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RECV = 2'd1;
  localparam [1:0] ST_SKIP = 2'd2;

  localparam [KP_CELL_BYTES_W-1:0] CELL_FULL = KP_CELL_BYTES;
  localparam [KP_LEN_W-1:0] FRAME_CAP = ((1 << KP_PKT_CELLS_W) - 1) * KP_CELL_BYTES;
  localparam [KP_CELL_BYTES_W-1:0] CELL_MIN = KP_MIN_FRAME;

  input wire clk;
  input wire rst_n;
  input wire beat_valid;
  input wire [MAC_W-1:0] beat_data;
  input wire [BEAT_BYTES-1:0] beat_keep;
  input wire beat_last;
  input wire beat_user;
  input wire beat_held;
  input wire port_en;
  input wire [KP_LEN_W-1:0] max_frame;
  input wire slot_grant;
  output wire slot_ready;
  output wire slot_urgent;
  output wire slot_soon;
  output wire [KP_CELL_W-1:0] slot_data;
  output wire slot_first;
  output wire slot_last;
  output wire [KP_CELL_BYTES_W-1:0] slot_bytes;
  output wire [KP_CERR_W-1:0] slot_err;
  output reg [KP_IG_EV_W-1:0] port_ev;
  output wire port_busy;

  // input register
  reg ig_valid_s1;
  reg [MAC_W-1:0] ig_data_s1;
  reg [BEAT_BYTES_W-1:0] ig_bytes_s1;
  reg ig_last_s1;
  reg ig_user_s1;
  reg ig_held_s1;
  reg ig_en_s1;

  // keep is contiguous from byte 0, so the byte count is the highest set lane plus one
  reg [BEAT_BYTES_W-1:0] beat_bytes;
  integer lane;

  always @(*) begin
    beat_bytes = {BEAT_BYTES_W{1'b0}};
    for (lane = 0; lane < BEAT_BYTES; lane = lane + 1) begin
      if (beat_keep[lane]) begin
        beat_bytes = lane[BEAT_BYTES_W-1:0] + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ig_valid_s1 <= 1'b0;
      ig_bytes_s1 <= {BEAT_BYTES_W{1'b0}};
      ig_last_s1 <= 1'b0;
      ig_user_s1 <= 1'b0;
      ig_held_s1 <= 1'b0;
      ig_en_s1 <= 1'b0;
    end else begin
      ig_valid_s1 <= beat_valid;
      ig_bytes_s1 <= beat_bytes;
      ig_last_s1 <= beat_last;
      ig_user_s1 <= beat_user;
      ig_held_s1 <= beat_held;
      ig_en_s1 <= port_en;
    end
  end

  wire beat_clk;

  kp_clock_gate u_beat_gate (
      .clk(clk),
      .gate_en(beat_valid),
      .test_en(1'b0),
      .gate_clk(beat_clk)
  );

  always @(posedge beat_clk) begin
    ig_data_s1 <= beat_data;
  end

  // frame state
  reg [1:0] state_q;
  reg skip_sync_q;
  reg skip_seen_en_q;
  reg [ROOM_W-1:0] room_q;
  reg [KP_CELL_BYTES_W-1:0] fill_q;
  reg first_q;
  reg abort_pend_q;

  // two-cell accumulator
  reg [KP_CELL_BYTES_W-1:0] acc_bytes_q[0:1];
  reg [1:0] acc_first_q;
  reg [1:0] acc_last_q;
  reg [KP_CERR_W-1:0] acc_err_q[0:1];
  reg [1:0] acc_ready_q;
  reg wr_slot_q;
  reg rd_slot_q;

  // beat decode
  wire [ROOM_W-1:0] beat_bytes_ext = {{(ROOM_W - BEAT_BYTES_W) {1'b0}}, ig_bytes_s1};
  // a frame is cut at 255 cells even when MAX_FRAME allows up to 256, because
  // the charge and every cell count downstream are 8 bits wide
  wire [KP_LEN_W-1:0] frame_limit = (max_frame > FRAME_CAP) ? FRAME_CAP : max_frame;
  wire [ROOM_W-1:0] room_now = (state_q == ST_IDLE) ? {1'b0, frame_limit} : room_q;
  wire fill_free = !acc_ready_q[wr_slot_q];
  wire frame_start = ig_valid_s1 && (state_q == ST_IDLE) && ig_en_s1 && !ig_held_s1 && !abort_pend_q;
  wire frame_cont = ig_valid_s1 && (state_q == ST_RECV) && ig_en_s1;
  // a beat with no free slot ends its frame with an abort cell, leaving the waiting cells intact
  wire overflow = (frame_start || frame_cont) && !fill_free;
  wire take = (frame_start || frame_cont) && fill_free;
  wire abort_now = (state_q == ST_RECV) && !ig_en_s1;
  wire over = take && ((beat_bytes_ext > room_now) || ((beat_bytes_ext == room_now) && !ig_last_s1));
  wire cell_first = frame_start || first_q;

  wire [KP_CELL_BYTES_W-1:0] fill_base = frame_start ? {KP_CELL_BYTES_W{1'b0}} : fill_q;
  wire [KP_CELL_BYTES_W-1:0] fill_next = fill_base + {{(KP_CELL_BYTES_W - BEAT_BYTES_W) {1'b0}}, ig_bytes_s1};
  // a cut leaves at most one cell of room, so the low bits of the room are enough
  wire [KP_CELL_BYTES_W-1:0] cut_bytes = fill_base + room_now[KP_CELL_BYTES_W-1:0];
  wire [KP_CELL_BYTES_W-1:0] close_bytes = over ? cut_bytes : fill_next;
  wire close_cell = take && ((fill_next == CELL_FULL) || ig_last_s1 || over);
  wire runt = take && ig_last_s1 && cell_first && !over && (fill_next < CELL_MIN);
  wire fcs_err = take && ig_last_s1 && ig_user_s1 && !over && !runt;
  wire abort_close = (abort_now && !first_q && fill_free) || (abort_pend_q && fill_free);
  wire abort_defer = (abort_now && !first_q && !fill_free) || (frame_cont && !fill_free);
  wire skip_end = ig_valid_s1 && ig_last_s1 && (state_q == ST_SKIP);
  wire idle_skip = ig_valid_s1 && (state_q == ST_IDLE) && !frame_start;
  wire sync_count = (skip_end && skip_sync_q && (skip_seen_en_q || ig_en_s1))
                 || (idle_skip && ig_last_s1 && ig_en_s1);
  wire [SEG_W-1:0] fill_seg;

  generate
    if (BEATS > 1) begin : g_seg
      assign fill_seg = fill_base[KP_CELL_BYTES_W-2-:SEG_W];
    end else begin : g_noseg
      assign fill_seg = 1'b0;
    end
  endgenerate

  // events
  always @(*) begin
    port_ev = {KP_IG_EV_W{1'b0}};
    port_ev[KP_PS_RX_FRAMES] = ig_valid_s1 && (state_q == ST_IDLE) && ig_en_s1 && !ig_held_s1;
    port_ev[KP_PS_DROP_RUNT] = runt;
    port_ev[KP_PS_DROP_FCS] = fcs_err;
    port_ev[KP_PS_DROP_OVERSIZE] = over;
    port_ev[KP_PS_DISCARD_SYNC] = sync_count;
  end

  // frame state update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      skip_sync_q <= 1'b1;
      skip_seen_en_q <= 1'b0;
      room_q <= {ROOM_W{1'b0}};
      fill_q <= {KP_CELL_BYTES_W{1'b0}};
      first_q <= 1'b0;
      abort_pend_q <= 1'b0;
    end else begin
      if (take) begin
        room_q  <= room_now - beat_bytes_ext;
        fill_q  <= close_cell ? {KP_CELL_BYTES_W{1'b0}} : fill_next;
        first_q <= cell_first && !close_cell;
        if (ig_last_s1) begin
          state_q <= ST_IDLE;
        end else if (over) begin
          state_q <= ST_SKIP;
          skip_sync_q <= 1'b0;
        end else begin
          state_q <= ST_RECV;
        end
      end else if (overflow) begin
        fill_q <= {KP_CELL_BYTES_W{1'b0}};
        first_q <= 1'b0;
        state_q <= ig_last_s1 ? ST_IDLE : ST_SKIP;
        skip_sync_q <= 1'b0;
      end else if (abort_now) begin
        fill_q <= {KP_CELL_BYTES_W{1'b0}};
        first_q <= 1'b0;
        state_q <= (ig_valid_s1 && ig_last_s1) ? ST_IDLE : ST_SKIP;
        skip_sync_q <= 1'b0;
      end else if (idle_skip && !ig_last_s1) begin
        // frame seen starting while disabled, held across reset, or while an abort cell waits for a slot
        state_q <= ST_SKIP;
        skip_sync_q <= 1'b1;
        skip_seen_en_q <= ig_en_s1;
      end else if (skip_end) begin
        state_q <= ST_IDLE;
        skip_seen_en_q <= 1'b0;
      end else if (ig_valid_s1 && (state_q == ST_SKIP) && ig_en_s1) begin
        skip_seen_en_q <= 1'b1;
      end

      if (abort_defer) begin
        abort_pend_q <= 1'b1;
      end else if (abort_close) begin
        abort_pend_q <= 1'b0;
      end
    end
  end

  // accumulator control
  wire slot_push = (close_cell && !runt) || abort_close;
  wire [KP_CELL_BYTES_W-1:0] push_bytes = take ? close_bytes : (abort_now ? fill_q : {KP_CELL_BYTES_W{1'b0}});
  wire push_first = take ? cell_first : 1'b0;
  wire push_last = take ? (ig_last_s1 || over) : 1'b1;
  reg [KP_CERR_W-1:0] push_err;

  always @(*) begin
    push_err = {KP_CERR_W{1'b0}};
    if (take) begin
      push_err[KP_CERR_FCS] = fcs_err;
      push_err[KP_CERR_OVERSIZE] = over;
    end else begin
      push_err[KP_CERR_ABORT] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_ready_q <= 2'b00;
      acc_first_q <= 2'b00;
      acc_last_q <= 2'b00;
      acc_bytes_q[0] <= {KP_CELL_BYTES_W{1'b0}};
      acc_bytes_q[1] <= {KP_CELL_BYTES_W{1'b0}};
      acc_err_q[0] <= {KP_CERR_W{1'b0}};
      acc_err_q[1] <= {KP_CERR_W{1'b0}};
      wr_slot_q <= 1'b0;
      rd_slot_q <= 1'b0;
    end else begin
      if (slot_grant) begin
        acc_ready_q[rd_slot_q] <= 1'b0;
        rd_slot_q <= !rd_slot_q;
      end
      if (slot_push) begin
        acc_ready_q[wr_slot_q] <= 1'b1;
        acc_bytes_q[wr_slot_q] <= push_bytes;
        acc_first_q[wr_slot_q] <= push_first;
        acc_last_q[wr_slot_q] <= push_last;
        acc_err_q[wr_slot_q] <= push_err;
        wr_slot_q <= !wr_slot_q;
      end
    end
  end

  // accumulator data, one beat segment per write, each segment behind its own gate
  wire [2*KP_CELL_W-1:0] acc_data_all;

  genvar slot;
  genvar seg;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      for (seg = 0; seg < BEATS; seg = seg + 1) begin : g_part
        localparam [0:0] SLOT_INDEX = slot;
        localparam [SEG_W-1:0] SEG_INDEX = seg;
        wire seg_clk;
        reg [MAC_W-1:0] seg_q;

        kp_clock_gate u_seg_gate (
            .clk(clk),
            .gate_en(take && (wr_slot_q == SLOT_INDEX) && (fill_seg == SEG_INDEX)),
            .test_en(1'b0),
            .gate_clk(seg_clk)
        );

        always @(posedge seg_clk) begin
          seg_q <= ig_data_s1;
        end

        assign acc_data_all[slot*KP_CELL_W+seg*MAC_W+:MAC_W] = seg_q;
      end
    end
  endgenerate

  assign slot_ready = acc_ready_q[rd_slot_q];
  // deadline of the waiting cell: now when the other slot is full and a beat comes next,
  // soon when the other slot is full or two beats from full
  wire other_full = (&acc_ready_q) || slot_push;
  wire [KP_CELL_BYTES_W-1:0] fill_after = !take ? fill_q : (close_cell ? {KP_CELL_BYTES_W{1'b0}} : fill_next);

  assign slot_urgent = slot_ready && other_full && beat_valid;
  assign slot_soon = slot_ready && (other_full || fill_after[KP_CELL_BYTES_W-2]);
  assign slot_data = rd_slot_q ? acc_data_all[KP_CELL_W+:KP_CELL_W] : acc_data_all[0+:KP_CELL_W];
  assign slot_first = acc_first_q[rd_slot_q];
  assign slot_last = acc_last_q[rd_slot_q];
  assign slot_bytes = acc_bytes_q[rd_slot_q];
  assign slot_err = acc_err_q[rd_slot_q];
  assign port_busy = ig_valid_s1 || (state_q == ST_RECV) || (|acc_ready_q) || abort_pend_q;

endmodule
