module yl2_secded_dec #(
    parameter DATA_W  = 32,
    parameter CHECK_W = 7
) (
    input  [DATA_W+CHECK_W-1:0] code_in,
    output [        DATA_W-1:0] data_out,
    output [       CHECK_W-1:0] syndrome,
    output                      err_single,
    output                      err_double,
    output                      poison
);

  // must match the function in yl2_secded_enc
  function automatic [CHECK_W*DATA_W-1:0] parity_columns;
    input integer data_w;
    integer weight;
    integer value;
    integer row;
    integer ones;
    integer column;
    begin
      parity_columns = {CHECK_W * DATA_W{1'b0}};
      column = 0;
      for (weight = 3; weight <= CHECK_W; weight = weight + 2) begin
        for (value = 1; value < (1 << CHECK_W) - 1; value = value + 1) begin
          ones = 0;
          for (row = 0; row < CHECK_W; row = row + 1) ones = ones + ((value >> row) & 1);
          if (ones == weight && column < data_w) begin
            for (row = 0; row < CHECK_W; row = row + 1) begin
              parity_columns[column*CHECK_W+row] = ((value >> row) & 1) != 0;
            end
            column = column + 1;
          end
        end
      end
    end
  endfunction

  localparam [CHECK_W*DATA_W-1:0] COLUMNS = parity_columns(DATA_W);

  wire [ DATA_W-1:0] data = code_in[DATA_W-1:0];
  wire [CHECK_W-1:0] stored_check = code_in[DATA_W+:CHECK_W];
  wire [ DATA_W-1:0] data_hit;
  wire [CHECK_W-1:0] check_hit;

  genvar row_index;
  genvar bit_index;
  generate
    for (row_index = 0; row_index < CHECK_W; row_index = row_index + 1) begin : g_row
      wire [DATA_W-1:0] terms;
      for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin : g_bit
        assign terms[bit_index] = data[bit_index] & COLUMNS[bit_index*CHECK_W+row_index];
      end
      assign syndrome[row_index]  = stored_check[row_index] ^ (^terms);
      assign check_hit[row_index] = (syndrome == ({{CHECK_W - 1{1'b0}}, 1'b1} << row_index));
    end

    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin : g_match
      assign data_hit[bit_index] = (syndrome == COLUMNS[bit_index*CHECK_W+:CHECK_W]);
    end
  endgenerate

  assign poison     = &syndrome;
  assign err_single = |{data_hit, check_hit};
  assign err_double = |syndrome && !err_single && !poison;
  assign data_out   = data ^ data_hit;

endmodule
