module yl2_repl_sva (
    input [15:0] tp_rp_valid,
    input [15:0] tp_rp_held,
    input [15:0] tp_rp_in_service,
    input [15:0] tp_rp_reserved,
    input [15:0] allowed,
    input        rp_victim_found,
    input [ 3:0] rp_victim_way,
    input        rp_victim_invalid,
    input [15:0] rp_age_mask
);

  wire [15:0] victim = 16'd1 << rp_victim_way;

  always_comb begin
    a_found : assert (rp_victim_found == (allowed != 16'd0));
    a_allowed_in_service : assert ((allowed & ~tp_rp_in_service) == 16'd0);
    a_not_reserved : assert ((allowed & tp_rp_reserved) == 16'd0);
    if (rp_victim_found) begin
      a_victim_allowed : assert ((victim & allowed) != 16'd0);
      a_invalid_first :
      assert (((allowed & ~tp_rp_valid) == 16'd0) || ((victim & tp_rp_valid) == 16'd0));
      a_clean_next :
      assert (((allowed & ~tp_rp_valid) != 16'd0) || ((allowed & tp_rp_valid & ~tp_rp_held) == 16'd0) ||
              ((victim & tp_rp_held) == 16'd0));
      a_invalid_flag : assert (rp_victim_invalid == ((victim & tp_rp_valid) == 16'd0));
    end
    a_age_valid : assert ((rp_age_mask & ~(tp_rp_valid & tp_rp_in_service)) == 16'd0);
  end

endmodule

bind yl2_repl yl2_repl_sva u_repl_sva (.*);
