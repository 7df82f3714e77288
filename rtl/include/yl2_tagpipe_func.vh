// outcome of a lookup for its input slot or service
localparam [1:0] ACT_FREE = 2'd0;
localparam [1:0] ACT_PARK = 2'd1;
localparam [1:0] ACT_REPLAY = 2'd2;

// wake events of a parked lookup
localparam [1:0] WAIT_ENTRY = 2'd0;
localparam [1:0] WAIT_ANY = 2'd1;
localparam [1:0] WAIT_SET = 2'd2;
localparam [1:0] WAIT_WB = 2'd3;

// miss entry kinds
localparam [1:0] KIND_MISS = 2'd0;
localparam [1:0] KIND_UNCACHED = 2'd1;
localparam [1:0] KIND_TRANSACTION = 2'd2;
localparam [1:0] KIND_MAINT = 2'd3;

// data requests at T4
localparam [2:0] DREQ_GRANT = 3'd0;
localparam [2:0] DREQ_VICTIM = 3'd1;
localparam [2:0] DREQ_WRITE = 3'd2;
localparam [2:0] DREQ_ATOMIC = 3'd3;
localparam [2:0] DREQ_SCRUB = 3'd4;

// service lookups
localparam [1:0] SVC_MNT_ADDR = 2'd0;
localparam [1:0] SVC_MNT_WAY = 2'd1;
localparam [1:0] SVC_FLUSH = 2'd2;
localparam [1:0] SVC_SCRUB = 2'd3;

// The lint run inlines the tag pipeline's submodules into it and then finds
// these functions twice in one scope.
/* verilator lint_off VARHIDDEN */
function automatic [YL2_WAYS-1:0] lowest_set;
  input [YL2_WAYS-1:0] vector;
  begin
    lowest_set = vector & (~vector + {{YL2_WAYS - 1{1'b0}}, 1'b1});
  end
endfunction

function automatic [YL2_WAY_W-1:0] onehot_way;
  input [YL2_WAYS-1:0] onehot;
  integer bit_index;
  begin
    onehot_way = {YL2_WAY_W{1'b0}};
    for (bit_index = 0; bit_index < YL2_WAYS; bit_index = bit_index + 1) begin
      if (onehot[bit_index]) onehot_way = onehot_way | bit_index[YL2_WAY_W-1:0];
    end
  end
endfunction
/* verilator lint_on VARHIDDEN */
