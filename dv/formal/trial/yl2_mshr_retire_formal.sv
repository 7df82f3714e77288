module yl2_mshr_retire_formal (
    input clk,
    input rst_n,
    input tp_alloc_go_t3,
    input [1:0] tp_alloc_kind_t3,
    input [41:0] tp_alloc_line_t3,
    input [3:0] tp_alloc_way_t3,
    input [3:0] tp_alloc_src_t3,
    input [3:0] tp_alloc_opcode_t3,
    input [1:0] tp_alloc_gnt_state_t3,
    input tp_alloc_gnt_data_t3,
    input tp_alloc_gnt_t3,
    input tp_alloc_credit_t3,
    input [14:0] tp_alloc_dir_t3,
    input [7:0] tp_alloc_snp_targets_t3,
    input tp_alloc_victim_t3,
    input [14:0] tp_alloc_victim_dir_t3,
    input tp_alloc_wb_t3,
    input tp_cmp_ready,
    input tp_cmp_done_go,
    input [5:0] tp_cmp_done_idx,
    input [8:0] tp_gntd_avail,
    input tp_gntn_ready,
    input mm_rd_ready,
    input mm_fill_valid,
    input [4:0] mm_fill_id,
    input dt_ms_ready,
    input sn_snp_ready,
    input sn_done_go,
    input [5:0] sn_done_idx,
    input [7:0] sn_done_kept,
    input sn_done_data,
    input [4:0] pick
);

  localparam N = 33;
  localparam [1:0] KIND_TRANS = 2'd2;
  localparam [1:0] KIND_MAINT = 2'd3;
  localparam RETIRE_BOUND = 24;

  reg first_cycle = 1'b1;
  always @(posedge clk) first_cycle <= 1'b0;
  always @(*) begin
    if (first_cycle) assume (!rst_n);
    else assume (rst_n);
  end

  wire [5:0] ms_free_count;
  wire ms_maint_free;
  wire [5:0] ms_alloc_idx;
  wire ms_retire_valid;
  wire [5:0] ms_retire_idx;
  wire ms_cmp_valid;
  wire [5:0] ms_cmp_idx;
  wire ms_rd_valid;
  wire [4:0] ms_rd_id;
  wire ms_snp_valid;
  wire [5:0] ms_snp_idx;
  wire ms_gntd_take;
  wire [3:0] ms_gntd_dest;
  wire ms_cam_hit_t2;
  wire tp_alloc_valid_t3 = tp_alloc_go_t3;

  always @(*) begin
    if (tp_alloc_valid_t3) begin
      if (tp_alloc_kind_t3 == KIND_MAINT) assume (ms_maint_free);
      else assume (ms_free_count != 6'd0);
    end
  end

  // completions, snoop results and fill beats answer only what was sent, each beat once
  reg [N-1:0] cmp_out_q;
  reg [N-1:0] snp_out_q;
  reg [31:0] rd_out_q;
  reg [31:0] beat1_q;
  always @(*) begin
    if (tp_cmp_done_go) assume (tp_cmp_done_idx < 6'd33 && cmp_out_q[tp_cmp_done_idx]);
    if (sn_done_go) assume (sn_done_idx < 6'd33 && snp_out_q[sn_done_idx]);
    if (mm_fill_valid) assume (rd_out_q[mm_fill_id]);
  end
  wire fill_beat = beat1_q[mm_fill_id];
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_out_q <= {N{1'b0}};
      snp_out_q <= {N{1'b0}};
      rd_out_q  <= 32'd0;
      beat1_q   <= 32'd0;
    end else begin
      for (e = 0; e < N; e = e + 1) begin
        if (tp_cmp_done_go && tp_cmp_done_idx == e) cmp_out_q[e] <= 1'b0;
        if (ms_cmp_valid && tp_cmp_ready && ms_cmp_idx == e) cmp_out_q[e] <= 1'b1;
        if (sn_done_go && sn_done_idx == e) snp_out_q[e] <= 1'b0;
        if (ms_snp_valid && sn_snp_ready && ms_snp_idx == e) snp_out_q[e] <= 1'b1;
        if (tp_alloc_valid_t3 && ms_alloc_idx == e) begin
          cmp_out_q[e] <= 1'b0;
          snp_out_q[e] <= 1'b0;
        end
      end
      for (e = 0; e < 32; e = e + 1) begin
        if (ms_rd_valid && mm_rd_ready && ms_rd_id == e) rd_out_q[e] <= 1'b1;
        if (mm_fill_valid && mm_fill_id == e) begin
          beat1_q[e] <= !beat1_q[e];
          if (beat1_q[e]) rd_out_q[e] <= 1'b0;
        end
      end
    end
  end

  yl2_mshr #(
      .SETS(32)
  ) u_mshr (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tp_cam_line_t2         (42'd0),
      .tp_cam_set_t2          (5'd0),
      .ms_cam_hit_t2          (ms_cam_hit_t2),
      .ms_cam_idx_t2          (),
      .ms_cam_victim_t2       (),
      .ms_cam_mergeable_t2    (),
      .ms_cam_adopt_t2        (),
      .ms_set_ways_t2         (),
      .ms_free_count          (ms_free_count),
      .ms_maint_free          (ms_maint_free),
      .tp_alloc_valid_t3      (tp_alloc_valid_t3),
      .tp_alloc_kind_t3       (tp_alloc_kind_t3),
      .tp_alloc_line_t3       (tp_alloc_line_t3),
      .tp_alloc_set_t3        (5'd0),
      .tp_alloc_way_t3        (tp_alloc_way_t3),
      .tp_alloc_src_t3        (tp_alloc_src_t3),
      .tp_alloc_opcode_t3     (tp_alloc_opcode_t3),
      .tp_alloc_gnt_state_t3  (tp_alloc_gnt_state_t3),
      .tp_alloc_gnt_data_t3   (tp_alloc_gnt_data_t3),
      .tp_alloc_gnt_t3        (tp_alloc_gnt_t3),
      .tp_alloc_credit_t3     (tp_alloc_credit_t3),
      .tp_alloc_dir_t3        (tp_alloc_dir_t3),
      .tp_alloc_snp_targets_t3(tp_alloc_snp_targets_t3),
      .tp_alloc_snp_opcode_t3 (1'b0),
      .tp_alloc_victim_t3     (tp_alloc_victim_t3),
      .tp_alloc_victim_line_t3(42'd0),
      .tp_alloc_victim_dir_t3 (tp_alloc_victim_dir_t3),
      .tp_alloc_wb_t3         (tp_alloc_wb_t3),
      .tp_alloc_wb_idx_t3     (4'd0),
      .ms_alloc_idx           (ms_alloc_idx),
      .tp_merge_valid_t3      (1'b0),
      .tp_merge_idx_t3        (6'd0),
      .tp_merge_adopt_t3      (1'b0),
      .ms_retire_valid        (ms_retire_valid),
      .ms_retire_idx          (ms_retire_idx),
      .ms_retire_set          (),
      .ms_cmp_valid           (ms_cmp_valid),
      .tp_cmp_ready           (tp_cmp_ready),
      .ms_cmp_idx             (ms_cmp_idx),
      .ms_cmp_set             (),
      .ms_cmp_way             (),
      .ms_cmp_tag_we          (),
      .ms_cmp_tag_valid       (),
      .ms_cmp_line            (),
      .ms_cmp_dir             (),
      .tp_cmp_done_valid      (tp_cmp_done_go),
      .tp_cmp_done_idx        (tp_cmp_done_idx),
      .tp_gntd_avail          (tp_gntd_avail),
      .tp_gntn_avail          (9'h1ff),
      .ms_gntd_take           (ms_gntd_take),
      .ms_gntd_dest           (ms_gntd_dest),
      .ms_gntn_valid          (),
      .tp_gntn_ready          (tp_gntn_ready),
      .ms_gntn_hdr            (),
      .ms_rd_valid            (ms_rd_valid),
      .mm_rd_ready            (mm_rd_ready),
      .ms_rd_id               (ms_rd_id),
      .ms_rd_line             (),
      .mm_fill_valid          (mm_fill_valid),
      .mm_fill_id             (mm_fill_id),
      .mm_fill_beat           (fill_beat),
      .mm_fill_data           (256'd0),
      .mm_fill_poison         (1'b0),
      .ms_wb_release_valid    (),
      .ms_wb_release_idx      (),
      .ms_fill_valid          (),
      .ms_fill_set            (),
      .ms_fill_way            (),
      .ms_fill_beat           (),
      .ms_fill_data           (),
      .ms_fill_poison         (),
      .ms_fill_write          (),
      .ms_fill_forward        (),
      .ms_fill_gnt_hdr        (),
      .ms_dreq_valid          (),
      .dt_ms_ready            (dt_ms_ready),
      .ms_dreq_set            (),
      .ms_dreq_way            (),
      .ms_dreq_gnt_hdr        (),
      .ms_snp_valid           (ms_snp_valid),
      .sn_snp_ready           (sn_snp_ready),
      .ms_snp_idx             (ms_snp_idx),
      .ms_snp_line            (),
      .ms_snp_targets         (),
      .ms_snp_opcode          (),
      .ms_snp_data            (),
      .ms_snp_to_wb           (),
      .ms_snp_wb_idx          (),
      .ms_snp_set             (),
      .ms_snp_way             (),
      .ms_snp_forward         (),
      .ms_snp_gnt_hdr         (),
      .sn_done_valid          (sn_done_go),
      .sn_done_idx            (sn_done_idx),
      .sn_done_kept           (sn_done_kept),
      .sn_done_data           (sn_done_data),
      .bk_mshr_busy           ()
  );

  // Retirement bound of the chosen entry, counted from its last fill beat. Cycles in which it
  // waits for a grant credit, the data array, the dataless grant lane, space in the completion
  // write queue or its completion in the queue are not counted.
  reg [4:0] pick_q;
  always @(posedge clk) pick_q <= pick;
  always @(*) if (!first_cycle) assume (pick == pick_q);

  wire act = u_mshr.act_q[pick];
  wire gdat = u_mshr.ent_gdat[pick];
  wire [3:0] src = u_mshr.ent_src[pick];
  wire grant_pending = act && u_mshr.gnt_q[pick] && !u_mshr.gnt_done_q[pick];
  wire waiting = (grant_pending && gdat && !u_mshr.credit_q[pick] &&
                  (!tp_gntd_avail[src] || (ms_gntd_take && ms_gntd_dest == src))) ||
      (grant_pending && gdat && !dt_ms_ready) || (grant_pending && !gdat && !tp_gntn_ready) ||
      (act && u_mshr.cmp_need_q[pick] && !u_mshr.cmp_sent_q[pick] && !tp_cmp_ready) ||
      (act && u_mshr.cmp_sent_q[pick] && !u_mshr.cmp_done_q[pick]);
  wire retiring = ms_retire_valid && ms_retire_idx == {1'b0, pick};

  reg tracked_q;
  reg [5:0] count_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      count_q   <= 6'd0;
    end else if (mm_fill_valid && fill_beat && mm_fill_id == pick && u_mshr.ent_kind[pick] != KIND_TRANS) begin
      tracked_q <= 1'b1;
      count_q   <= 6'd0;
    end else if (retiring) begin
      tracked_q <= 1'b0;
    end else if (tracked_q && !waiting && count_q != 6'h3f) begin
      count_q <= count_q + 6'd1;
    end
  end

  always @(*) begin
    if (rst_n && !first_cycle) retires_within_bound : assert (!(retiring && tracked_q) || count_q <= RETIRE_BOUND);
  end

endmodule
