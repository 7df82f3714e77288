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
    input logic [2:0] out_txn,
    input logic [7:0] txn_valid,
    input logic [63:0] txn_older,
    input logic [7:0] txn_walked_q,
    input logic r_mid_q,
    input logic [2:0] r_txn_q,
    input logic next_valid_q,
    input logic [2:0] next_txn_q,
    input logic pend_q,
    input logic [2:0] pend_txn_q,
    input logic pend_last_q,
    input logic [1:0] out_count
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

  // Beats on their way to R, oldest first: the R queue, modelled here from its ports, then the
  // beat read last (pend). These are the helper assertions of the read order proof.
  localparam int QUEUE = 3;
  logic [2:0] queue_txn_q[QUEUE];
  logic [QUEUE-1:0] queue_last_q;
  logic [1:0] queue_count_q;
  logic queue_pop;
  logic [1:0] queue_kept;

  assign queue_pop = s_axi_rvalid && s_axi_rready;
  assign queue_kept = queue_count_q - 2'(queue_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) queue_count_q <= '0;
    else queue_count_q <= queue_kept + 2'(pend_q);
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < QUEUE - 1; k++) begin
      if (queue_pop) begin
        queue_txn_q[k]  <= queue_txn_q[k+1];
        queue_last_q[k] <= queue_last_q[k+1];
      end
    end
    if (pend_q && queue_kept < 2'(QUEUE)) begin
      queue_txn_q[queue_kept]  <= pend_txn_q;
      queue_last_q[queue_kept] <= pend_last_q;
    end
  end

  // places 0 to 2 are the queue, 3 the pend beat
  logic [3:0] place_valid;
  logic [3:0] place_last;
  logic [2:0] place_txn[4];

  always_comb begin
    for (int k = 0; k < QUEUE; k++) begin
      place_valid[k] = 2'(k) < queue_count_q;
      place_last[k]  = queue_last_q[k];
      place_txn[k]   = queue_txn_q[k];
    end
    place_valid[3] = pend_q;
    place_last[3]  = pend_last_q;
    place_txn[3]   = pend_txn_q;
  end

  function automatic logic last_before(input logic [2:0] txn, input int place);
    last_before = 1'b0;
    for (int q = 0; q < 4; q++)
      if (q < place && place_valid[q] && place_txn[q] == txn && place_last[q]) last_before = 1'b1;
  endfunction

  // older open reads of the ID of a read have their last beat before the given place
  function automatic logic older_ahead(input logic [2:0] txn, input int place);
    older_ahead = 1'b1;
    for (int o = 0; o < 8; o++)
      if (3'(o) != txn && txn_valid[o] && txn_older[32'(txn)*8+o] && id_q[o] == id_q[txn] &&
          !last_before(3'(o), place))
        older_ahead = 1'b0;
  endfunction

  logic age_differs;
  logic places_differ;
  logic walked_lost;

  always_comb begin
    age_differs = 1'b0;
    for (int a = 0; a < 8; a++) begin
      if (txn_older[a*8+a]) age_differs = 1'b1;
      for (int c = 0; c < 8; c++) begin
        if (a != c && txn_valid[a] && txn_valid[c] && txn_older[a*8+c] == txn_older[c*8+a])
          age_differs = 1'b1;
        for (int d = 0; d < 8; d++)
          if (txn_valid[a] && txn_valid[c] && txn_valid[d] && txn_older[a*8+c] && txn_older[c*8+d] &&
              !txn_older[a*8+d])
            age_differs = 1'b1;
      end
    end

    places_differ = 1'b0;
    for (int p = 0; p < 4; p++) begin
      if (place_valid[p]) begin
        if (!txn_valid[place_txn[p]] || !older_ahead(place_txn[p], p)) places_differ = 1'b1;
        if (!txn_walked_q[place_txn[p]] && !(r_mid_q && r_txn_q == place_txn[p])) places_differ = 1'b1;
        for (int q = p + 1; q < 4; q++)
          if (place_valid[q] && place_last[p] && place_txn[q] == place_txn[p]) places_differ = 1'b1;
        if (r_mid_q && place_last[p] && place_txn[p] == r_txn_q) places_differ = 1'b1;
      end
    end
    if (r_mid_q && (!txn_valid[r_txn_q] || txn_walked_q[r_txn_q] || !older_ahead(r_txn_q, 4)))
      places_differ = 1'b1;
    if (next_valid_q && !r_mid_q &&
        (!txn_valid[next_txn_q] || txn_walked_q[next_txn_q] || !older_ahead(next_txn_q, 4)))
      places_differ = 1'b1;

    walked_lost = 1'b0;
    for (int t = 0; t < 8; t++)
      if (txn_valid[t] && txn_walked_q[t] && !last_before(3'(t), 4)) walked_lost = 1'b1;
  end

  r_queue_matches :
  assert property (queue_count_q == out_count && 3'(out_count) + 3'(pend_q) <= 3'(QUEUE));
  reads_in_age_order :
  assert property (!age_differs);
  beats_in_read_order :
  assert property (!places_differ);
  walked_read_in_queue :
  assert property (!walked_lost);

  read_table_entry_free :
  assert property (ar_transfer |-> !open_q[ar_index]);
  r_of_open_read :
  assert property (s_axi_rvalid |-> open_q[out_txn] && id_q[out_txn] == s_axi_rid);
  r_in_id_order :
  assert property (s_axi_rvalid |-> !older_same_id);

endmodule

bind yl2_iop_rd yl2_iop_rd_formal_sva u_iop_rd_formal_sva (.*);
