module yl2_secded_enc #(
    parameter DATA_W  = 32,
    parameter CHECK_W = 7
) (
    input  [        DATA_W-1:0] data_in,
    output [DATA_W+CHECK_W-1:0] code_out
);

  // Hsiao code: data columns are odd-weight vectors of weight three and up,
  // taken in order of weight and then value, and the check columns are unit
  // vectors. The all-ones vector is never a column, so a stored word with its
  // check field inverted (poison) cannot be mistaken for a single flip. The
  // same function is in yl2_secded_dec and the two must stay identical.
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

  function automatic integer column_supply;
    input integer check_w;
    integer value;
    integer row;
    integer ones;
    begin
      column_supply = 0;
      for (value = 1; value < (1 << check_w) - 1; value = value + 1) begin
        ones = 0;
        for (row = 0; row < check_w; row = row + 1) ones = ones + ((value >> row) & 1);
        if (ones >= 3 && ones % 2 == 1) column_supply = column_supply + 1;
      end
    end
  endfunction

  localparam [CHECK_W*DATA_W-1:0] COLUMNS = parity_columns(DATA_W);

  // check width too small for this data width (56 data bits at most for 7)
  generate
    if (column_supply(CHECK_W) < DATA_W) begin : g_check_w_too_small
      yl2_secded_check_w_too_small u_error ();
    end
  endgenerate

  wire [CHECK_W-1:0] check;

  genvar row_index;
  genvar bit_index;
  generate
    for (row_index = 0; row_index < CHECK_W; row_index = row_index + 1) begin : g_row
      wire [DATA_W-1:0] terms;
      for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin : g_bit
        assign terms[bit_index] = data_in[bit_index] & COLUMNS[bit_index*CHECK_W+row_index];
      end
      assign check[row_index] = ^terms;
    end
  endgenerate

  assign code_out = {check, data_in};

endmodule
