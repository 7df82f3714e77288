module yl2_snoop_formal_sva (
    input logic clk,
    input logic rst_n,
    input logic tp_gnt_issue_valid_t4,
    input logic [3:0] tp_gnt_issue_dest_t4,
    input logic ms_fill_valid,
    input logic ms_fill_beat,
    input logic ms_fill_forward,
    input logic [52:0] ms_fill_gnt_hdr,
    input logic ms_dreq_valid,
    input logic dt_ms_ready,
    input logic [52:0] ms_dreq_gnt_hdr,
    input logic ms_gntn_valid,
    input logic tp_gntn_ready,
    input logic [52:0] ms_gntn_hdr,
    input logic sn_sdata_valid,
    input logic sn_sdata_beat,
    input logic sn_sdata_forward,
    input logic [52:0] sn_sdata_gnt_hdr,
    input logic dt_gntd_valid,
    input logic dt_gntd_last,
    input logic [52:0] dt_gntd_hdr,
    input logic bk_gntn_valid,
    input logic [52:0] bk_gntn_hdr,
    input logic bk_snp_valid,
    input logic [7:0] bk_snp_targets
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int DEST_LSB = 49;

  // grants issued to each core and not yet left the bank, counted from the unit's ports
  for (genvar c = 0; c < 8; c++) begin : gen_core
    logic [2:0] issued;
    logic [1:0] departed;
    logic [5:0] in_bank_q;

    assign issued = 3'(tp_gnt_issue_valid_t4 && tp_gnt_issue_dest_t4 == 4'(c)) +
        3'(ms_fill_valid && ms_fill_forward && !ms_fill_beat && ms_fill_gnt_hdr[DEST_LSB+:4] == 4'(c)) +
        3'(ms_dreq_valid && dt_ms_ready && ms_dreq_gnt_hdr[DEST_LSB+:4] == 4'(c)) +
        3'(ms_gntn_valid && tp_gntn_ready && ms_gntn_hdr[DEST_LSB+:4] == 4'(c)) +
        3'(sn_sdata_valid && sn_sdata_forward && !sn_sdata_beat &&
           sn_sdata_gnt_hdr[DEST_LSB+:4] == 4'(c));
    assign departed = 2'(dt_gntd_valid && dt_gntd_last && dt_gntd_hdr[DEST_LSB+:4] == 4'(c)) +
        2'(bk_gntn_valid && bk_gntn_hdr[DEST_LSB+:4] == 4'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) in_bank_q <= '0;
      else in_bank_q <= in_bank_q + 6'(issued) - 6'(departed);
    end

    // a grant can be issued and leave in one cycle
    grant_departs_once_issued :
    assert property (6'(departed) <= in_bank_q + 6'(issued));
    grants_within_credits :
    assert property (in_bank_q <= 6'd8);
    // the snoop register is loaded in the cycle in which the last earlier grant left at the latest
    snoop_after_earlier_grants :
    assert property (bk_snp_valid && bk_snp_targets[c] |-> in_bank_q == 6'd0);
  end

endmodule

bind yl2_snoop yl2_snoop_formal_sva u_snoop_formal_sva (.*);
