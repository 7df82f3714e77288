// transaction tables of the I/O port
localparam YL2_IOP_TXNS = 8;
localparam YL2_IOP_TXN_W = 3;

// The lint run inlines the table into its user and then finds these functions twice in one
// scope.
/* verilator lint_off VARHIDDEN */

// Row t of an age matrix has bit u set when entry u was taken before entry t. A row is
// only meaningful for an entry in use, and its bits only for other entries in use.
function automatic [YL2_IOP_TXNS-1:0] iop_oldest;
  input [YL2_IOP_TXNS-1:0] candidates;
  input [YL2_IOP_TXNS*YL2_IOP_TXNS-1:0] older;
  integer entry;
  begin
    for (entry = 0; entry < YL2_IOP_TXNS; entry = entry + 1) begin
      iop_oldest[entry] = candidates[entry] &&
          !(|(candidates & older[entry*YL2_IOP_TXNS+:YL2_IOP_TXNS]));
    end
  end
endfunction

function automatic [YL2_IOP_TXN_W-1:0] iop_index;
  input [YL2_IOP_TXNS-1:0] onehot;
  integer entry;
  begin
    iop_index = {YL2_IOP_TXN_W{1'b0}};
    for (entry = 0; entry < YL2_IOP_TXNS; entry = entry + 1) begin
      if (onehot[entry]) iop_index = iop_index | entry[YL2_IOP_TXN_W-1:0];
    end
  end
endfunction
/* verilator lint_on VARHIDDEN */
