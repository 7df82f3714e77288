module yl2_secded_poison #(
    parameter DATA_W  = 32,
    parameter CHECK_W = 7
) (
    input  [        DATA_W-1:0] data_in,
    output [DATA_W+CHECK_W-1:0] code_out
);

  wire [DATA_W+CHECK_W-1:0] clean_code;

  yl2_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data_in (data_in),
      .code_out(clean_code)
  );

  assign code_out = clean_code ^ {{CHECK_W{1'b1}}, {DATA_W{1'b0}}};

endmodule
