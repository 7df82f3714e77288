module yl2_snoop_sva #(
    parameter int SETS = 512
) (
    input logic clk,
    input logic rst_n,
    input logic ms_snp_valid,
    input logic sn_snp_ready,
    input logic [7:0] ms_snp_targets,
    input logic head_load,
    input logic head_send,
    input logic [7:0] head_targets_q,
    input logic head_sdata,
    input logic [2:0] sdata_count_q,
    input logic dt_sdata_free,
    input logic r_release,
    input logic [7:0] slot_valid_q,
    input logic [41:0] slot_line_q[0:7],
    input logic [7:0] slot_pending_q[0:7],
    input logic [7:0] slot_sdata_q,
    input logic [7:0] slot_data_q,
    input logic [7:0] slot_to_wb_q,
    input logic r_valid_q,
    input logic r_last_q,
    input logic r_beat_q,
    input logic r_has_data,
    input logic [7:0] r_match,
    input logic [2:0] r_slot,
    input logic [7:0] r_src_bit,
    input logic [3:0] gnt_out_q[0:7],
    input logic [3:0] gnt_out_next[0:7],
    input logic [7:0] issue_t4,
    input logic [7:0] issue_fill,
    input logic [7:0] issue_dreq,
    input logic [7:0] issue_gntn,
    input logic [7:0] issue_sdata,
    input logic [7:0] depart_gntd,
    input logic [7:0] depart_gntn,
    input logic bk_snp_valid,
    input logic [7:0] bk_snp_targets,
    input logic sn_done_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); request_has_targets :
  assert property (ms_snp_valid |-> ms_snp_targets != 8'd0);
  snoop_has_targets :
  assert property (bk_snp_valid |-> bk_snp_targets != 8'd0);

  // snoop data buffers
  sdata_count_bound :
  assert property (sdata_count_q <= 3'd4);
  sdata_never_taken_at_zero :
  assert property (head_send && head_sdata |-> sdata_count_q != 3'd0);
  sdata_never_overflows :
  assert property (int'(sdata_count_q) + int'(dt_sdata_free) + int'(r_release) -
                   int'(head_send && head_sdata) <= 4);

  // responses
  response_has_transaction :
  assert property (r_valid_q |-> r_match != 8'd0);
  response_single_transaction :
  assert property ($onehot0(r_match));
  response_from_pending_target :
  assert property (r_valid_q && r_last_q && r_match != 8'd0 |-> (slot_pending_q[r_slot] & r_src_bit) != 8'd0);
  sdata_only_with_buffer :
  assert property (r_valid_q && r_has_data && r_match != 8'd0 && !slot_to_wb_q[r_slot] && !r_beat_q |->
                   slot_sdata_q[r_slot] && !slot_data_q[r_slot]);
  data_response_has_two_beats :
  assert property (r_valid_q && r_has_data |-> r_last_q == r_beat_q);
  dataless_response_single_beat :
  assert property (r_valid_q && !r_has_data |-> r_last_q && !r_beat_q);

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < 8; i++) begin
        if (slot_valid_q[i]) slot_waits_for_someone : assert (slot_pending_q[i] != 8'd0);
        for (int j = i + 1; j < 8; j++) begin
          if (slot_valid_q[i] && slot_valid_q[j])
            slot_lines_distinct : assert (slot_line_q[i] != slot_line_q[j]);
        end
      end
    end
  end

  // grant accounting
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < 8; c++) begin
        outstanding_bound : assert (int'(gnt_out_q[c]) <= 8);
        no_departure_without_issue :
        assert (int'(gnt_out_q[c]) + int'(issue_t4[c]) + int'(issue_fill[c]) + int'(issue_dreq[c]) +
                int'(issue_gntn[c]) + int'(issue_sdata[c]) >= int'(depart_gntd[c]) + int'(depart_gntn[c]));
      end
    end
  end

  // ordering rule, kept with wide counters of its own
  longint unsigned issued[8];
  longint unsigned departed[8];
  longint unsigned issued_now[8];
  longint unsigned departed_now[8];
  longint unsigned snapshot[8];

  always_comb begin
    for (int c = 0; c < 8; c++) begin
      issued_now[c] = issued[c] + issue_t4[c] + issue_fill[c] + issue_dreq[c] + issue_gntn[c] + issue_sdata[c];
      departed_now[c] = departed[c] + depart_gntd[c] + depart_gntn[c];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 8; c++) begin
        issued[c]   <= 0;
        departed[c] <= 0;
        snapshot[c] <= 0;
      end
    end else begin
      for (int c = 0; c < 8; c++) begin
        issued[c]   <= issued_now[c];
        departed[c] <= departed_now[c];
        if (head_load) snapshot[c] <= issued_now[c];
        if (head_send && head_targets_q[c]) begin
          snoop_after_earlier_grants : assert (departed_now[c] >= snapshot[c]);
          snoop_with_no_grant_in_flight : assert (departed_now[c] == issued_now[c]);
        end
      end
    end
  end

endmodule

bind yl2_snoop yl2_snoop_sva #(.SETS(SETS)) u_snoop_sva (.*);
