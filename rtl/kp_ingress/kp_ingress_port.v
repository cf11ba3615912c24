module kp_ingress_port (
    clk,
    rst_n,
    scan_en,
    beat_offer,
    beat_valid,
    beat_data,
    beat_keep,
    beat_last,
    beat_user,
    port_en,
    max_frame,
    mac_addr,
    mac_set,
    slot_grant,
    slot_ready,
    slot_data,
    slot_first,
    slot_last,
    slot_bytes,
    slot_err,
    port_ev,
    ctrl_ev,
    pause_valid,
    pause_event,
    port_busy
);

  parameter MAC_W = 512;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_cell.vh"
  `include "kp_stats.vh"
  `include "kp_records.vh"
  // verilator lint_on UNUSEDPARAM

  localparam BEAT_BYTES = MAC_W / 8;
  localparam BEATS = KP_CELL_W / MAC_W;
  localparam SEG_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam BEAT_BYTES_W = $clog2(BEAT_BYTES) + 1;
  localparam ROOM_W = KP_LEN_W + 1;

  // cell queue, deep enough in KP4 to ride out a burst of short frames on every port
  localparam QUEUE_DEPTH = (BEATS > 1) ? 128 : 4;
  localparam QUEUE_ADDR_W = $clog2(QUEUE_DEPTH);
  localparam QUEUE_PTR_W = QUEUE_ADDR_W + 1;
  localparam SIDE_W = 2 + KP_CELL_BYTES_W + KP_CERR_W;
  localparam ENTRY_W = KP_CELL_W + SIDE_W;
  localparam QUEUE_TWO_FREE = QUEUE_DEPTH - 2;
  localparam [QUEUE_PTR_W-1:0] QUEUE_FULL = QUEUE_DEPTH[QUEUE_PTR_W-1:0];
  localparam [QUEUE_PTR_W-1:0] QUEUE_ROOM_TWO = QUEUE_TWO_FREE[QUEUE_PTR_W-1:0];

  // idle cycles that mark a frame boundary
  localparam SYNC_IDLE = 16;
  localparam SYNC_W = $clog2(SYNC_IDLE);
  localparam SYNC_LAST_INT = SYNC_IDLE - 1;
  localparam [SYNC_W-1:0] SYNC_LAST = SYNC_LAST_INT[SYNC_W-1:0];

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RECV = 2'd1;
  localparam [1:0] ST_SKIP = 2'd2;

  localparam [KP_CELL_BYTES_W-1:0] CELL_FULL = KP_CELL_BYTES;
  localparam [KP_LEN_W-1:0] FRAME_CAP = ((1 << KP_PKT_CELLS_W) - 1) * KP_CELL_BYTES;
  localparam [KP_CELL_BYTES_W-1:0] CELL_MIN = KP_MIN_FRAME;

  // MAC control frame type, bytes 12 and 13 in a first beat of at least 14 bytes
  localparam CTRL_HEAD_BYTES = 14;
  localparam [15:0] CTRL_TYPE = 16'h8808;

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire beat_offer;
  input wire beat_valid;
  input wire [MAC_W-1:0] beat_data;
  input wire [BEAT_BYTES-1:0] beat_keep;
  input wire beat_last;
  input wire beat_user;
  input wire port_en;
  input wire [KP_LEN_W-1:0] max_frame;
  input wire [47:0] mac_addr;
  input wire mac_set;
  input wire slot_grant;
  output wire slot_ready;
  output wire [KP_CELL_W-1:0] slot_data;
  output wire slot_first;
  output wire slot_last;
  output wire [KP_CELL_BYTES_W-1:0] slot_bytes;
  output wire [KP_CERR_W-1:0] slot_err;
  output reg [KP_IG_EV_W-1:0] port_ev;
  output wire ctrl_ev;
  output wire pause_valid;
  output wire [KP_PE_W-1:0] pause_event;
  output wire port_busy;

  // input register
  reg ig_valid_s1;
  reg ig_offer_s1;
  reg [MAC_W-1:0] ig_data_s1;
  reg [BEAT_BYTES_W-1:0] ig_bytes_s1;
  reg ig_last_s1;
  reg ig_user_s1;
  reg ig_en_s1;
  reg ig_ctrl_s1;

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

  // the type compare sits ahead of the input register to keep it off the frame path
  wire [15:0] beat_type = {beat_data[12*8+:8], beat_data[13*8+:8]};
  wire beat_ctrl = beat_keep[CTRL_HEAD_BYTES-1] && (beat_type == CTRL_TYPE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ig_valid_s1 <= 1'b0;
      ig_offer_s1 <= 1'b1;
      ig_bytes_s1 <= {BEAT_BYTES_W{1'b0}};
      ig_last_s1 <= 1'b0;
      ig_user_s1 <= 1'b0;
      ig_en_s1 <= 1'b0;
      ig_ctrl_s1 <= 1'b0;
    end else begin
      ig_valid_s1 <= beat_valid;
      ig_offer_s1 <= beat_offer;
      ig_bytes_s1 <= beat_bytes;
      ig_last_s1 <= beat_last;
      ig_user_s1 <= beat_user;
      ig_en_s1 <= port_en;
      ig_ctrl_s1 <= beat_ctrl;
    end
  end

  wire beat_clk;

  kp_clock_gate u_beat_gate (
      .clk(clk),
      .gate_en(beat_valid),
      .test_en(scan_en),
      .gate_clk(beat_clk)
  );

  always @(posedge beat_clk) begin
    ig_data_s1 <= beat_data;
  end

  // frame boundary search after reset
  reg sync_q;
  reg [SYNC_W-1:0] idle_run_q;
  reg tail_seen_q;
  reg tail_en_q;

  wire tail_beat = ig_valid_s1 && !sync_q;
  wire idle_done = !sync_q && !ig_offer_s1 && (idle_run_q == SYNC_LAST);
  wire sync_found = (tail_beat && ig_last_s1) || idle_done;
  wire tail_count = sync_found && (tail_seen_q || tail_beat) && (tail_en_q || (tail_beat && ig_en_s1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= 1'b0;
      idle_run_q <= {SYNC_W{1'b0}};
      tail_seen_q <= 1'b0;
      tail_en_q <= 1'b0;
    end else if (!sync_q) begin
      sync_q <= sync_found;
      idle_run_q <= ig_offer_s1 ? {SYNC_W{1'b0}} : idle_run_q + 1'b1;
      if (tail_beat) begin
        tail_seen_q <= 1'b1;
        tail_en_q   <= tail_en_q || ig_en_s1;
      end
    end
  end

  // frame state
  reg [1:0] state_q;
  reg skip_count_q;
  reg skip_en_q;
  reg [ROOM_W-1:0] room_q;
  reg [KP_CELL_BYTES_W-1:0] fill_q;
  reg first_q;
  reg [1:0] queued_q;
  reg abort_pend_q;

  // cell queue state
  reg [QUEUE_PTR_W-1:0] wr_ptr_q;
  reg [QUEUE_PTR_W-1:0] commit_ptr_q;
  reg [QUEUE_PTR_W-1:0] rd_ptr_q;
  reg [QUEUE_PTR_W-1:0] count_q;
  reg head_valid_q;

  wire queue_full = (count_q == QUEUE_FULL);
  wire queue_two = (count_q <= QUEUE_ROOM_TWO);

  // control frames, taken off the stream whatever the port enable says
  wire in_sync_beat = ig_valid_s1 && sync_q;
  wire frame_idle = (state_q == ST_IDLE);
  wire ctrl_beat;
  wire ctrl_open;
  wire ctrl_runt;
  wire ctrl_fcs;

  kp_ingress_ctrl #(
      .MAC_W(MAC_W)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .scan_en(scan_en),
      .beat_valid(in_sync_beat),
      .frame_idle(frame_idle),
      .beat_ctrl(ig_ctrl_s1),
      .beat_data(ig_data_s1),
      .beat_bytes(ig_bytes_s1),
      .beat_last(ig_last_s1),
      .beat_user(ig_user_s1),
      .mac_addr(mac_addr),
      .mac_set(mac_set),
      .ctrl_beat(ctrl_beat),
      .ctrl_open(ctrl_open),
      .ctrl_runt(ctrl_runt),
      .ctrl_fcs(ctrl_fcs),
      .ctrl_pause(pause_valid),
      .ctrl_discard(ctrl_ev),
      .pause_event(pause_event)
  );

  // beat decode
  wire data_beat = in_sync_beat && !ctrl_beat;
  wire [ROOM_W-1:0] beat_bytes_ext = {{(ROOM_W - BEAT_BYTES_W) {1'b0}}, ig_bytes_s1};
  // a frame is cut at 255 cells even when MAX_FRAME allows up to 256, because
  // the charge and every cell count downstream are 8 bits wide
  wire [KP_LEN_W-1:0] frame_limit = (max_frame > FRAME_CAP) ? FRAME_CAP : max_frame;
  wire [ROOM_W-1:0] room_now = (state_q == ST_IDLE) ? {1'b0, frame_limit} : room_q;
  wire frame_start = data_beat && (state_q == ST_IDLE) && ig_en_s1;
  wire frame_cont = data_beat && (state_q == ST_RECV) && ig_en_s1;
  wire take = frame_start || frame_cont;
  wire abort_now = (state_q == ST_RECV) && !ig_en_s1;
  wire over = take && ((beat_bytes_ext > room_now) || ((beat_bytes_ext == room_now) && !ig_last_s1));
  wire cell_first = frame_start || first_q;

  wire [KP_CELL_BYTES_W-1:0] fill_base = frame_start ? {KP_CELL_BYTES_W{1'b0}} : fill_q;
  wire [KP_CELL_BYTES_W-1:0] fill_next = fill_base + {{(KP_CELL_BYTES_W - BEAT_BYTES_W) {1'b0}}, ig_bytes_s1};
  // a cut leaves at most one cell of room, so the low bits of the room are enough
  wire [KP_CELL_BYTES_W-1:0] cut_bytes = fill_base + room_now[KP_CELL_BYTES_W-1:0];
  wire [KP_CELL_BYTES_W-1:0] close_bytes = over ? cut_bytes : fill_next;
  wire close_last = ig_last_s1 || over;
  wire close_cell = take && ((fill_next == CELL_FULL) || close_last);
  wire runt = close_cell && ig_last_s1 && cell_first && !over && (fill_next < CELL_MIN);

  // room: a first cell needs a second entry for the cell that completes the headers,
  // and no frame starts queueing while an abort cell waits
  wire room_first = !abort_pend_q && (close_last ? !queue_full : queue_two);
  wire room_ok = cell_first ? room_first : !queue_full;
  wire close_ok = close_cell && !runt && room_ok;
  wire overflow = close_cell && !runt && !room_ok;
  wire overflow_abort = overflow && !cell_first;

  wire fcs_err = close_ok && ig_last_s1 && ig_user_s1 && !over;
  wire cut = close_ok && over;

  // a frame ended before its second cell is queued is taken back from the queue;
  // after that it ends with an abort cell, which waits for an entry when the queue is full
  wire abort_rewind = abort_now && (queued_q == 2'd1);
  wire abort_cell_now = abort_now && (queued_q == 2'd2) && !queue_full;
  wire abort_defer = (abort_now && (queued_q == 2'd2) && queue_full) || overflow_abort;
  wire abort_pend_write = abort_pend_q && !queue_full;

  wire skip_start = data_beat && (state_q == ST_IDLE) && !ig_en_s1 && !ig_last_s1;
  wire skip_end = data_beat && (state_q == ST_SKIP) && ig_last_s1;
  wire skip_beat_en = data_beat && (state_q == ST_SKIP) && ig_en_s1;
  wire skip_count = skip_end && skip_count_q && (skip_en_q || ig_en_s1);

  // a KP1 cell is one beat, so the segment is not used there
  // verilator lint_off UNUSEDSIGNAL
  wire [SEG_W-1:0] fill_seg;
  // verilator lint_on UNUSEDSIGNAL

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
    port_ev[KP_PS_RX_FRAMES] = frame_start;
    port_ev[KP_PS_DROP_RUNT] = runt || ctrl_runt;
    port_ev[KP_PS_DROP_FCS] = fcs_err || ctrl_fcs;
    port_ev[KP_PS_DROP_OVERSIZE] = cut;
    port_ev[KP_PS_DISCARD_SYNC] = tail_count || skip_count;
    port_ev[KP_IG_EV_OVERFLOW] = overflow;
  end

  // frame state update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      skip_count_q <= 1'b0;
      skip_en_q <= 1'b0;
      room_q <= {ROOM_W{1'b0}};
      fill_q <= {KP_CELL_BYTES_W{1'b0}};
      first_q <= 1'b0;
      queued_q <= 2'd0;
    end else begin
      if (take) begin
        room_q  <= room_now - beat_bytes_ext;
        fill_q  <= close_cell ? {KP_CELL_BYTES_W{1'b0}} : fill_next;
        first_q <= cell_first && !close_cell;
        if (frame_start) begin
          queued_q <= close_ok ? 2'd1 : 2'd0;
        end else if (close_ok && (queued_q != 2'd2)) begin
          queued_q <= queued_q + 2'd1;
        end
        if (ig_last_s1) begin
          state_q <= ST_IDLE;
        end else if (over || overflow) begin
          state_q <= ST_SKIP;
          skip_count_q <= 1'b0;
        end else begin
          state_q <= ST_RECV;
        end
      end else if (abort_now) begin
        fill_q <= {KP_CELL_BYTES_W{1'b0}};
        first_q <= 1'b0;
        state_q <= (ig_valid_s1 && ig_last_s1) ? ST_IDLE : ST_SKIP;
        skip_count_q <= 1'b0;
      end else if (skip_start) begin
        // a frame that starts while the port is disabled
        state_q <= ST_SKIP;
        skip_count_q <= 1'b1;
        skip_en_q <= 1'b0;
      end else if (skip_end) begin
        state_q <= ST_IDLE;
      end else if (skip_beat_en) begin
        skip_en_q <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pend_q <= 1'b0;
    end else if (abort_defer) begin
      abort_pend_q <= 1'b1;
    end else if (abort_pend_write) begin
      abort_pend_q <= 1'b0;
    end
  end

  // cell assembly, one beat segment per write, each segment behind its own gate
  wire [KP_CELL_W-1:0] cell_data;

  // Segments past the closing beat are written as zero. The segment registers
  // have no reset, and a lane taken from one that was never loaded would make
  // the buffer's check bits and ECC flags unknown in a simulation from X.
  genvar seg;
  generate
    if (BEATS > 1) begin : g_asm
      localparam SEG_TOP_INT = BEATS - 1;
      localparam [SEG_W-1:0] SEG_TOP = SEG_TOP_INT[SEG_W-1:0];

      for (seg = 0; seg < BEATS - 1; seg = seg + 1) begin : g_part
        localparam [SEG_W-1:0] SEG_INDEX = seg;
        wire seg_take = take && (fill_seg == SEG_INDEX);
        wire seg_held = (fill_seg > SEG_INDEX);
        wire seg_clk;
        reg [MAC_W-1:0] seg_q;

        kp_clock_gate u_seg_gate (
            .clk(clk),
            .gate_en(seg_take && !close_cell),
            .test_en(scan_en),
            .gate_clk(seg_clk)
        );

        always @(posedge seg_clk) begin
          seg_q <= ig_data_s1;
        end

        // the closing beat goes straight to the queue
        assign cell_data[seg*MAC_W+:MAC_W] = seg_take ? ig_data_s1 : (seg_held ? seg_q : {MAC_W{1'b0}});
      end

      // a beat in the top segment always closes its cell, so it has no register
      assign cell_data[(BEATS-1)*MAC_W+:MAC_W] = (take && (fill_seg == SEG_TOP)) ? ig_data_s1 : {MAC_W{1'b0}};
    end else begin : g_noasm
      assign cell_data = ig_data_s1;
    end
  endgenerate

  // queue write
  wire push_abort = abort_cell_now || abort_pend_write;
  wire push = close_ok || push_abort;
  wire [KP_CELL_BYTES_W-1:0] push_bytes = close_ok ? close_bytes : (abort_cell_now ? fill_q : {KP_CELL_BYTES_W{1'b0}});
  wire push_first = close_ok && cell_first;
  wire push_last = close_ok ? close_last : 1'b1;
  wire push_commit = push && !(push_first && !push_last);
  reg [KP_CERR_W-1:0] push_err;

  always @(*) begin
    push_err = {KP_CERR_W{1'b0}};
    if (close_ok) begin
      push_err[KP_CERR_FCS] = fcs_err;
      push_err[KP_CERR_OVERSIZE] = over;
    end else begin
      push_err[KP_CERR_ABORT] = 1'b1;
    end
  end

  // queue read, ahead of the grant so that the head is always a registered read
  wire pop = (commit_ptr_q != rd_ptr_q) && (!head_valid_q || slot_grant);
  wire [QUEUE_PTR_W-1:0] wr_ptr_next = wr_ptr_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {QUEUE_PTR_W{1'b0}};
      commit_ptr_q <= {QUEUE_PTR_W{1'b0}};
      rd_ptr_q <= {QUEUE_PTR_W{1'b0}};
      count_q <= {QUEUE_PTR_W{1'b0}};
      head_valid_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_next;
      end else if (abort_rewind) begin
        wr_ptr_q <= commit_ptr_q;
      end
      if (push_commit) begin
        commit_ptr_q <= wr_ptr_next;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + {{(QUEUE_PTR_W - 1) {1'b0}}, push} - {{(QUEUE_PTR_W - 1) {1'b0}}, pop}
               - {{(QUEUE_PTR_W - 1) {1'b0}}, abort_rewind};
      if (pop) begin
        head_valid_q <= 1'b1;
      end else if (slot_grant) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  wire [ENTRY_W-1:0] entry_in = {push_first, push_last, push_bytes, push_err, cell_data};
  wire [ENTRY_W-1:0] entry_out;

  kp_ram_1r1w #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_queue (
      .clk(clk),
      .scan_en(scan_en),
      .wr_en(push),
      .wr_addr(wr_ptr_q[QUEUE_ADDR_W-1:0]),
      .wr_data(entry_in),
      .rd_en(pop),
      .rd_addr(rd_ptr_q[QUEUE_ADDR_W-1:0]),
      .rd_data(entry_out)
  );

  assign slot_ready = head_valid_q;
  assign {slot_first, slot_last, slot_bytes, slot_err, slot_data} = entry_out;
  assign port_busy = ig_valid_s1 || !sync_q || (state_q == ST_RECV) || ctrl_open || (count_q != {QUEUE_PTR_W{1'b0}})
                   || head_valid_q || abort_pend_q;

endmodule
