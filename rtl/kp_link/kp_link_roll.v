module kp_link_roll (
    clk,
    rst_n,
    scan_en,
    rb_log_valid,
    rb_log_port,
    rb_log_cell,
    rb_job_valid,
    rb_job_port,
    rb_job_back,
    rb_job_cells,
    rb_free_valid,
    rb_free_cell,
    rb_parity_err,
    rb_busy
);

  parameter NUM_PORTS = 1;
  parameter BANKS = 8;
  parameter ROWS = 2048;
  parameter LOG_DEPTH = 1024;
  parameter JOB_DEPTH = NUM_PORTS * LOG_DEPTH;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam ROW_W = $clog2(ROWS);
  localparam CELL_W = BANK_W + ROW_W;
  localparam CC_W = KP_PKT_CELLS_W;
  localparam LANES = 4;
  localparam LANE_W = 16;
  localparam WORD_W = LANES * LANE_W;
  localparam LOG_W = $clog2(LOG_DEPTH);
  localparam LP_W = LOG_W + 1;
  localparam PSEL_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam LOG_WORDS = NUM_PORTS * LOG_DEPTH / LANES;
  localparam LA_W = $clog2(LOG_WORDS);
  localparam JOB_W = $clog2(JOB_DEPTH);
  localparam JP_W = JOB_W + 1;
  localparam JOB_WORDS = JOB_DEPTH / LANES;
  localparam JOB_BITS = 1 + KP_PORT_W + CC_W;
  localparam [CC_W-1:0] ONE_CELL = 1;

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire rb_log_valid;
  input wire [KP_PORT_W-1:0] rb_log_port;
  input wire [CELL_W-1:0] rb_log_cell;
  input wire rb_job_valid;
  input wire [KP_PORT_W-1:0] rb_job_port;
  input wire rb_job_back;
  input wire [CC_W-1:0] rb_job_cells;
  output wire rb_free_valid;
  output wire [CELL_W-1:0] rb_free_cell;
  output wire rb_parity_err;
  output wire rb_busy;

  integer i;

  // cell log: every written cell of a port, in the order written
  reg lw_valid_q;
  reg [KP_PORT_W-1:0] lw_port_q;
  reg [CELL_W-1:0] lw_cell_q;
  reg [NUM_PORTS*LP_W-1:0] wp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lw_valid_q <= 1'b0;
    end else begin
      lw_valid_q <= rb_log_valid;
    end
  end

  always @(posedge clk) begin
    if (rb_log_valid) begin
      lw_port_q <= rb_log_port;
      lw_cell_q <= rb_log_cell;
    end
  end

  reg [LP_W-1:0] lw_ptr;
  always @(*) begin
    lw_ptr = {LP_W{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (lw_port_q == i[KP_PORT_W-1:0]) begin
        lw_ptr = wp_q[i*LP_W+:LP_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_q <= {(NUM_PORTS * LP_W) {1'b0}};
    end else begin
      for (i = 0; i < NUM_PORTS; i = i + 1) begin
        if (lw_valid_q && (lw_port_q == i[KP_PORT_W-1:0])) begin
          wp_q[i*LP_W+:LP_W] <= lw_ptr + 1'b1;
        end
      end
    end
  end

  // job queue: one entry for each resolved packet that wrote cells, in resolution order
  reg jin_valid_q;
  reg [JOB_BITS-1:0] jin_data_q;
  reg [JP_W-1:0] jw_q;
  reg [JP_W-1:0] jr_q;
  reg fetch_q;
  reg [1:0] fetch_lane_q;
  reg [JOB_BITS:0] head_q[0:1];
  reg [1:0] head_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jin_valid_q <= 1'b0;
    end else begin
      jin_valid_q <= rb_job_valid;
    end
  end

  always @(posedge clk) begin
    if (rb_job_valid) begin
      jin_data_q <= {rb_job_back, rb_job_port, rb_job_cells};
    end
  end

  // rollback engine
  reg act_q;
  // a single port never reads the port of its job
  // verilator lint_off UNUSEDSIGNAL
  reg [KP_PORT_W-1:0] act_port_q;
  // verilator lint_on UNUSEDSIGNAL
  reg [CC_W-1:0] act_left_q;
  reg [LP_W-1:0] rd_ptr_q;
  reg [NUM_PORTS*LP_W-1:0] fp_q;
  reg rd_valid_q;
  reg [1:0] rd_lane_q;

  wire head_valid = head_count_q != 2'd0;
  wire [JOB_BITS:0] head_job = head_q[0];
  wire [CC_W-1:0] head_cells = head_job[CC_W-1:0];
  wire [KP_PORT_W-1:0] head_port = head_job[CC_W+:KP_PORT_W];
  wire head_back = head_job[CC_W+KP_PORT_W];
  wire act_last = act_q && (act_left_q == ONE_CELL);
  wire pop = head_valid && (!act_q || act_last);

  // fetch into the two head registers, one read in flight at most
  wire [1:0] head_after_pop = head_count_q - {1'b0, pop};
  wire queued = jw_q != jr_q;
  wire fetch = queued && ((head_after_pop + {1'b0, fetch_q}) < 2'd2);
  wire [WORD_W-1:0] job_word;
  wire [JOB_BITS:0] job_entry = job_word[fetch_lane_q*LANE_W+:JOB_BITS+1];

  kp_ram_lanes #(
      .DEPTH(JOB_WORDS),
      .LANES(LANES),
      .LANE_W(LANE_W)
  ) u_job_ram (
      .clk(clk),
      .scan_en(scan_en),
      .wr_en(jin_valid_q),
      .wr_addr(jw_q[JOB_W-1:2]),
      .wr_lanes(4'b0001 << jw_q[1:0]),
      .wr_data({LANES{{(LANE_W - JOB_BITS - 1) {1'b0}}, ^jin_data_q, jin_data_q}}),
      .rd_en(fetch),
      .rd_addr(jr_q[JOB_W-1:2]),
      .rd_data(job_word)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jw_q <= {JP_W{1'b0}};
      jr_q <= {JP_W{1'b0}};
      fetch_q <= 1'b0;
      head_count_q <= 2'd0;
    end else begin
      jw_q <= jw_q + {{(JP_W - 1) {1'b0}}, jin_valid_q};
      jr_q <= jr_q + {{(JP_W - 1) {1'b0}}, fetch};
      fetch_q <= fetch;
      head_count_q <= head_after_pop + {1'b0, fetch_q};
    end
  end

  always @(posedge clk) begin
    if (fetch) begin
      fetch_lane_q <= jr_q[1:0];
    end
    if (pop) begin
      head_q[0] <= head_q[1];
    end
    if (fetch_q) begin
      head_q[head_after_pop[0]] <= job_entry;
    end
  end

  // A rolled-back packet frees its cells one a cycle from the log, and a
  // committed one only moves its port's free pointer. The next job is taken in
  // the cycle of the last read, so one-cell packets free a cell every cycle.
  reg [LP_W-1:0] head_fp;
  always @(*) begin
    head_fp = {LP_W{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (head_port == i[KP_PORT_W-1:0]) begin
        head_fp = fp_q[i*LP_W+:LP_W];
      end
    end
  end

  wire [LP_W-1:0] head_fp_next;
  generate
    if (LP_W > CC_W) begin : g_wide_log
      assign head_fp_next = head_fp + {{(LP_W - CC_W) {1'b0}}, head_cells};
    end else begin : g_narrow_log
      assign head_fp_next = head_fp + head_cells[LP_W-1:0];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q <= 1'b0;
      act_left_q <= {CC_W{1'b0}};
      rd_valid_q <= 1'b0;
      fp_q <= {(NUM_PORTS * LP_W) {1'b0}};
    end else begin
      rd_valid_q <= act_q;
      if (pop && head_back) begin
        act_q <= 1'b1;
        act_left_q <= head_cells;
      end else if (act_q) begin
        act_q <= !act_last;
        act_left_q <= act_left_q - 1'b1;
      end
      for (i = 0; i < NUM_PORTS; i = i + 1) begin
        if (pop && (head_port == i[KP_PORT_W-1:0])) begin
          fp_q[i*LP_W+:LP_W] <= head_fp_next;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (pop && head_back) begin
      act_port_q <= head_port;
      rd_ptr_q <= head_fp;
    end else if (act_q) begin
      rd_ptr_q <= rd_ptr_q + 1'b1;
    end
    if (act_q) begin
      rd_lane_q <= rd_ptr_q[1:0];
    end
  end

  // log ram, one word of four cells per address
  wire [LA_W-1:0] log_wr_addr;
  wire [LA_W-1:0] log_rd_addr;
  generate
    if (NUM_PORTS > 1) begin : g_ports
      assign log_wr_addr = {lw_port_q[PSEL_W-1:0], lw_ptr[LOG_W-1:2]};
      assign log_rd_addr = {act_port_q[PSEL_W-1:0], rd_ptr_q[LOG_W-1:2]};
    end else begin : g_one_port
      assign log_wr_addr = lw_ptr[LOG_W-1:2];
      assign log_rd_addr = rd_ptr_q[LOG_W-1:2];
    end
  endgenerate

  wire [WORD_W-1:0] log_word;
  wire [CELL_W:0] log_lane = log_word[rd_lane_q*LANE_W+:CELL_W+1];

  kp_ram_lanes #(
      .DEPTH(LOG_WORDS),
      .LANES(LANES),
      .LANE_W(LANE_W)
  ) u_log_ram (
      .clk(clk),
      .scan_en(scan_en),
      .wr_en(lw_valid_q),
      .wr_addr(log_wr_addr),
      .wr_lanes(4'b0001 << lw_ptr[1:0]),
      .wr_data({LANES{{(LANE_W - CELL_W - 1) {1'b0}}, ^lw_cell_q, lw_cell_q}}),
      .rd_en(act_q),
      .rd_addr(log_rd_addr),
      .rd_data(log_word)
  );

  // parity of the log and job words read
  reg parity_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
    end else begin
      parity_q <= (rd_valid_q && ^log_lane[CELL_W:0]) || (fetch_q && ^job_entry);
    end
  end

  assign rb_free_valid = rd_valid_q;
  assign rb_free_cell = log_lane[CELL_W-1:0];
  assign rb_parity_err = parity_q;
  assign rb_busy = lw_valid_q || jin_valid_q || queued || fetch_q || head_valid || act_q || rd_valid_q;

endmodule
