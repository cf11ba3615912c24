module kp_qpctx_cov #(
    parameter int ENTRY_W = 64,
    parameter int VALID_BIT = 0,
    parameter int TAG_LSB = 1,
    parameter int TAG_W = 12,
    parameter int OCC_LSB = 35,
    parameter int OCC_W = 15
) (
    input logic clk,
    input logic rst_n,
    input logic write_s1,
    input logic [ENTRY_W-1:0] qc_cur_s1,
    input logic [ENTRY_W-1:0] qc_arg_s1
);

  localparam int INSTALL = 0;
  localparam int UPDATE = 1;
  localparam int REMOVE_EMPTY = 2;
  localparam int REMOVE_OCCUPIED = 3;
  localparam int REPLACE_OCCUPIED = 4;

  // register writes to an entry, by what they do to a QP that still holds cells
  covergroup cg_qp_write with function sample (int kind);
    cp_kind: coverpoint kind {
      bins install = {INSTALL};
      bins update = {UPDATE};
      bins remove_empty = {REMOVE_EMPTY};
      bins remove_occupied = {REMOVE_OCCUPIED};
      bins replace_occupied = {REPLACE_OCCUPIED};
    }
  endgroup

  cg_qp_write u_write = new();

  logic cur_valid;
  logic new_valid;
  logic same_tag;
  logic occupied;
  int kind;

  assign cur_valid = qc_cur_s1[VALID_BIT];
  assign new_valid = qc_arg_s1[VALID_BIT];
  assign same_tag = qc_cur_s1[TAG_LSB+:TAG_W] == qc_arg_s1[TAG_LSB+:TAG_W];
  assign occupied = qc_cur_s1[OCC_LSB+:OCC_W] != '0;

  always_comb begin
    if (cur_valid && !new_valid) kind = occupied ? REMOVE_OCCUPIED : REMOVE_EMPTY;
    else if (cur_valid && !same_tag) kind = occupied ? REPLACE_OCCUPIED : INSTALL;
    else if (cur_valid) kind = UPDATE;
    else kind = INSTALL;
  end

  always @(posedge clk) begin
    if (rst_n && write_s1 && (cur_valid || new_valid)) u_write.sample(kind);
  end

endmodule

bind kp_qpctx kp_qpctx_cov #(
    .ENTRY_W(KP_QP_ENTRY_W),
    .VALID_BIT(KP_QE_VALID),
    .TAG_LSB(KP_QE_TAG_LSB),
    .TAG_W(KP_QP_TAG_W),
    .OCC_LSB(KP_QE_OCC_LSB),
    .OCC_W(KP_QE_OCC_W)
) u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .write_s1(qc_valid_s1 && (qc_op_s1 == OP_WRITE)),
    .qc_cur_s1(qc_cur_s1),
    .qc_arg_s1(qc_arg_s1)
);
