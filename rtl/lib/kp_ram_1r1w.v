module kp_ram_1r1w #(
    parameter DEPTH = 128,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

`ifndef SYNTHESIS

  // behavioural model, read before write
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_q;

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      rd_data_q <= mem[rd_addr];
    end
  end

  assign rd_data = rd_data_q;

`else

  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam USE_MACRO = (DEPTH * WIDTH > 4096);

  generate
    if (USE_MACRO) begin : g_macro
      localparam TILE_DEPTH = 128;
      localparam TILE_WIDTH = 64;
      localparam TILE_ADDR_WIDTH = 7;
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam ROW_WIDTH = COLUMNS * TILE_WIDTH;
      localparam ROW_SELECT_WIDTH =
          (ADDR_WIDTH > TILE_ADDR_WIDTH) ? ADDR_WIDTH - TILE_ADDR_WIDTH : 1;

      wire    [ TILE_ADDR_WIDTH-1:0] tile_wr_addr;
      wire    [ TILE_ADDR_WIDTH-1:0] tile_rd_addr;
      wire    [ROW_SELECT_WIDTH-1:0] wr_row;
      wire    [ROW_SELECT_WIDTH-1:0] rd_row;
      wire    [       ROW_WIDTH-1:0] tile_wr_data;
      wire    [  ROWS*ROW_WIDTH-1:0] tile_rd_data;
      // the padding columns of the last tile are never read
      /* verilator lint_off UNUSEDSIGNAL */
      reg     [       ROW_WIDTH-1:0] row_rd_data;
      /* verilator lint_on UNUSEDSIGNAL */
      reg     [ROW_SELECT_WIDTH-1:0] rd_row_q;
      reg                            read_q;
      reg     [           WIDTH-1:0] hold_q;
      integer                        row_index;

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

      assign tile_wr_data = {{(ROW_WIDTH - WIDTH) {1'b0}}, wr_data};

      // macro tiles
      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_wr_en = wr_en && (wr_row == row);
        wire row_rd_en = rd_en && (rd_row == row);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (tile_wr_addr),
              .wdata_in (tile_wr_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (tile_rd_addr),
              .rdata_out(tile_rd_data[row*ROW_WIDTH+column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      // output select
      // these registers take no reset because rd_data is undefined until
      // the first read, and the wrapper has no reset input
      always @(posedge clk) begin
        read_q <= rd_en;
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
        if (read_q) begin
          hold_q <= row_rd_data[WIDTH-1:0];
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

      assign rd_data = read_q ? row_rd_data[WIDTH-1:0] : hold_q;
    end else begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_q;
    end
  endgenerate

`endif

endmodule
