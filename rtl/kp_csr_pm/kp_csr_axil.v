module kp_csr_axil (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    stopped,
    wr_valid,
    wr_addr,
    wr_data,
    wr_strb,
    wr_err,
    rd_start,
    rd_addr,
    rd_done,
    rd_data,
    rd_err,
    axil_open
);

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam STRB_W = KP_AXIL_DATA_W / 8;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  input wire clk;
  input wire rst_n;
  input wire [KP_AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [KP_AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [STRB_W-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [KP_AXIL_ADDR_W-1:0] s_axil_araddr;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [KP_AXIL_DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  input wire stopped;
  output wire wr_valid;
  output wire [KP_AXIL_ADDR_W-1:0] wr_addr;
  output wire [KP_AXIL_DATA_W-1:0] wr_data;
  output wire [STRB_W-1:0] wr_strb;
  input wire wr_err;
  output wire rd_start;
  output wire [KP_AXIL_ADDR_W-1:0] rd_addr;
  input wire rd_done;
  input wire [KP_AXIL_DATA_W-1:0] rd_data;
  input wire rd_err;
  output wire axil_open;

  // write address and data, one write at a time
  reg aw_full_q;
  reg w_full_q;
  reg b_valid_q;
  reg b_err_q;
  reg [KP_AXIL_ADDR_W-1:0] aw_addr_q;
  reg [KP_AXIL_DATA_W-1:0] w_data_q;
  reg [STRB_W-1:0] w_strb_q;

  wire aw_ready = !stopped && !aw_full_q && !b_valid_q;
  wire w_ready = !stopped && !w_full_q && !b_valid_q;
  wire aw_take = s_axil_awvalid && aw_ready;
  wire w_take = s_axil_wvalid && w_ready;
  wire wr_fire = aw_full_q && w_full_q && !b_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_err_q   <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full_q <= 1'b1;
      end else if (wr_fire) begin
        aw_full_q <= 1'b0;
      end
      if (w_take) begin
        w_full_q <= 1'b1;
      end else if (wr_fire) begin
        w_full_q <= 1'b0;
      end
      if (wr_fire) begin
        b_valid_q <= 1'b1;
        b_err_q   <= wr_err;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      aw_addr_q <= s_axil_awaddr;
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  // read address, one read at a time
  reg ar_full_q;
  reg rd_start_q;
  reg r_valid_q;
  reg r_err_q;
  reg [KP_AXIL_ADDR_W-1:0] ar_addr_q;
  reg [KP_AXIL_DATA_W-1:0] r_data_q;

  wire ar_ready = !stopped && !ar_full_q && !r_valid_q;
  wire ar_take = s_axil_arvalid && ar_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_full_q <= 1'b0;
      rd_start_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_err_q <= 1'b0;
    end else begin
      rd_start_q <= ar_take;
      if (ar_take) begin
        ar_full_q <= 1'b1;
      end else if (rd_done) begin
        ar_full_q <= 1'b0;
      end
      if (rd_done) begin
        r_valid_q <= 1'b1;
        r_err_q   <= rd_err;
      end else if (s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_take) begin
      ar_addr_q <= s_axil_araddr;
    end
    if (rd_done) begin
      r_data_q <= rd_err ? {KP_AXIL_DATA_W{1'b0}} : rd_data;
    end
  end

  assign s_axil_awready = aw_ready;
  assign s_axil_wready = w_ready;
  assign s_axil_bresp = b_err_q ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_bvalid = b_valid_q;
  assign s_axil_arready = ar_ready;
  assign s_axil_rdata = r_data_q;
  assign s_axil_rresp = r_err_q ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_rvalid = r_valid_q;
  assign wr_valid = wr_fire;
  assign wr_addr = aw_addr_q;
  assign wr_data = w_data_q;
  assign wr_strb = w_strb_q;
  assign rd_start = rd_start_q;
  assign rd_addr = ar_addr_q;
  assign axil_open = aw_full_q || w_full_q || b_valid_q || ar_full_q || r_valid_q;

endmodule
