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
    fl_push1_room,
    fl_live,
    fl_free_nz,
    fl_parity_err,
    fl_busy
);

  parameter ROWS = 2048;
  parameter PUSH_DEPTH = 4;

  localparam ROW_W = $clog2(ROWS);
  localparam CNT_W = ROW_W + 1;
  localparam HEAD_DEPTH = 2;
  localparam HC_W = 2;
  localparam PC_W = $clog2(PUSH_DEPTH + 1);
  localparam PI_W = $clog2(PUSH_DEPTH);
  localparam RAM_W = ROW_W + 1;
  localparam [31:0] ROWS_32 = ROWS;
  localparam [31:0] PUSH_ROOM_32 = PUSH_DEPTH - 2;
  localparam [CNT_W-1:0] ROWS_CNT = ROWS_32[CNT_W-1:0];
  localparam [HC_W-1:0] HEAD_FULL = 2'd2;
  localparam [PC_W-1:0] PUSH_ROOM = PUSH_ROOM_32[PC_W-1:0];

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
  output wire fl_push1_room;
  output wire fl_live;
  output wire fl_free_nz;
  output wire fl_parity_err;
  output wire fl_busy;

  // head cache, push buffer, ram stack and bump pointer
  reg [ROW_W-1:0] head_q[0:HEAD_DEPTH-1];
  reg [HC_W-1:0] head_count_q;
  reg [ROW_W-1:0] push_q[0:PUSH_DEPTH-1];
  reg [PC_W-1:0] push_count_q;
  reg [PI_W-1:0] push_rd_q;
  reg [CNT_W-1:0] stack_count_q;
  reg [CNT_W-1:0] bump_q;
  reg read_pending_q;
  reg [CNT_W-1:0] alloc_q;
  reg room_q;
  reg free_nz_q;
  reg parity_err_q;

  wire [RAM_W-1:0] ram_rdata;
  wire ram_awake;
  wire access_ok = fl_bank_awake && ram_awake;

  // head cache refill
  wire [HC_W-1:0] head_after_pop = head_count_q - {{(HC_W - 1) {1'b0}}, fl_pop};
  wire head_room = head_after_pop != HEAD_FULL;
  wire push_nonempty = push_count_q != {PC_W{1'b0}};
  wire bump_left = bump_q != ROWS_CNT;
  wire take_read = read_pending_q;
  wire take_push = !take_read && push_nonempty && head_room;
  wire take_bump = !take_read && !push_nonempty && bump_left && head_room;
  wire insert = take_read || take_push || take_bump;
  wire [HC_W-1:0] head_next_count = head_after_pop + {{(HC_W - 1) {1'b0}}, insert};

  reg [ROW_W-1:0] insert_row;
  always @(*) begin
    if (take_read) begin
      insert_row = ram_rdata[ROW_W-1:0];
    end else if (take_push) begin
      insert_row = push_q[push_rd_q];
    end else begin
      insert_row = bump_q[ROW_W-1:0];
    end
  end

  // ram port: spill the push buffer, else refill from the stack
  wire spill_index = take_push;
  wire [PC_W-1:0] spill_need = take_push ? 2 : 1;
  wire ram_write = access_ok && (push_count_q >= spill_need);
  wire ram_read = access_ok && !push_nonempty && !bump_left && !ram_write
                  && (stack_count_q != {CNT_W{1'b0}}) && (head_next_count != HEAD_FULL);
  wire [PI_W-1:0] push_rd_next = push_rd_q + 1'b1;
  wire [ROW_W-1:0] spill_row_now = push_q[push_rd_q];
  wire [ROW_W-1:0] spill_row_after = push_q[push_rd_next];
  wire [ROW_W-1:0] spill_row = spill_index ? spill_row_after : spill_row_now;

  // The parity of both candidate rows is formed from the registers, and the
  // late spill index only picks one, so no parity tree follows the pop.
  wire spill_parity = (spill_index && (^spill_row_after)) || (!spill_index && (^spill_row_now));
  wire [ROW_W-1:0] ram_addr = ram_write ? stack_count_q[ROW_W-1:0] : stack_count_q[ROW_W-1:0] - 1'b1;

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
      .ram_wdata({spill_parity, spill_row}),
      .ram_rdata(ram_rdata),
      .ram_sleep(fl_sleep),
      .ram_awake(ram_awake)
  );

  // push buffer next state
  wire [1:0] push_drain = {1'b0, take_push} + {1'b0, ram_write};
  wire [1:0] push_in = {1'b0, fl_push0_valid} + {1'b0, fl_push1_valid};
  // The pushes follow the rollback free and the drains follow the pop, so the
  // count and its room are formed for each net change from the register alone
  // and the strobes only pick one.
  wire push_net_up2 = (push_in == 2'd2) && (push_drain == 2'd0);
  wire push_net_up1 = (push_in == 2'd2) ? (push_drain == 2'd1) : (push_in == 2'd1) && (push_drain == 2'd0);
  wire push_net_down1 = (push_in == 2'd0) ? (push_drain == 2'd1) : (push_in == 2'd1) && (push_drain == 2'd2);
  wire push_net_down2 = (push_in == 2'd0) && (push_drain == 2'd2);
  wire push_net_same = !push_net_up2 && !push_net_up1 && !push_net_down1 && !push_net_down2;
  wire [PC_W-1:0] push_count_up2 = push_count_q + 2'd2;
  wire [PC_W-1:0] push_count_up1 = push_count_q + 1'b1;
  wire [PC_W-1:0] push_count_down1 = push_count_q - 1'b1;
  wire [PC_W-1:0] push_count_down2 = push_count_q - 2'd2;
  wire [PC_W-1:0] push_next_count = ({PC_W{push_net_up2}} & push_count_up2)
                                  | ({PC_W{push_net_up1}} & push_count_up1)
                                  | ({PC_W{push_net_same}} & push_count_q)
                                  | ({PC_W{push_net_down1}} & push_count_down1)
                                  | ({PC_W{push_net_down2}} & push_count_down2);
  wire push_next_room = (push_net_up2 && (push_count_up2 <= PUSH_ROOM))
                     || (push_net_up1 && (push_count_up1 <= PUSH_ROOM))
                     || (push_net_same && (push_count_q <= PUSH_ROOM))
                     || (push_net_down1 && (push_count_down1 <= PUSH_ROOM))
                     || (push_net_down2 && (push_count_down2 <= PUSH_ROOM));

  // The push buffer is a ring read from push_rd_q. A drain only moves the
  // read pointer, so the write slots come from registers alone and the late
  // drain stays off the entries.
  wire [PI_W-1:0] push_slot0 = push_rd_q + push_count_q[PI_W-1:0];
  wire [PI_W-1:0] push_slot1 = push_slot0 + {{(PI_W - 1) {1'b0}}, fl_push0_valid};

  always @(posedge clk) begin
    if (fl_push0_valid) begin
      push_q[push_slot0] <= fl_push0_row;
    end
    if (fl_push1_valid) begin
      push_q[push_slot1] <= fl_push1_row;
    end
  end

  // head cache next state
  always @(posedge clk) begin
    if (fl_pop) begin
      head_q[0] <= head_q[1];
    end
    if (insert) begin
      head_q[head_after_pop[0]] <= insert_row;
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

  wire [CNT_W-1:0] stack_next = ({CNT_W{ram_write}} & (stack_count_q + 1'b1))
                              | ({CNT_W{ram_read}} & (stack_count_q - 1'b1))
                              | ({CNT_W{!ram_write && !ram_read}} & stack_count_q);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_count_q <= {HC_W{1'b0}};
      push_count_q <= {PC_W{1'b0}};
      push_rd_q <= {PI_W{1'b0}};
      stack_count_q <= {CNT_W{1'b0}};
      bump_q <= {CNT_W{1'b0}};
      read_pending_q <= 1'b0;
      alloc_q <= {CNT_W{1'b0}};
      room_q <= 1'b1;
      free_nz_q <= 1'b1;
      parity_err_q <= 1'b0;
    end else if (fl_sleep) begin
      head_count_q <= {HC_W{1'b0}};
      push_count_q <= {PC_W{1'b0}};
      push_rd_q <= {PI_W{1'b0}};
      stack_count_q <= {CNT_W{1'b0}};
      bump_q <= {CNT_W{1'b0}};
      read_pending_q <= 1'b0;
      room_q <= 1'b1;
      parity_err_q <= 1'b0;
    end else begin
      head_count_q <= head_next_count;
      push_count_q <= push_next_count;
      push_rd_q <= push_rd_q + push_drain[PI_W-1:0];
      stack_count_q <= stack_next;
      if (take_bump) begin
        bump_q <= bump_q + 1'b1;
      end
      read_pending_q <= ram_read;
      alloc_q <= alloc_next;
      free_nz_q <= free_nz_next;
      room_q <= push_next_room;
      parity_err_q <= read_pending_q && ^ram_rdata;
    end
  end

  // The head cache holds a row in the next cycle if it keeps one after the pop
  // or takes one in. Both cases are formed from the registers, so the late pop
  // only picks one.
  wire refill = take_read || push_nonempty || bump_left;
  wire avail_popped = (head_count_q == HEAD_FULL) || refill;
  wire avail_kept = (head_count_q != {HC_W{1'b0}}) || refill;
  assign fl_avail_next = !fl_sleep && (fl_pop ? avail_popped : avail_kept);

  assign fl_head = head_q[0];
  assign fl_push1_room = room_q;
  assign fl_live = alloc_q != {CNT_W{1'b0}};
  assign fl_free_nz = free_nz_q;
  assign fl_parity_err = parity_err_q;
  assign fl_busy = push_nonempty || read_pending_q;

endmodule
