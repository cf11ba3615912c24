module kp_icrc_csum (
    clk,
    rst_n,
    port_clk_en,
    sum_valid,
    sum_port,
    sum_first,
    sum_words,
    sum_ok
);

  parameter NUM_PORTS = 1;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam SEL_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam WORDS = KP_CELL_W / 16;
  localparam SUM4_W = 18;
  localparam SUM16_W = 20;
  localparam SUM32_W = 21;
  localparam ACC_W = 22;
  localparam GROUPS = WORDS / 4;

  input wire clk;
  input wire rst_n;
  input wire [NUM_PORTS-1:0] port_clk_en;
  input wire sum_valid;
  input wire [SEL_W-1:0] sum_port;
  input wire sum_first;
  input wire [KP_CELL_W-1:0] sum_words;
  output reg sum_ok;

  integer group;

  // stage 2: sums of four words
  reg [GROUPS*SUM4_W-1:0] sum4;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      sum4[group*SUM4_W+:SUM4_W] = {2'b00, sum_words[(4*group+0)*16+:16]}
                                 + {2'b00, sum_words[(4*group+1)*16+:16]}
                                 + {2'b00, sum_words[(4*group+2)*16+:16]}
                                 + {2'b00, sum_words[(4*group+3)*16+:16]};
    end
  end

  reg ic_valid_s2;
  reg [SEL_W-1:0] ic_port_s2;
  reg ic_first_s2;
  reg [GROUPS*SUM4_W-1:0] ic_sum4_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_valid_s2 <= 1'b0;
      ic_port_s2  <= {SEL_W{1'b0}};
      ic_first_s2 <= 1'b0;
      ic_sum4_s2  <= {(GROUPS * SUM4_W) {1'b0}};
    end else begin
      ic_valid_s2 <= sum_valid;
      if (sum_valid) begin
        ic_port_s2  <= sum_port;
        ic_first_s2 <= sum_first;
        ic_sum4_s2  <= sum4;
      end
    end
  end

  // stage 3: two sums of sixteen words
  wire [SUM16_W-1:0] sum16_lo = {2'b00, ic_sum4_s2[0*SUM4_W+:SUM4_W]} + {2'b00, ic_sum4_s2[1*SUM4_W+:SUM4_W]}
                              + {2'b00, ic_sum4_s2[2*SUM4_W+:SUM4_W]} + {2'b00, ic_sum4_s2[3*SUM4_W+:SUM4_W]};
  wire [SUM16_W-1:0] sum16_hi = {2'b00, ic_sum4_s2[4*SUM4_W+:SUM4_W]} + {2'b00, ic_sum4_s2[5*SUM4_W+:SUM4_W]}
                              + {2'b00, ic_sum4_s2[6*SUM4_W+:SUM4_W]} + {2'b00, ic_sum4_s2[7*SUM4_W+:SUM4_W]};

  reg ic_valid_s3;
  reg [SEL_W-1:0] ic_port_s3;
  reg ic_first_s3;
  reg [SUM16_W-1:0] ic_sum_lo_s3;
  reg [SUM16_W-1:0] ic_sum_hi_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_valid_s3  <= 1'b0;
      ic_port_s3   <= {SEL_W{1'b0}};
      ic_first_s3  <= 1'b0;
      ic_sum_lo_s3 <= {SUM16_W{1'b0}};
      ic_sum_hi_s3 <= {SUM16_W{1'b0}};
    end else begin
      ic_valid_s3 <= ic_valid_s2;
      if (ic_valid_s2) begin
        ic_port_s3   <= ic_port_s2;
        ic_first_s3  <= ic_first_s2;
        ic_sum_lo_s3 <= sum16_lo;
        ic_sum_hi_s3 <= sum16_hi;
      end
    end
  end

  // stage 4: per-port accumulation over the header cells
  wire [NUM_PORTS*ACC_W-1:0] acc_all;
  wire [SUM32_W-1:0] cell_sum = {1'b0, ic_sum_lo_s3} + {1'b0, ic_sum_hi_s3};
  reg ic_valid_s4;
  reg [SEL_W-1:0] ic_port_s4;
  reg [ACC_W-1:0] acc_s3_port;
  reg [ACC_W-1:0] acc_port;
  integer sel;

  always @(*) begin
    acc_s3_port = {ACC_W{1'b0}};
    acc_port = {ACC_W{1'b0}};
    for (sel = 0; sel < NUM_PORTS; sel = sel + 1) begin
      if (ic_port_s3 == sel[SEL_W-1:0]) begin
        acc_s3_port = acc_all[sel*ACC_W+:ACC_W];
      end
      if (ic_port_s4 == sel[SEL_W-1:0]) begin
        acc_port = acc_all[sel*ACC_W+:ACC_W];
      end
    end
  end

  wire [ACC_W-1:0] acc_base = ic_first_s3 ? {ACC_W{1'b0}} : acc_s3_port;
  wire [ACC_W-1:0] acc_next = acc_base + {1'b0, cell_sum};


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_valid_s4 <= 1'b0;
      ic_port_s4  <= {SEL_W{1'b0}};
    end else begin
      ic_valid_s4 <= ic_valid_s3;
      if (ic_valid_s3) begin
        ic_port_s4 <= ic_port_s3;
      end
    end
  end

  // stage 5: end-around carry fold
  wire [16:0] fold_once = {1'b0, acc_port[15:0]} + {11'd0, acc_port[ACC_W-1:16]};
  wire [15:0] fold_twice = fold_once[15:0] + {15'd0, fold_once[16]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_ok <= 1'b0;
    end else if (ic_valid_s4) begin
      sum_ok <= (fold_twice == 16'hFFFF);
    end
  end

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      wire port_clk;
      reg [ACC_W-1:0] acc_q;

      kp_clock_gate u_gate (
          .clk(clk),
          .gate_en(port_clk_en[p]),
          .test_en(1'b0),
          .gate_clk(port_clk)
      );

      always @(posedge port_clk or negedge rst_n) begin
        if (!rst_n) begin
          acc_q <= {ACC_W{1'b0}};
        end else if (ic_valid_s3 && (ic_port_s3 == p)) begin
          acc_q <= acc_next;
        end
      end

      assign acc_all[p*ACC_W+:ACC_W] = acc_q;
    end
  endgenerate

endmodule
