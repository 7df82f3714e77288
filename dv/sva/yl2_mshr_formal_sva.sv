module yl2_mshr_formal_sva (
    input logic clk,
    input logic rst_n,
    input logic [32:0] act_q,
    input logic [32:0] vcam_q,
    input logic [20:0] ent_line_lo[0:32],
    input logic [20:0] ent_line_hi[0:32],
    input logic [20:0] ent_vline_lo[0:32],
    input logic [20:0] ent_vline_hi[0:32],
    input logic [1:0] ent_kind[0:32],
    input logic [3:0] ent_src[0:32],
    input logic [32:0] ent_gdat,
    input logic [32:0] gnt_q,
    input logic [32:0] gnt_done_q,
    input logic [32:0] credit_q,
    input logic [32:0] cmp_need_q,
    input logic [32:0] cmp_sent_q,
    input logic [32:0] cmp_done_q,
    input logic [5:0] free_q,
    input logic [41:0] tp_cam_line_t2,
    input logic ms_cam_hit_t2,
    input logic tp_alloc_valid_t3,
    input logic [5:0] ms_alloc_idx,
    input logic mm_fill_valid,
    input logic [4:0] mm_fill_id,
    input logic mm_fill_beat,
    input logic ms_retire_valid,
    input logic [5:0] ms_retire_idx,
    input logic [8:0] tp_gntd_avail,
    input logic ms_gntd_take,
    input logic [3:0] ms_gntd_dest,
    input logic dt_ms_ready,
    input logic tp_gntn_ready,
    input logic tp_cmp_ready
);

  localparam int N = 33;
  localparam int MISSES = 32;
  localparam logic [1:0] KIND_TRANS = 2'd2;
  localparam int RETIRE_BOUND = 24;

  // lines joined from the two slices of the line fields
  logic [41:0] ent_line [0:32];
  logic [41:0] ent_vline[0:32];
  always_comb begin
    for (int i = 0; i < 33; i++) begin
      ent_line[i]  = {ent_line_hi[i], ent_line_lo[i]};
      ent_vline[i] = {ent_vline_hi[i], ent_vline_lo[i]};
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // no two entries hold one line, victim lines counted until their completion
  logic duplicate;
  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (act_q[i] && vcam_q[i] && ent_line[i] == ent_vline[i]) duplicate = 1'b1;
      for (int j = i + 1; j < N; j++) begin
        if (act_q[i] && act_q[j]) begin
          if (ent_line[i] == ent_line[j]) duplicate = 1'b1;
          if (vcam_q[j] && ent_line[i] == ent_vline[j]) duplicate = 1'b1;
          if (vcam_q[i] && ent_vline[i] == ent_line[j]) duplicate = 1'b1;
          if (vcam_q[i] && vcam_q[j] && ent_vline[i] == ent_vline[j]) duplicate = 1'b1;
        end
      end
    end
  end

  one_entry_per_line :
  assert property (!duplicate);

  // the free count covers the miss entries, not the maintenance entry
  logic [5:0] free_entries;
  always_comb begin
    free_entries = '0;
    for (int i = 0; i < MISSES; i++) free_entries += 6'(!act_q[i]);
  end

  free_count_matches :
  assert property (free_q == free_entries);

  // a line that missed the cam is held in the next cycle only by the entry allocated meanwhile
  logic cam_hit_q;
  logic [41:0] cam_line_q;
  logic [N-1:0] alloc_q;
  logic [N-1:0] holders;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cam_hit_q <= 1'b1;
      alloc_q   <= '0;
    end else begin
      cam_hit_q <= ms_cam_hit_t2;
      alloc_q   <= tp_alloc_valid_t3 ? N'(1) << ms_alloc_idx : '0;
    end
  end

  always_ff @(posedge clk) cam_line_q <= tp_cam_line_t2;

  always_comb begin
    for (int i = 0; i < N; i++)
      holders[i] = act_q[i] && (ent_line[i] == cam_line_q || (vcam_q[i] && ent_vline[i] == cam_line_q));
  end

  miss_seen_next_cycle :
  assert property (!cam_hit_q |-> (holders & ~alloc_q) == '0);

  // Retirement bound, counted from the last fill beat at the unit's port. Cycles in which the
  // entry waits for a grant credit, the data array, the dataless grant lane, space in the
  // completion write queue or its completion in the queue are not counted.
  for (genvar e = 0; e < MISSES; e++) begin : gen_entry
    logic tracked_q;
    logic [7:0] count_q;
    logic grant_pending;
    logic waiting;
    logic retiring;

    assign grant_pending = act_q[e] && gnt_q[e] && !gnt_done_q[e];
    assign waiting = (grant_pending && ent_gdat[e] && !credit_q[e] &&
                      (!tp_gntd_avail[ent_src[e]] || (ms_gntd_take && ms_gntd_dest == ent_src[e]))) ||
        (grant_pending && ent_gdat[e] && !dt_ms_ready) ||
        (grant_pending && !ent_gdat[e] && !tp_gntn_ready) ||
        (act_q[e] && cmp_need_q[e] && !cmp_sent_q[e] && !tp_cmp_ready) ||
        (act_q[e] && cmp_sent_q[e] && !cmp_done_q[e]);
    assign retiring = ms_retire_valid && ms_retire_idx == 6'(e);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tracked_q <= 1'b0;
        count_q   <= '0;
      end else if (mm_fill_valid && mm_fill_beat && mm_fill_id == 5'(e) && ent_kind[e] != KIND_TRANS) begin
        tracked_q <= 1'b1;
        count_q   <= '0;
      end else if (retiring) begin
        tracked_q <= 1'b0;
      end else if (tracked_q && !waiting && count_q != 8'hff) begin
        count_q <= count_q + 8'd1;
      end
    end

    retires_within_bound :
    assert property (retiring && tracked_q |-> int'(count_q) <= RETIRE_BOUND);
  end

endmodule

// entry state is read inside the sub-units
bind yl2_mshr yl2_mshr_formal_sva u_mshr_formal_sva (
    .*,
    .ent_line_lo (u_line_lo.ent_line),
    .ent_line_hi (u_line_hi.ent_line),
    .ent_vline_lo(u_line_lo.ent_vline),
    .ent_vline_hi(u_line_hi.ent_vline),
    .ent_kind    (u_ctl.ent_kind),
    .ent_src     (u_gnt.ent_src),
    .ent_gdat    (u_ctl.ent_gdat),
    .gnt_q       (u_ctl.gnt_q),
    .gnt_done_q  (u_ctl.gnt_done_q),
    .credit_q    (u_ctl.credit_q),
    .cmp_need_q  (u_ctl.cmp_need_q),
    .cmp_sent_q  (u_ctl.cmp_sent_q),
    .cmp_done_q  (u_ctl.cmp_done_q),
    .free_q      (u_ctl.free_q)
);
