module kp_link_free (
    clk,
    rst_n,
    scan_en,
    fl_sleep,
    fl_bank_awake,
    fl_pop,
    fl_push0_valid,
    fl_push0_row,
    fl_push1_valid,
    fl_push1_row,
    fl_avail_next,
    fl_head,
    fl_live,
    fl_free_nz,
    fl_parity_err,
    fl_busy
);

  parameter ROWS = 2048;
  parameter PUSH_DEPTH = 4;

  localparam ROW_W = $clog2(ROWS);
  localparam CNT_W = ROW_W + 1;
  localparam HEAD_DEPTH = 4;
  localparam HC_W = 3;
  localparam PC_W = $clog2(PUSH_DEPTH + 1);
  localparam PI_W = $clog2(PUSH_DEPTH);
  localparam HALF_W = ROW_W + 1;
  localparam RAM_W = 2 * HALF_W;
  localparam [31:0] ROWS_32 = ROWS;
  localparam [CNT_W-1:0] ROWS_CNT = ROWS_32[CNT_W-1:0];
  localparam [HC_W-1:0] HEAD_FULL = 3'd4;
  localparam [HC_W-1:0] HEAD_PAIR_ROOM = 3'd2;

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire fl_sleep;
  input wire fl_bank_awake;
  input wire fl_pop;
  input wire fl_push0_valid;
  input wire [ROW_W-1:0] fl_push0_row;
  input wire fl_push1_valid;
  input wire [ROW_W-1:0] fl_push1_row;
  output wire fl_avail_next;
  output wire [ROW_W-1:0] fl_head;
  output wire fl_live;
  output wire fl_free_nz;
  output wire fl_parity_err;
  output wire fl_busy;

  // head cache, push buffer, ram stack of pairs and bump pointer
  reg [ROW_W-1:0] head_q[0:HEAD_DEPTH-1];
  reg [HC_W-1:0] head_count_q;
  reg [ROW_W-1:0] push_q[0:PUSH_DEPTH-1];
  reg [PC_W-1:0] push_count_q;
  reg [PI_W-1:0] push_rd_q;
  reg [ROW_W-1:0] pair_count_q;
  reg [CNT_W-1:0] bump_q;
  reg read_pending_q;
  reg [CNT_W-1:0] alloc_q;
  reg free_nz_q;
  reg parity_err_q;

  wire [RAM_W-1:0] ram_rdata;
  wire ram_awake;
  wire access_ok = fl_bank_awake && ram_awake;

  wire [ROW_W-1:0] read_low_row = ram_rdata[ROW_W-1:0];
  wire [ROW_W-1:0] read_high_row = ram_rdata[HALF_W+:ROW_W];

  // head cache fill
  // A read returns a pair and has the cycle to itself. Otherwise the head takes
  // one row, from the push buffer ahead of the bump pointer. Every choice is
  // formed for a cycle with a pop and one without, and the late pop picks.
  wire push_nonempty = push_count_q != {PC_W{1'b0}};
  wire bump_left = bump_q != ROWS_CNT;
  wire head_full = head_count_q == HEAD_FULL;
  wire fill_row = !read_pending_q && (push_nonempty || bump_left);
  wire fill_idle = fill_row && !head_full;
  wire take_push_idle = !read_pending_q && push_nonempty && !head_full;
  wire take_push_pop = !read_pending_q && push_nonempty;
  wire take_push = fl_pop ? take_push_pop : take_push_idle;
  wire take_bump = !read_pending_q && !push_nonempty && bump_left && (fl_pop || !head_full);

  wire [HC_W-1:0] head_up2 = head_count_q + 3'd2;
  wire [HC_W-1:0] head_up1 = head_count_q + 3'd1;
  wire [HC_W-1:0] head_down1 = head_count_q - 3'd1;
  wire [HC_W-1:0] head_count_idle = read_pending_q ? head_up2 : fill_idle ? head_up1 : head_count_q;
  wire [HC_W-1:0] head_count_pop = read_pending_q ? head_up1 : fill_row ? head_count_q : head_down1;
  wire [HC_W-1:0] head_next_count = ({HC_W{fl_pop}} & head_count_pop) | ({HC_W{!fl_pop}} & head_count_idle);

  wire [ROW_W-1:0] push_row0 = push_q[push_rd_q];
  wire [ROW_W-1:0] push_row1 = push_q[push_rd_q+1'b1];
  wire [ROW_W-1:0] push_row2 = push_q[push_rd_q+2'd2];

  reg [ROW_W-1:0] insert_row;
  always @(*) begin
    if (read_pending_q) begin
      insert_row = read_low_row;
    end else if (push_nonempty) begin
      insert_row = push_row0;
    end else begin
      insert_row = bump_q[ROW_W-1:0];
    end
  end

  // head slots written, for a pop and without
  wire insert_idle = read_pending_q || fill_idle;
  wire insert_pop = read_pending_q || fill_row;
  reg [HEAD_DEPTH-1:0] load_low;
  reg [HEAD_DEPTH-1:0] load_high;
  integer i;
  always @(*) begin
    for (i = 0; i < HEAD_DEPTH; i = i + 1) begin
      load_low[i] = fl_pop ? insert_pop && (head_down1 == i[HC_W-1:0])
                           : insert_idle && (head_count_q == i[HC_W-1:0]);
      load_high[i] = read_pending_q && (fl_pop ? head_count_q == i[HC_W-1:0] : head_up1 == i[HC_W-1:0]);
    end
  end

  // ram port: spill a pair, else refill a pair
  // The head takes its row first, and the next two rows of the push buffer are
  // spilled whenever they are there. With two pushes at most, the buffer then
  // holds three rows at most.
  wire spill_idle = access_ok && (take_push_idle ? push_count_q > 3'd2 : push_count_q > 3'd1);
  wire spill_pop = access_ok && (take_push_pop ? push_count_q > 3'd2 : push_count_q > 3'd1);
  wire ram_write = fl_pop ? spill_pop : spill_idle;
  wire refill_ok = access_ok && !push_nonempty && !bump_left && (pair_count_q != {ROW_W{1'b0}});
  wire ram_read = refill_ok && (fl_pop ? head_count_pop <= HEAD_PAIR_ROOM : head_count_idle <= HEAD_PAIR_ROOM);

  // The parity of every row a spill can take is formed from the registers, and
  // the late take only picks one pair, so no parity tree follows the pop.
  wire parity0 = ^push_row0;
  wire parity1 = ^push_row1;
  wire parity2 = ^push_row2;
  wire [HALF_W-1:0] spill_low = take_push ? {parity1, push_row1} : {parity0, push_row0};
  wire [HALF_W-1:0] spill_high = take_push ? {parity2, push_row2} : {parity1, push_row1};
  wire [ROW_W-1:0] pair_down = pair_count_q - 1'b1;
  wire [ROW_W-1:0] ram_addr = ram_write ? pair_count_q : pair_down;

  kp_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(RAM_W),
      .WAKE_CYCLES(4)
  ) u_ram (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .ram_en(ram_write || ram_read),
      .ram_we(ram_write),
      .ram_addr(ram_addr),
      .ram_wdata({spill_high, spill_low}),
      .ram_rdata(ram_rdata),
      .ram_sleep(fl_sleep),
      .ram_awake(ram_awake)
  );

  // push buffer next state
  // The drain is {spill, take}. The count after the drain and each number of
  // pushes is formed from the registers, and the pushes and the pop pick one.
  wire [1:0] drain_idle = {spill_idle, take_push_idle};
  wire [1:0] drain_pop = {spill_pop, take_push_pop};
  wire [PC_W-1:0] push_left_idle = push_count_q - {{(PC_W - 2) {1'b0}}, drain_idle};
  wire [PC_W-1:0] push_left_pop = push_count_q - {{(PC_W - 2) {1'b0}}, drain_pop};
  wire push_two = fl_push0_valid && fl_push1_valid;
  wire push_one = fl_push0_valid != fl_push1_valid;
  wire push_none = !fl_push0_valid && !fl_push1_valid;
  wire [PC_W-1:0] push_count_idle = ({PC_W{push_none}} & push_left_idle)
                                  | ({PC_W{push_one}} & (push_left_idle + 1'b1))
                                  | ({PC_W{push_two}} & (push_left_idle + 2'd2));
  wire [PC_W-1:0] push_count_pop = ({PC_W{push_none}} & push_left_pop)
                                 | ({PC_W{push_one}} & (push_left_pop + 1'b1))
                                 | ({PC_W{push_two}} & (push_left_pop + 2'd2));
  wire [PC_W-1:0] push_next_count = ({PC_W{fl_pop}} & push_count_pop) | ({PC_W{!fl_pop}} & push_count_idle);
  wire [PI_W-1:0] push_rd_idle = push_rd_q + {{(PI_W - 2) {1'b0}}, drain_idle};
  wire [PI_W-1:0] push_rd_pop = push_rd_q + {{(PI_W - 2) {1'b0}}, drain_pop};

  // The push buffer is a ring read from push_rd_q. A drain only moves the
  // read pointer, so the write slots come from registers alone.
  wire [PI_W-1:0] push_slot0 = push_rd_q + push_count_q[PI_W-1:0];
  wire [PI_W-1:0] push_slot0_up = push_slot0 + 1'b1;
  wire [PI_W-1:0] push_slot1 = fl_push0_valid ? push_slot0_up : push_slot0;

  always @(posedge clk) begin
    if (fl_push0_valid) begin
      push_q[push_slot0] <= fl_push0_row;
    end
    if (fl_push1_valid) begin
      push_q[push_slot1] <= fl_push1_row;
    end
  end

  // head cache next state
  wire [ROW_W-1:0] head_above[0:HEAD_DEPTH-1];
  genvar slot;
  generate
    for (slot = 0; slot < HEAD_DEPTH - 1; slot = slot + 1) begin : g_above
      assign head_above[slot] = head_q[slot+1];
    end
  endgenerate
  assign head_above[HEAD_DEPTH-1] = head_q[HEAD_DEPTH-1];

  always @(posedge clk) begin
    for (i = 0; i < HEAD_DEPTH; i = i + 1) begin
      if (load_low[i]) begin
        head_q[i] <= insert_row;
      end else if (load_high[i]) begin
        head_q[i] <= read_high_row;
      end else if (fl_pop) begin
        head_q[i] <= head_above[i];
      end
    end
  end

  // counters; a bank with no allocated cell restarts its list when put to sleep
  // The pop and the pushes arrive late in the cycle, so every count they can
  // lead to is formed from the registers alone and they only pick one, by an
  // AND-OR that synthesis cannot fold back in front of the adders.
  wire [1:0] release_count = {1'b0, fl_push0_valid} + {1'b0, fl_push1_valid};
  wire alloc_up = fl_pop && (release_count == 2'd0);
  wire alloc_down1 = fl_pop ? (release_count == 2'd2) : (release_count == 2'd1);
  wire alloc_down2 = !fl_pop && (release_count == 2'd2);
  wire alloc_same = !alloc_up && !alloc_down1 && !alloc_down2;
  wire [CNT_W-1:0] alloc_next = ({CNT_W{alloc_up}} & (alloc_q + 1'b1))
                              | ({CNT_W{alloc_same}} & alloc_q)
                              | ({CNT_W{alloc_down1}} & (alloc_q - 1'b1))
                              | ({CNT_W{alloc_down2}} & (alloc_q - {{(CNT_W - 2) {1'b0}}, 2'd2}));

  // The free flag starts the write stage's no-free test, so it is registered
  // from the same picks and not compared after the count.
  wire free_nz_next = (alloc_up && (alloc_q != ROWS_CNT - 1'b1)) || (alloc_same && (alloc_q != ROWS_CNT))
                   || alloc_down1 || alloc_down2;

  wire [ROW_W-1:0] pair_next = ({ROW_W{ram_write}} & (pair_count_q + 1'b1))
                             | ({ROW_W{ram_read}} & pair_down)
                             | ({ROW_W{!ram_write && !ram_read}} & pair_count_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_count_q <= {HC_W{1'b0}};
      push_count_q <= {PC_W{1'b0}};
      push_rd_q <= {PI_W{1'b0}};
      pair_count_q <= {ROW_W{1'b0}};
      bump_q <= {CNT_W{1'b0}};
      read_pending_q <= 1'b0;
      alloc_q <= {CNT_W{1'b0}};
      free_nz_q <= 1'b1;
      parity_err_q <= 1'b0;
    end else if (fl_sleep) begin
      head_count_q <= {HC_W{1'b0}};
      push_count_q <= {PC_W{1'b0}};
      push_rd_q <= {PI_W{1'b0}};
      pair_count_q <= {ROW_W{1'b0}};
      bump_q <= {CNT_W{1'b0}};
      read_pending_q <= 1'b0;
      parity_err_q <= 1'b0;
    end else begin
      head_count_q <= head_next_count;
      push_count_q <= push_next_count;
      push_rd_q <= fl_pop ? push_rd_pop : push_rd_idle;
      pair_count_q <= pair_next;
      if (take_bump) begin
        bump_q <= bump_q + 1'b1;
      end
      read_pending_q <= ram_read;
      alloc_q <= alloc_next;
      free_nz_q <= free_nz_next;
      parity_err_q <= read_pending_q && ((^ram_rdata[HALF_W-1:0]) || (^ram_rdata[RAM_W-1:HALF_W]));
    end
  end

  // The head cache holds a row in the next cycle if it keeps one after the pop
  // or takes one in. Both cases are formed from the registers, so the late pop
  // only picks one.
  wire refill = read_pending_q || push_nonempty || bump_left;
  wire avail_popped = (head_count_q > 3'd1) || refill;
  wire avail_kept = (head_count_q != {HC_W{1'b0}}) || refill;
  assign fl_avail_next = !fl_sleep && (fl_pop ? avail_popped : avail_kept);

  // A single row left in the push buffer while the head cache is full waits
  // for a pop or a second push, which are both input activity. It is not
  // counted as busy, so that it does not hold off a clock stop.
  wire push_waiting = (push_count_q > 3'd1) || (push_nonempty && !head_full);

  assign fl_head = head_q[0];
  assign fl_live = alloc_q != {CNT_W{1'b0}};
  assign fl_free_nz = free_nz_q;
  assign fl_parity_err = parity_err_q;
  assign fl_busy = push_waiting || read_pending_q;

endmodule
