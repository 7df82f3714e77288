module yl2_mshr_sva #(
    parameter int SETS = 512
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] tp_alloc_kind_t3,
    input logic tp_alloc_valid_t3,
    input logic [5:0] ms_alloc_idx,
    input logic tp_alloc_gnt_t3,
    input logic tp_alloc_gnt_data_t3,
    input logic tp_alloc_credit_t3,
    input logic tp_alloc_victim_t3,
    input logic [14:0] tp_alloc_victim_dir_t3,
    input logic tp_alloc_wb_t3,
    input logic tp_merge_valid_t3,
    input logic [5:0] tp_merge_idx_t3,
    input logic tp_merge_adopt_t3,
    input logic [3:0] tp_alloc_opcode_t3,
    input logic [3:0] ent_opc[0:32],
    input logic [32:0] gnt_q,
    input logic [32:0] cmp_sent_q,
    input logic ms_retire_valid,
    input logic [5:0] ms_retire_idx,
    input logic [5:0] ms_free_count,
    input logic [5:0] bk_mshr_busy,
    input logic ms_maint_free,
    input logic [32:0] act_q,
    input logic [32:0] vcam_q,
    input logic [32:0] fill0_q,
    input logic [32:0] fill1_q,
    input logic [32:0] rd_need_q,
    input logic [32:0] snp_wait_q,
    input logic [32:0] cmp_done_q,
    input logic [32:0] fill_done,
    input logic [32:0] cam_line_hit,
    input logic [32:0] cam_victim_hit,
    input logic [1:0] ent_kind[0:32],
    input logic [2:0] ent_mcnt[0:32],
    input logic [41:0] ent_line[0:32],
    input logic [41:0] ent_vline[0:32],
    input logic ms_gntd_take,
    input logic [3:0] ms_gntd_dest,
    input logic [8:0] tp_gntd_avail,
    input logic f1_valid_q,
    input logic f1_beat_q,
    input logic [5:0] f1_idx,
    input logic sn_done_valid,
    input logic [5:0] sn_done_idx,
    input logic tp_cmp_done_valid,
    input logic [5:0] tp_cmp_done_idx,
    input logic ms_rd_valid,
    input logic mm_rd_ready,
    input logic [4:0] ms_rd_id,
    input logic [41:0] ms_rd_line,
    input logic ms_cmp_valid,
    input logic tp_cmp_ready,
    input logic [5:0] ms_cmp_idx,
    input logic [14:0] ms_cmp_dir,
    input logic [41:0] ms_cmp_line,
    input logic ms_dreq_valid,
    input logic dt_ms_ready,
    input logic [52:0] ms_dreq_gnt_hdr,
    input logic ms_gntn_valid,
    input logic tp_gntn_ready,
    input logic [52:0] ms_gntn_hdr,
    input logic ms_snp_valid,
    input logic sn_snp_ready,
    input logic [5:0] ms_snp_idx,
    input logic [41:0] ms_snp_line,
    input logic [7:0] ms_snp_targets,
    input logic [32:0] fill_arriving,
    input logic [32:0] adopting,
    input logic [32:0] gnt_done_q,
    input logic [32:0] snp_need_q,
    input logic [32:0] rls_need_q,
    input logic cmp_valid_q,
    input logic [5:0] cmp_idx_q,
    input logic cmp_load,
    input logic [5:0] cmp_gidx,
    input logic cmp_push,
    input logic early_release,
    input logic sh_pulse,
    input logic [3:0] sh_valid,
    input logic [3:0] sh_live,
    input logic [3:0] sh_vcam,
    input logic [5:0] sh_idx[0:3],
    input logic [41:0] sh_line[0:3],
    input logic [41:0] sh_vline[0:3],
    input logic [1:0] sh_head,
    input logic [1:0] sh_tail
);

  localparam int N = 33;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // allocation and retirement
  alloc_into_free_entry :
  assert property (tp_alloc_valid_t3 |-> !act_q[ms_alloc_idx]);
  alloc_maintenance_entry :
  assert property (tp_alloc_valid_t3 |-> ((tp_alloc_kind_t3 == 2'd3) == (ms_alloc_idx == 6'd32)));
  alloc_index_range :
  assert property (tp_alloc_valid_t3 |-> ms_alloc_idx <= 6'd32);
  retire_active_entry :
  assert property (ms_retire_valid && !sh_pulse |-> act_q[ms_retire_idx]);
  retire_released_entry :
  assert property (sh_pulse |-> ms_retire_valid && ms_retire_idx == sh_idx[sh_head]);
  release_maint_never :
  assert property (early_release |-> cmp_idx_q != 6'd32);
  free_count_matches :
  assert property (int'(ms_free_count) == 32 - $countones(act_q[31:0]));
  busy_matches :
  assert property (int'(bk_mshr_busy) == $countones(act_q[31:0]));
  maint_free_matches :
  assert property (ms_maint_free == !act_q[32]);

  // what the tagpipe may hand over
  noalloc_holds_credit :
  assert property (tp_alloc_valid_t3 && tp_alloc_kind_t3 == 2'd1 |->
                   tp_alloc_gnt_t3 && tp_alloc_gnt_data_t3 && tp_alloc_credit_t3);
  dataless_grant_holds_credit :
  assert property (tp_alloc_valid_t3 && tp_alloc_gnt_t3 && !tp_alloc_gnt_data_t3 |-> tp_alloc_credit_t3);
  credit_only_with_grant :
  assert property (tp_alloc_valid_t3 && tp_alloc_credit_t3 |-> tp_alloc_gnt_t3);
  owned_victim_has_wb :
  assert property (tp_alloc_valid_t3 && tp_alloc_kind_t3 == 2'd0 && tp_alloc_victim_t3 &&
                   tp_alloc_victim_dir_t3[14] |-> tp_alloc_wb_t3);

  // merging
  merge_into_waiting_miss :
  assert property (tp_merge_valid_t3 |-> act_q[tp_merge_idx_t3] && ent_kind[tp_merge_idx_t3] == 2'd0 &&
                   !fill_done[tp_merge_idx_t3] && ent_mcnt[tp_merge_idx_t3] < 3'd4);

  // a read adopted by a prefetch entry before any of its fill beats
  adopt_into_prefetch :
  assert property (tp_merge_valid_t3 && tp_merge_adopt_t3 |-> ent_opc[tp_merge_idx_t3] == 4'd8 &&
                   !gnt_q[tp_merge_idx_t3] && !fill0_q[tp_merge_idx_t3] &&
                   !fill1_q[tp_merge_idx_t3] && !cmp_sent_q[tp_merge_idx_t3]);
  adopt_read_request :
  assert property (tp_merge_valid_t3 && tp_merge_adopt_t3 |-> tp_alloc_opcode_t3 <= 4'd2);

  // cam
  cam_single_match :
  assert property ($onehot0(cam_line_hit | cam_victim_hit));

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < N; i++) begin
        if (act_q[i] && vcam_q[i]) line_and_victim_distinct : assert (ent_line[i] != ent_vline[i]);
        for (int j = i + 1; j < N; j++) begin
          if (act_q[i] && act_q[j]) begin
            no_shared_line : assert (ent_line[i] != ent_line[j]);
            if (vcam_q[i]) no_shared_victim_i : assert (ent_vline[i] != ent_line[j]);
            if (vcam_q[j]) no_shared_victim_j : assert (ent_vline[j] != ent_line[i]);
            if (vcam_q[i] && vcam_q[j]) no_shared_victims : assert (ent_vline[i] != ent_vline[j]);
          end
        end
      end
    end
  end

  // credits and fills
  take_only_when_available :
  assert property (ms_gntd_take |-> tp_gntd_avail[ms_gntd_dest]);
  fill_for_reading_entry :
  assert property (f1_valid_q |-> act_q[f1_idx] && ent_kind[f1_idx] <= 2'd1 && !rd_need_q[f1_idx]);
  fill_beat_once :
  assert property (f1_valid_q |-> !(f1_beat_q ? fill1_q[f1_idx] : fill0_q[f1_idx]));
  fill_beat_order :
  assert property (f1_valid_q && f1_beat_q |-> fill0_q[f1_idx]);

  // replies from the neighbours
  snoop_done_for_waiting_entry :
  assert property (sn_done_valid |-> act_q[sn_done_idx] && snp_wait_q[sn_done_idx]);
  completion_done_once :
  assert property (tp_cmp_done_valid && !sh_live[sh_head] |-> act_q[tp_cmp_done_idx] &&
                   cmp_sent_q[tp_cmp_done_idx] && !cmp_done_q[tp_cmp_done_idx]);

  // the completion shadow follows the write queue
  shadow_pop_in_order :
  assert property (tp_cmp_done_valid |-> sh_valid[sh_head] && sh_idx[sh_head] == tp_cmp_done_idx);
  shadow_push_has_room :
  assert property (cmp_push |-> !sh_valid[sh_tail]);
  shadow_live_is_valid :
  assert property ((sh_live & ~sh_valid) == 4'd0);

  // no line is held twice, counting the lines of released entries still in the queue
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 4; p++) begin
        if (sh_live[p]) begin
          for (int i = 0; i < N; i++) begin
            if (act_q[i]) begin
              shadow_line_not_held : assert (sh_line[p] != ent_line[i]);
              if (vcam_q[i]) shadow_line_not_victim : assert (sh_line[p] != ent_vline[i]);
              if (sh_vcam[p]) shadow_victim_not_held : assert (sh_vline[p] != ent_line[i]);
            end
          end
          for (int q = p + 1; q < 4; q++) begin
            if (sh_live[q]) shadow_lines_distinct : assert (sh_line[p] != sh_line[q]);
          end
        end
      end
    end
  end

  // Release bound: an allocating miss whose last fill beat leaves yl2_mem is released in the
  // next cycle. Cycles in which the completion register is held by a full write queue or by
  // another completion, or in which a read adopts the entry, are not counted.
  bit rel_pending[N];
  int rel_cycles[N];
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < N; e++) rel_pending[e] = 1'b0;
    end else begin
      for (int e = 0; e < N; e++) begin
        if (rel_pending[e]) begin
          if (!((cmp_valid_q && !tp_cmp_ready && int'(cmp_idx_q) == e) ||
                (cmp_valid_q && int'(cmp_idx_q) != e) || (cmp_load && int'(cmp_gidx) != e) ||
                adopting[e]))
            rel_cycles[e]++;
          if (cmp_push && int'(cmp_idx_q) == e) begin
            release_within_bound : assert (rel_cycles[e] <= 1);
            if ((!gnt_q[e] || gnt_done_q[e]) && !snp_need_q[e] && !snp_wait_q[e] && !rls_need_q[e])
              release_with_completion : assert (early_release);
            rel_pending[e] = 1'b0;
          end
        end
        if (fill_arriving[e] && act_q[e] && ent_kind[e] == 2'd0 && !cmp_sent_q[e]) begin
          rel_pending[e] = 1'b1;
          rel_cycles[e]  = adopting[e] ? -1 : 0;
        end
      end
    end
  end

  // handshakes hold until taken
  rd_stable :
  assert property (ms_rd_valid && !mm_rd_ready |=> ms_rd_valid && $stable(
      ms_rd_id
  ) && $stable(
      ms_rd_line
  ));
  cmp_stable :
  assert property (ms_cmp_valid && !tp_cmp_ready |=> ms_cmp_valid && $stable(
      ms_cmp_idx
  ) && $stable(
      ms_cmp_dir
  ) && $stable(
      ms_cmp_line
  ));
  dreq_stable :
  assert property (ms_dreq_valid && !dt_ms_ready |=> ms_dreq_valid && $stable(ms_dreq_gnt_hdr));
  gntn_stable :
  assert property (ms_gntn_valid && !tp_gntn_ready |=> ms_gntn_valid && $stable(ms_gntn_hdr));
  snp_stable :
  assert property (ms_snp_valid && !sn_snp_ready |=> ms_snp_valid && $stable(
      ms_snp_idx
  ) && $stable(
      ms_snp_line
  ) && $stable(
      ms_snp_targets
  ));
  snp_has_targets :
  assert property (ms_snp_valid |-> ms_snp_targets != 8'd0);

  // a completion write reaches the array within the queue bound of the architecture
  localparam int CMP_BOUND = 25;

  generate
    for (genvar e = 0; e < N; e++) begin : g_bound
      cmp_written_in_bound :
      assert property (ms_cmp_valid && tp_cmp_ready && ms_cmp_idx == e |->
                       ##[1:CMP_BOUND] (tp_cmp_done_valid && tp_cmp_done_idx == e));
    end
  endgenerate

endmodule

bind yl2_mshr yl2_mshr_sva #(
    .SETS(SETS)
) u_mshr_sva (
    .*,
    .sh_valid(u_shadow.sh_valid),
    .sh_live (u_shadow.sh_live),
    .sh_vcam (u_shadow.sh_vcam),
    .sh_idx  (u_shadow.sh_idx),
    .sh_line (u_shadow.sh_line),
    .sh_vline(u_shadow.sh_vline),
    .sh_head (u_shadow.sh_head),
    .sh_tail (u_shadow.sh_tail)
);
