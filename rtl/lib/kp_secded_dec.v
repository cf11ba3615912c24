module kp_secded_dec (
    input  wire [71:0] code_in,
    output wire [63:0] data_out,
    output wire        err_single,
    output wire        err_double
);

  wire [7:0] syndrome;

  kp_secded_syndrome u_syndrome (
      .code_in (code_in),
      .syndrome(syndrome)
  );

  kp_secded_correct u_correct (
      .data_in   (code_in[63:0]),
      .syndrome  (syndrome),
      .data_out  (data_out),
      .err_single(err_single),
      .err_double(err_double)
  );

endmodule
