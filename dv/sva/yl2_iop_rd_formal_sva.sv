module yl2_iop_rd_formal_sva (
    input logic clk,
    input logic rst_n,
    input logic [3:0] s_axi_arid,
    input logic [3:0] s_axi_rid,
    input logic s_axi_rvalid,
    input logic s_axi_rready,
    input logic s_axi_rlast,
    input logic ar_transfer,
    input logic [2:0] ar_index,
    input logic [2:0] out_txn
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // open reads at the entry the table assigns at AR, ranked in AR order
  logic r_done;
  logic [7:0] open_q;
  logic [3:0] id_q[8];
  logic [2:0] rank_q[8];
  logic [3:0] kept_count;
  logic older_same_id;

  assign r_done = s_axi_rvalid && s_axi_rready && s_axi_rlast;

  always_comb begin
    kept_count = '0;
    for (int k = 0; k < 8; k++) kept_count += 4'(open_q[k] && !(r_done && out_txn == 3'(k)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      for (int k = 0; k < 8; k++) rank_q[k] <= '0;
    end else begin
      if (r_done) open_q[out_txn] <= 1'b0;
      if (ar_transfer) open_q[ar_index] <= 1'b1;
      for (int k = 0; k < 8; k++) begin
        if (ar_transfer && ar_index == 3'(k)) rank_q[k] <= kept_count[2:0];
        else if (r_done && rank_q[k] > rank_q[out_txn]) rank_q[k] <= rank_q[k] - 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_transfer) id_q[ar_index] <= s_axi_arid;
  end

  always_comb begin
    older_same_id = 1'b0;
    for (int k = 0; k < 8; k++) begin
      if (3'(k) != out_txn && open_q[k] && id_q[k] == s_axi_rid && rank_q[k] < rank_q[out_txn])
        older_same_id = 1'b1;
    end
  end

  read_table_entry_free :
  assert property (ar_transfer |-> !open_q[ar_index]);
  r_of_open_read :
  assert property (s_axi_rvalid |-> open_q[out_txn] && id_q[out_txn] == s_axi_rid);
  r_in_id_order :
  assert property (s_axi_rvalid |-> !older_same_id);

endmodule

bind yl2_iop_rd yl2_iop_rd_formal_sva u_iop_rd_formal_sva (.*);
