module kp_secded_enc (
    input  wire [63:0] data_in,
    output wire [71:0] code_out
);

  // the check bits are the syndrome of the data with all check bits clear
  kp_secded_syndrome u_check (
      .code_in ({8'd0, data_in}),
      .syndrome(code_out[71:64])
  );

  assign code_out[63:0] = data_in;

endmodule
