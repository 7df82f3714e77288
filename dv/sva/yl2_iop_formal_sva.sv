module yl2_iop_formal_sva (
    input logic clk,
    input logic rst_n,
    input logic [3:0] s_axi_awid,
    input logic [7:0] s_axi_awlen,
    input logic s_axi_awvalid,
    input logic s_axi_awready,
    input logic s_axi_wvalid,
    input logic s_axi_wready,
    input logic [3:0] s_axi_bid,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic wq_valid,
    input logic wq_ready,
    input logic [2:0] wq_txn,
    input logic w_push,
    input logic [2:0] aw_index,
    input logic [2:0] walk_index_q,
    input logic done_valid,
    input logic [2:0] done_txn,
    input logic [2:0] b_txn_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // shadow of the write transactions, kept at the entry the table assigns at AW
  logic aw_transfer;
  logic w_transfer;
  logic b_transfer;
  logic wq_pop;
  logic [8:0] w_left_q;
  logic w_busy_q;
  logic [7:0] open_q;
  logic [7:0] walked_q;
  logic [3:0] id_q[8];
  logic [7:0] len_q[8];
  logic [2:0] rank_q[8];
  logic [6:0] queued_q[8];
  logic [6:0] issued_q[8];
  logic [3:0] kept_count;
  logic w_pending;
  logic [2:0] w_txn;
  logic [8:0] w_beats;
  logic w_done;
  logic older_same_id;
  logic answered_complete;

  assign aw_transfer = s_axi_awvalid && s_axi_awready;
  assign w_transfer = s_axi_wvalid && s_axi_wready;
  assign b_transfer = s_axi_bvalid && s_axi_bready;
  assign wq_pop = wq_valid && wq_ready;

  // AW order as a rank among open writes, 0 for the oldest
  always_comb begin
    kept_count = '0;
    for (int k = 0; k < 8; k++) kept_count += 4'(open_q[k] && !(b_transfer && b_txn_q == 3'(k)));
  end

  // W goes to the oldest open write not yet walked
  always_comb begin
    w_pending = 1'b0;
    w_txn = '0;
    for (int k = 0; k < 8; k++) begin
      if (open_q[k] && !walked_q[k] && (!w_pending || rank_q[k] < rank_q[w_txn])) begin
        w_pending = 1'b1;
        w_txn = 3'(k);
      end
    end
  end

  assign w_beats = w_busy_q ? w_left_q : {1'b0, len_q[w_txn]} + 9'd1;
  assign w_done = w_transfer && w_beats == 9'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_left_q <= '0;
      w_busy_q <= 1'b0;
      open_q <= '0;
      walked_q <= '0;
      for (int k = 0; k < 8; k++) begin
        rank_q[k] <= '0;
        queued_q[k] <= '0;
        issued_q[k] <= '0;
      end
    end else begin
      if (w_transfer) begin
        w_busy_q <= !w_done;
        w_left_q <= w_beats - 9'd1;
        if (w_done) walked_q[w_txn] <= 1'b1;
      end
      if (b_transfer) open_q[b_txn_q] <= 1'b0;
      if (aw_transfer) begin
        open_q[aw_index] <= 1'b1;
        walked_q[aw_index] <= 1'b0;
      end
      for (int k = 0; k < 8; k++) begin
        if (aw_transfer && aw_index == 3'(k)) begin
          rank_q[k] <= kept_count[2:0];
          queued_q[k] <= '0;
          issued_q[k] <= '0;
        end else begin
          if (b_transfer && rank_q[k] > rank_q[b_txn_q]) rank_q[k] <= rank_q[k] - 3'd1;
          queued_q[k] <= queued_q[k] + 7'(w_push && walk_index_q == 3'(k)) - 7'(wq_pop && wq_txn == 3'(k));
          issued_q[k] <= issued_q[k] + 7'(wq_pop && wq_txn == 3'(k)) - 7'(done_valid && done_txn == 3'(k));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_transfer) begin
      id_q[aw_index]  <= s_axi_awid;
      len_q[aw_index] <= s_axi_awlen;
    end
  end

  always_comb begin
    older_same_id = 1'b0;
    for (int k = 0; k < 8; k++) begin
      if (3'(k) != b_txn_q && open_q[k] && id_q[k] == s_axi_bid && rank_q[k] < rank_q[b_txn_q])
        older_same_id = 1'b1;
    end
  end

  assign answered_complete = walked_q[b_txn_q] && queued_q[b_txn_q] == '0 && issued_q[b_txn_q] == '0;

  table_entry_free :
  assert property (aw_transfer |-> !open_q[aw_index]);
  b_of_open_write :
  assert property (s_axi_bvalid |-> open_q[b_txn_q] && id_q[b_txn_q] == s_axi_bid);
  b_after_all_lines :
  assert property (s_axi_bvalid |-> answered_complete);
  b_in_id_order :
  assert property (s_axi_bvalid |-> !older_same_id);
  w_to_oldest_unwalked :
  assert property (w_transfer |-> w_pending && walk_index_q == w_txn);
  done_of_issued_line :
  assert property (done_valid |-> issued_q[done_txn] != '0);

endmodule

bind yl2_iop_wr yl2_iop_formal_sva u_iop_formal_sva (.*);
