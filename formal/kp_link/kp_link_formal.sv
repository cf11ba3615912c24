// Cell conservation of the link unit at 2 banks of ROWS rows, one port and two queues.
// The environment keeps to the rules of the buffer, admission, verdict and scheduler
// interfaces. The check is bounded to 14 cycles from reset (the bmc task of kp_link.sby).
module kp_link_formal #(
    parameter int ROWS = 4
) (
    input logic clk,
    input logic in_wr_try,
    input logic in_wr_bank,
    input logic [1:0] in_pkt_cells,
    input logic in_dec_go,
    input logic in_dec_admit,
    input logic in_dec_qprio,
    input logic in_dec_aprio,
    input logic [1:0] in_dec_charge,
    input logic in_dec_qpchg,
    input logic in_dec_carve,
    input logic in_vd_go,
    input logic in_vd_good,
    input logic in_deq_go,
    input logic in_deq_queue,
    input logic in_room,
    input logic in_rd_delay,
    input logic in_unch_ready,
    input logic [1:0] in_sleep_go,
    input logic [1:0] in_wake_go
);

  localparam int BANKS = 2;
  localparam int ROW_W = $clog2(ROWS);
  localparam int CELL_W = 1 + ROW_W;
  localparam int CELLS = BANKS * ROWS;
  localparam int PUSH_DEPTH = 4;
  localparam int WAKE_CYCLES = 4;

  // reset for the first two cycles
  logic [1:0] boot_q = 2'd0;
  always_ff @(posedge clk) begin
    if (boot_q != 2'd2) boot_q <= boot_q + 2'd1;
  end
  wire rst_n = boot_q == 2'd2;

  // unit outputs
  wire lk_port_rej;
  wire [BANKS-1:0] lk_fl_avail;
  wire [BANKS*ROW_W-1:0] lk_fl_head;
  wire [BANKS-1:0] lk_bank_free_nz;
  wire [BANKS-1:0] lk_bank_live;
  wire lk_deq_ready;
  wire lk_deq_done;
  wire [4:0] lk_deq_qid;
  wire [13:0] lk_deq_len;
  wire lk_rd_valid;
  wire [CELL_W-1:0] lk_rd_cell;
  wire [122:0] lk_rd_side;
  wire [5:0] lk_rd_rl;
  wire [7:0] lk_q_nonempty;
  wire lk_rel0_valid;
  wire [4:0] lk_rel0_qid;
  wire lk_rel0_carve;
  wire lk_rel1_valid;
  wire [4:0] lk_rel1_qid;
  wire [7:0] lk_rel1_cells;
  wire lk_rel1_carve;
  wire lk_unch_valid;
  wire [35:0] lk_unch_data;
  wire [14:0] lk_held_cells;
  wire [14:0] lk_used_cells;
  wire lk_int_parity;
  wire lk_busy;

  // bank sleep, as the buffer drives it
  logic [BANKS-1:0] sleep_q;
  logic [2:0] wake_q[BANKS];
  logic [BANKS-1:0] awake;

  always_comb begin
    for (int b = 0; b < BANKS; b++) awake[b] = !sleep_q[b] && wake_q[b] == 3'(WAKE_CYCLES);
  end

  // write stage: whole frames of one to three cells from the elastic fifo
  logic in_pkt_q;
  logic [1:0] left_q;
  wire [1:0] cells_now = !in_pkt_q ? ((in_pkt_cells == 2'd0) ? 2'd1 : in_pkt_cells) : left_q;
  wire wr_first = !in_pkt_q;
  wire wr_last = cells_now == 2'd1;
  wire [BANKS-1:0] usable = lk_fl_avail & awake;
  wire wr_valid = rst_n && in_wr_try && (lk_port_rej || usable != '0 || lk_bank_free_nz == '0);
  wire wr_write = wr_valid && !lk_port_rej && usable != '0;
  wire wr_nofree = wr_valid && !lk_port_rej && usable == '0;
  wire [CELL_W-1:0] wr_cell = {in_wr_bank, lk_fl_head[in_wr_bank*ROW_W+:ROW_W]};

  // read performer: a taken read is performed in a later cycle
  logic rq_valid_q;
  logic [CELL_W-1:0] rq_cell_q;
  logic [5:0] rq_rl_q;
  wire rd_fire = rq_valid_q && !in_rd_delay;
  wire rd_ready = !rq_valid_q || rd_fire;

  // decisions and verdicts in packet order, at most one packet ahead of the write stage
  logic [3:0] started_q;
  logic [3:0] dec_q;
  logic [3:0] vd_q;
  wire [3:0] dec_ahead = dec_q - started_q;
  wire [3:0] vd_ahead = vd_q - started_q;
  wire dec_valid = rst_n && in_dec_go && (dec_ahead <= 4'd1 || dec_ahead[3]);
  wire vd_valid = rst_n && in_vd_go && (vd_ahead <= 4'd1 || vd_ahead[3]);
  wire [102:0] dec_data = {
    in_dec_carve, 14'd0, in_dec_qpchg, 5'd0, 2'd0, 1'b0, 1'b0, 24'd0, 8'd0, 4'd0, 24'd0, 1'b0,
    8'({1'b0, in_dec_charge} + 3'd1), 2'd0, in_dec_aprio, 2'd0, in_dec_qprio, in_dec_admit, 2'd0
  };
  wire [5:0] vd_data = {2'd0, !in_vd_good, in_vd_good, 2'd0};

  // scheduler
  wire deq_valid = rst_n && in_deq_go && lk_deq_ready && lk_q_nonempty[in_deq_queue];

  kp_link #(
      .NUM_PORTS(1),
      .BANKS(BANKS),
      .ROWS(ROWS),
      .PEND_DEPTH(4),
      .DEC_DEPTH(4),
      .LOG_DEPTH(16)
  ) dut (
      .clk(clk),
      .scan_en(1'b0),
      .rst_n(rst_n),
      .bf_wr_valid(wr_valid),
      .bf_wr_write(wr_write),
      .bf_wr_cell(wr_cell),
      .bf_wr_port(2'd0),
      .bf_wr_first(wr_first),
      .bf_wr_last(wr_last),
      .bf_wr_bytes(7'd64),
      .bf_wr_err(3'd0),
      .bf_wr_nofree(wr_nofree),
      .lk_port_rej(lk_port_rej),
      .lk_fl_avail(lk_fl_avail),
      .lk_fl_head(lk_fl_head),
      .lk_bank_free_nz(lk_bank_free_nz),
      .lk_bank_live(lk_bank_live),
      .bf_bank_sleep(sleep_q),
      .bf_bank_awake(awake),
      .ad_dec_valid(dec_valid),
      .ad_dec_data(dec_data),
      .ic_vd_valid(vd_valid),
      .ic_vd_data(vd_data),
      .sc_deq_valid(deq_valid),
      .sc_deq_qid({4'd0, in_deq_queue}),
      .sc_deq_pick({6'd0, deq_valid && in_deq_queue, deq_valid && !in_deq_queue}),
      .lk_deq_ready(lk_deq_ready),
      .lk_deq_done(lk_deq_done),
      .lk_deq_qid(lk_deq_qid),
      .lk_deq_len(lk_deq_len),
      .sc_rd_room(in_room),
      .lk_rd_valid(lk_rd_valid),
      .lk_rd_cell(lk_rd_cell),
      .lk_rd_side(lk_rd_side),
      .lk_rd_rl(lk_rd_rl),
      .bf_rd_ready(rd_ready),
      .bf_rd_fire(rd_fire),
      .bf_rd_cell(rq_cell_q),
      .bf_rd_rl(rq_rl_q),
      .lk_q_nonempty(lk_q_nonempty),
      .lk_rel0_valid(lk_rel0_valid),
      .lk_rel0_qid(lk_rel0_qid),
      .lk_rel0_carve(lk_rel0_carve),
      .lk_rel1_valid(lk_rel1_valid),
      .lk_rel1_qid(lk_rel1_qid),
      .lk_rel1_cells(lk_rel1_cells),
      .lk_rel1_carve(lk_rel1_carve),
      .lk_unch_valid(lk_unch_valid),
      .lk_unch_data(lk_unch_data),
      .qc_unch_ready(in_unch_ready),
      .lk_held_cells(lk_held_cells),
      .lk_used_cells(lk_used_cells),
      .lk_int_parity(lk_int_parity),
      .lk_busy(lk_busy)
  );

  // environment rules
  always_comb begin
    if (wr_write) assume (usable[in_wr_bank]);
    // the fifos are sized for the real traffic; here the environment keeps within them
    if (dec_valid) assume (!dut.g_port[0].u_port.u_dec.u_fifo.full_q && !dut.g_port[0].u_port.u_rejq.full_q);
    if (vd_valid) assume (!dut.g_port[0].u_port.u_vd.u_fifo.full_q);
    if (wr_valid && wr_last) assume (!dut.g_port[0].u_port.u_pend.u_fifo.full_q);
    if (dut.g_port[0].u_port.und_push) assume (!dut.g_port[0].u_port.u_undecided.full_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_pkt_q <= 1'b0;
      left_q <= 2'd0;
      started_q <= 4'd0;
      dec_q <= 4'd0;
      vd_q <= 4'd0;
      rq_valid_q <= 1'b0;
      rq_cell_q <= '0;
      rq_rl_q <= '0;
      sleep_q <= '0;
      for (int b = 0; b < BANKS; b++) wake_q[b] <= 3'(WAKE_CYCLES);
    end else begin
      if (wr_valid) begin
        in_pkt_q <= !wr_last;
        left_q <= cells_now - 2'd1;
        if (wr_first) started_q <= started_q + 4'd1;
      end
      if (dec_valid) dec_q <= dec_q + 4'd1;
      if (vd_valid) vd_q <= vd_q + 4'd1;
      if (lk_rd_valid && rd_ready) begin
        rq_valid_q <= 1'b1;
        rq_cell_q <= lk_rd_cell;
        rq_rl_q <= lk_rd_rl;
      end else if (rd_fire) begin
        rq_valid_q <= 1'b0;
      end
      for (int b = 1; b < BANKS; b++) begin
        if (!sleep_q[b] && in_sleep_go[b] && !lk_bank_live[b] && !(wr_write && in_wr_bank == b)) begin
          sleep_q[b] <= 1'b1;
        end else if (sleep_q[b] && in_wake_go[b]) begin
          sleep_q[b] <= 1'b0;
          wake_q[b] <= 3'd0;
        end else if (!sleep_q[b] && wake_q[b] != 3'(WAKE_CYCLES)) begin
          wake_q[b] <= wake_q[b] + 3'd1;
        end
      end
    end
  end

  // shadow of the allocated cells and of each bank's free-list ram
  logic [CELLS-1:0] allocated_q;
  logic [ROW_W-1:0] stack_q[BANKS][ROWS];
  wire [BANKS-1:0] free_write = {dut.g_bank[1].u_free.ram_write, dut.g_bank[0].u_free.ram_write};
  wire [ROW_W-2:0] free_addr[BANKS];
  wire [ROW_W-1:0] spill_low[BANKS];
  wire [ROW_W-1:0] spill_high[BANKS];
  assign free_addr[0] = dut.g_bank[0].u_free.ram_addr[ROW_W-2:0];
  assign free_addr[1] = dut.g_bank[1].u_free.ram_addr[ROW_W-2:0];
  assign spill_low[0] = dut.g_bank[0].u_free.spill_low[ROW_W-1:0];
  assign spill_low[1] = dut.g_bank[1].u_free.spill_low[ROW_W-1:0];
  assign spill_high[0] = dut.g_bank[0].u_free.spill_high[ROW_W-1:0];
  assign spill_high[1] = dut.g_bank[1].u_free.spill_high[ROW_W-1:0];

  wire roll_free = dut.rb_free_valid;
  wire [CELL_W-1:0] roll_cell = dut.rb_free_cell;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated_q <= '0;
    end else begin
      if (wr_write) allocated_q[wr_cell] <= 1'b1;
      if (rd_fire) allocated_q[rq_cell_q] <= 1'b0;
      if (roll_free) allocated_q[roll_cell] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (free_write[b]) begin
        stack_q[b][2*free_addr[b]] <= spill_low[b];
        stack_q[b][2*free_addr[b]+1] <= spill_high[b];
      end
    end
  end

  // where each row of a bank sits in its free list
  logic [2:0] head_count[BANKS];
  logic [ROW_W-1:0] head_row[BANKS][4];
  logic [2:0] push_count[BANKS];
  logic [ROW_W-1:0] push_row[BANKS][PUSH_DEPTH];
  logic [2:0] stack_count[BANKS];
  logic [2:0] bump[BANKS];
  logic read_pending[BANKS];
  logic [ROW_W-1:0] read_row[BANKS][2];

  assign head_count[0] = dut.g_bank[0].u_free.head_count_q;
  assign head_count[1] = dut.g_bank[1].u_free.head_count_q;
  assign push_count[0] = dut.g_bank[0].u_free.push_count_q;
  assign push_count[1] = dut.g_bank[1].u_free.push_count_q;
  assign stack_count[0] = 3'(2 * dut.g_bank[0].u_free.pair_count_q);
  assign stack_count[1] = 3'(2 * dut.g_bank[1].u_free.pair_count_q);
  assign bump[0] = dut.g_bank[0].u_free.bump_q;
  assign bump[1] = dut.g_bank[1].u_free.bump_q;
  assign read_pending[0] = dut.g_bank[0].u_free.read_pending_q;
  assign read_pending[1] = dut.g_bank[1].u_free.read_pending_q;
  assign read_row[0][0] = dut.g_bank[0].u_free.read_low_row;
  assign read_row[0][1] = dut.g_bank[0].u_free.read_high_row;
  assign read_row[1][0] = dut.g_bank[1].u_free.read_low_row;
  assign read_row[1][1] = dut.g_bank[1].u_free.read_high_row;
  for (genvar i = 0; i < 4; i++) begin : g_head
    assign head_row[0][i] = dut.g_bank[0].u_free.head_q[i];
    assign head_row[1][i] = dut.g_bank[1].u_free.head_q[i];
  end
  for (genvar i = 0; i < PUSH_DEPTH; i++) begin : g_push
    assign push_row[0][i] = dut.g_bank[0].u_free.push_q[2'(dut.g_bank[0].u_free.push_rd_q + 2'(i))];
    assign push_row[1][i] = dut.g_bank[1].u_free.push_q[2'(dut.g_bank[1].u_free.push_rd_q + 2'(i))];
  end

  logic [3:0] copies[CELLS];
  logic [3:0] used_count;

  always_comb begin
    used_count = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        copies[b*ROWS+r] = 4'(allocated_q[b*ROWS+r]) + 4'(r >= bump[b]);
        for (int i = 0; i < 4; i++) begin
          copies[b*ROWS+r] += 4'(i < head_count[b] && head_row[b][i] == r);
        end
        for (int i = 0; i < PUSH_DEPTH; i++) begin
          copies[b*ROWS+r] += 4'(i < push_count[b] && push_row[b][i] == r);
        end
        for (int i = 0; i < ROWS; i++) begin
          copies[b*ROWS+r] += 4'(i < stack_count[b] && stack_q[b][i] == r);
        end
        copies[b*ROWS+r] += 4'(read_pending[b] && read_row[b][0] == r);
        copies[b*ROWS+r] += 4'(read_pending[b] && read_row[b][1] == r);
        used_count += 4'(allocated_q[b*ROWS+r]);
      end
    end
  end

  // every cell is allocated or free, exactly once; frees and reads only touch allocated cells
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CELLS; c++) assert (copies[c] == 4'd1);
      assert (lk_used_cells == 15'(used_count));
      if (rd_fire) assert (allocated_q[rq_cell_q]);
      if (roll_free) assert (allocated_q[roll_cell]);
      if (rd_fire && roll_free) assert (rq_cell_q != roll_cell);
      if (lk_rd_valid) assert (allocated_q[lk_rd_cell]);
    end
  end

  // reachability of the cases the proof is meant to cover
  logic [CELLS-1:0] reused_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reused_q <= '0;
    end else begin
      if (rd_fire) reused_q[rq_cell_q] <= 1'b1;
      if (roll_free) reused_q[roll_cell] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (rd_fire);
      cover (roll_free);
      cover (rd_fire && roll_free);
      cover (wr_write && reused_q[wr_cell]);
      cover (wr_nofree);
      cover (sleep_q[1] && reused_q[ROWS]);
      cover (dut.u_queue.cm_valid && dut.u_queue.cm_tail_leaves);
    end
  end

endmodule
