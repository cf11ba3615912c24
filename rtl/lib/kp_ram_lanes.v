module kp_ram_lanes #(
    parameter DEPTH  = 256,
    parameter LANES  = 4,
    parameter LANE_W = 16
) (
    input  wire                     clk,
    // scan enable, used only by the clock gate of the macro variant
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                     scan_en,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        LANES-1:0] wr_lanes,
    input  wire [ LANES*LANE_W-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [ LANES*LANE_W-1:0] rd_data
);

  localparam WIDTH = LANES * LANE_W;

`ifndef SYNTHESIS

  // behavioural model of the macros or the flops, read before write
  reg     [WIDTH-1:0] mem       [0:DEPTH-1];
  reg     [WIDTH-1:0] rd_data_q;
  integer             lane;

  always @(posedge clk) begin
    if (wr_en) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (wr_lanes[lane]) begin
          mem[wr_addr][lane*LANE_W+:LANE_W] <= wr_data[lane*LANE_W+:LANE_W];
        end
      end
    end
    if (rd_en) begin
      rd_data_q <= mem[rd_addr];
    end
  end

  assign rd_data = rd_data_q;

`endif

  localparam USE_MACRO = (DEPTH * WIDTH > 4096);

  generate
    if (USE_MACRO) begin : g_macro
      // The clock gate is instantiated in simulation too, so that the gates of
      // the simulated design are those of the netlist. The behavioural model
      // above does not use its clock.
      /* verilator lint_off UNUSEDSIGNAL */
      wire hold_clk;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  read_q;

      // The holding register is clocked only in the cycle after a read.
      // read_q has no reset because the wrapper has no reset input.
      always @(posedge clk) begin
        read_q <= rd_en;
      end

      kp_clock_gate u_hold_gate (
          .clk(clk),
          .gate_en(read_q),
          .test_en(scan_en),
          .gate_clk(hold_clk)
      );

`ifdef SYNTHESIS

      localparam ADDR_WIDTH = $clog2(DEPTH);
      localparam TILE_DEPTH = 64;
      localparam TILE_WIDTH = 64;
      localparam TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam ROW_WIDTH = COLUMNS * TILE_WIDTH;
      localparam ROW_SELECT_WIDTH =
          (ADDR_WIDTH > TILE_ADDR_WIDTH) ? ADDR_WIDTH - TILE_ADDR_WIDTH : 1;

      wire    [ TILE_ADDR_WIDTH-1:0] tile_wr_addr;
      wire    [ TILE_ADDR_WIDTH-1:0] tile_rd_addr;
      wire    [ROW_SELECT_WIDTH-1:0] wr_row;
      wire    [ROW_SELECT_WIDTH-1:0] rd_row;
      wire    [           WIDTH-1:0] lane_mask;
      wire    [       ROW_WIDTH-1:0] tile_wr_mask;
      wire    [       ROW_WIDTH-1:0] tile_wr_data;
      wire    [  ROWS*ROW_WIDTH-1:0] tile_rd_data;
      // the padding columns of the last tile are never read
      /* verilator lint_off UNUSEDSIGNAL */
      reg     [       ROW_WIDTH-1:0] row_rd_data;
      /* verilator lint_on UNUSEDSIGNAL */
      reg     [ROW_SELECT_WIDTH-1:0] rd_row_q;
      integer                        row_index;
      wire    [           WIDTH-1:0] macro_rd_data;

      // address split
      if (ADDR_WIDTH > TILE_ADDR_WIDTH) begin : g_rows
        assign tile_wr_addr = wr_addr[TILE_ADDR_WIDTH-1:0];
        assign tile_rd_addr = rd_addr[TILE_ADDR_WIDTH-1:0];
        assign wr_row = wr_addr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
        assign rd_row = rd_addr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
      end else begin : g_single_row
        assign tile_wr_addr = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, wr_addr};
        assign tile_rd_addr = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, rd_addr};
        assign wr_row = 1'b0;
        assign rd_row = 1'b0;
      end

      // lane write mask, padding columns masked off
      genvar mask_lane;
      for (mask_lane = 0; mask_lane < LANES; mask_lane = mask_lane + 1) begin : g_lane_mask
        assign lane_mask[mask_lane*LANE_W+:LANE_W] = {LANE_W{wr_lanes[mask_lane]}};
      end

      assign tile_wr_mask = {{(ROW_WIDTH - WIDTH) {1'b0}}, lane_mask};
      assign tile_wr_data = {{(ROW_WIDTH - WIDTH) {1'b0}}, wr_data};

      // macro tiles
      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_wr_en = wr_en && (wr_row == row);
        wire row_rd_en = rd_en && (rd_row == row);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (tile_wr_addr),
              .wdata_in (tile_wr_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (tile_wr_mask[column*TILE_WIDTH+:TILE_WIDTH]),
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (tile_rd_addr),
              .rdata_out(tile_rd_data[row*ROW_WIDTH+column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      // row select
      // no reset, because rd_data is undefined until the first read and the
      // wrapper has no reset input
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      always @(*) begin
        row_rd_data = {ROW_WIDTH{1'b0}};
        for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
          if (rd_row_q == row_index[ROW_SELECT_WIDTH-1:0]) begin
            row_rd_data = tile_rd_data[row_index*ROW_WIDTH+:ROW_WIDTH];
          end
        end
      end

      assign macro_rd_data = row_rd_data[WIDTH-1:0];

      // output hold
      reg [WIDTH-1:0] hold_q;

      always @(posedge hold_clk) begin
        hold_q <= macro_rd_data;
      end

      assign rd_data = read_q ? macro_rd_data : hold_q;

`endif

    end else begin : g_flop

`ifdef SYNTHESIS

      reg     [WIDTH-1:0] mem       [0:DEPTH-1];
      reg     [WIDTH-1:0] rd_data_q;
      integer             lane;

      always @(posedge clk) begin
        if (wr_en) begin
          for (lane = 0; lane < LANES; lane = lane + 1) begin
            if (wr_lanes[lane]) begin
              mem[wr_addr][lane*LANE_W+:LANE_W] <= wr_data[lane*LANE_W+:LANE_W];
            end
          end
        end
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_q;

`endif

    end
  endgenerate

endmodule
