module yl2_mshr_retire_formal (
    input clk,
    input rst_n,
    input tp_alloc_go_t3,
    input [1:0] tp_alloc_kind_t3,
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
    input tp_alloc_hold_t3,
    input tp_release_valid_t3,
    input [5:0] tp_release_idx_t3,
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

    // the entry checked, fixed for the whole trace
    input [5:0] pick
);

  localparam N = 33;
  localparam [1:0] KIND_ALLOC = 2'd0;
  localparam [1:0] KIND_NOALLOC = 2'd1;
  localparam [1:0] KIND_TRANS = 2'd2;
  localparam [1:0] KIND_MAINT = 2'd3;
  localparam RETIRE_BOUND = 6;

  // lines play no part in retirement
  wire [41:0] tp_cam_line_t2 = 42'd0;
  wire [41:0] alloc_line_t3 = 42'd0;
  wire [41:0] tp_alloc_victim_line_t3 = 42'd0;
  reg [31:0] beat1_q;
  wire fill_beat = beat1_q[mm_fill_id];

  `include "yl2_mshr_formal_inst.svh"

  // sources are the eight cores and the I/O port
  always @(*) if (tp_alloc_valid_t3) assume (tp_alloc_src_t3 <= 4'd8);

  // completions, snoop results and fill beats answer only what was sent, each beat once
  reg [N-1:0] cmp_out_q;
  reg [N-1:0] snp_out_q;
  reg [31:0] rd_out_q;
  always @(*) begin
    if (tp_cmp_done_go) assume (tp_cmp_done_idx < 6'd33 && cmp_out_q[tp_cmp_done_idx]);
    if (sn_done_go) assume (sn_done_idx < 6'd33 && snp_out_q[sn_done_idx]);
    if (mm_fill_valid) assume (rd_out_q[mm_fill_id]);
  end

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

  reg [5:0] pick_q;
  always @(posedge clk) pick_q <= pick;
  always @(*) if (!first_cycle) assume (pick == pick_q);

  // the live task also follows the maintenance entry, the others a miss entry
`ifdef CHECK_LIVE
  always @(*) assume (pick <= 6'd32);
`else
  always @(*) assume (pick < 6'd32);
`endif

  // reads of the maintenance entry never exist
  wire [N-1:0] rd_out_all = {1'b0, rd_out_q};
  wire [N-1:0] beat1_all = {1'b0, beat1_q};

  // state of the chosen entry
  wire act = u_mshr.act_q[pick];
  wire gdat = u_mshr.u_ctl.ent_gdat[pick];
  wire [3:0] src = u_mshr.u_gnt.ent_src[pick];
  wire grant_pending = act && u_mshr.u_ctl.gnt_q[pick] && !u_mshr.u_ctl.gnt_done_q[pick];
  wire want_cmp = u_mshr.u_ctl.want_cmp[pick];
  wire want_take = u_mshr.u_ctl.want_take[pick];
  wire want_dreq = u_mshr.u_ctl.want_dreq[pick];
  wire want_gntn = u_mshr.u_ctl.want_gntn[pick];
  wire want_rls = u_mshr.u_ctl.want_rls[pick];
  wire want_retire = u_mshr.u_ctl.want_retire[pick];
  wire hold = u_mshr.u_ctl.hold_q[pick];
  wire held = u_mshr.u_ctl.held_q[pick];

  // waits named by the bound
  wire waiting = (grant_pending && gdat && !u_mshr.u_ctl.credit_q[pick] &&
                  (!tp_gntd_avail[src] || (ms_gntd_take && ms_gntd_dest == src))) ||
      (grant_pending && gdat && !dt_ms_ready) || (grant_pending && !gdat && !tp_gntn_ready) ||
      (act && u_mshr.u_ctl.cmp_need_q[pick] && !u_mshr.u_ctl.cmp_sent_q[pick] && !tp_cmp_ready) ||
      (act && u_mshr.u_ctl.cmp_sent_q[pick] && !u_mshr.u_ctl.cmp_done_q[pick]) || held ||
      (act && hold && gdat && !u_mshr.u_ctl.credit_q[pick] &&
       (!tp_gntd_avail[src] || (ms_gntd_take && ms_gntd_dest == src)));

  // another entry served ahead of the chosen one
  wire cmp_passed = want_cmp && u_mshr.u_ctl.cmp_load && !u_mshr.u_ctl.cmp_grant[pick];
  wire take_passed = want_take && ms_gntd_take &&
      !(u_mshr.u_ctl.take_fire && u_mshr.u_ctl.take_grant[pick]);
  wire dreq_passed = want_dreq && u_mshr.u_ctl.dreq_load && !u_mshr.u_ctl.dreq_grant[pick];
  wire gntn_passed = want_gntn && u_mshr.u_ctl.gntn_load && !u_mshr.u_ctl.gntn_grant[pick];
  wire rls_passed = want_rls && !u_mshr.u_ctl.rls_grant[pick];
  wire retire_passed = want_retire && !u_mshr.u_ctl.retire_grant[pick];
  wire passed = cmp_passed || take_passed || dreq_passed || gntn_passed || rls_passed || retire_passed;

  wire retiring = ms_retire_valid && ms_retire_idx == pick;

  // counted cycles from the last fill beat
  reg tracked_q;
  reg [5:0] count_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      count_q   <= 6'd0;
    end else if (mm_fill_valid && fill_beat && {1'b0, mm_fill_id} == pick && u_mshr.u_ctl.ent_kind[pick] != KIND_TRANS) begin
      tracked_q <= 1'b1;
      count_q   <= 6'd0;
    end else if (retiring) begin
      tracked_q <= 1'b0;
    end else if (tracked_q && !waiting && !passed && count_q != 6'h3f) begin
      count_q <= count_q + 6'd1;
    end
  end

  // Every counted cycle moves the entry one step on: the closing beat leaves the fill stage, the
  // completion is loaded, a credit is taken, the grant is loaded and then accepted, the writeback
  // is released, or the entry becomes held. An entry with a hold takes the credit of its
  // requester's replay when the grant has data. An entry whose grant has no way out never
  // retires.
  wire closing = u_mshr.u_ctl.f1_valid_q && u_mshr.u_ctl.f1_beat_q && {1'b0, u_mshr.u_ctl.f1_id_q} == pick;
  wire f1_holds = u_mshr.u_ctl.f1_valid_q && {1'b0, u_mshr.u_ctl.f1_id_q} == pick;
  wire rd_held = u_mshr.u_ctl.rd_valid_q && {1'b0, u_mshr.u_ctl.rd_id_q} == pick;
  wire [1:0] kind = u_mshr.u_ctl.ent_kind[pick];
  wire reads = kind == KIND_ALLOC || kind == KIND_NOALLOC;
  wire fill0 = u_mshr.u_ctl.fill0_q[pick];
  wire fill1 = u_mshr.u_ctl.fill1_q[pick];
  wire credit = u_mshr.u_ctl.credit_q[pick];
  wire busy = u_mshr.u_ctl.gnt_busy_q[pick];
  wire snp_idle = !u_mshr.u_ctl.snp_need_q[pick] && !u_mshr.u_ctl.snp_wait_q[pick];
  wire rd_need = u_mshr.u_ctl.rd_need_q[pick];
  wire snp_held = ms_snp_valid && ms_snp_idx == pick;
  wire dreq_holds = u_mshr.u_ctl.dreq_valid_q && u_mshr.u_ctl.dreq_idx_q == pick;
  wire gntn_holds = u_mshr.u_ctl.gntn_valid_q && u_mshr.u_ctl.gntn_idx_q == pick;
  wire stuck = grant_pending && (kind == KIND_NOALLOC || (!gdat && !credit));
  wire [2:0] grant_steps = !grant_pending ? 3'd0 : {2'b00, gdat && !credit && !busy} + {2'b00, !busy} + 3'd1;
  wire [3:0] steps_left = {3'b000, !fill1} +
      {3'b000, u_mshr.u_ctl.cmp_need_q[pick] && !u_mshr.u_ctl.cmp_sent_q[pick]} + {1'b0, grant_steps} +
      {3'b000, u_mshr.u_ctl.rls_need_q[pick]} + {3'b000, hold && !held} +
      {3'b000, hold && gdat && !credit};

  reg [5:0] free_entries;
  integer i;
  always @(*) begin
    free_entries = 6'd0;
    for (i = 0; i < 32; i = i + 1) if (!u_mshr.act_q[i]) free_entries = free_entries + 6'd1;
  end

  // facts of the chosen entry shared by the bound and the live tasks
`ifdef CHECK_FACTS
  wire cmp_held = ms_cmp_valid && ms_cmp_idx == pick;
  wire cmp_need = u_mshr.u_ctl.cmp_need_q[pick];
  wire cmp_sent = u_mshr.u_ctl.cmp_sent_q[pick];
  wire cmp_done = u_mshr.u_ctl.cmp_done_q[pick];

  always @(*) begin
    if (rst_n && !first_cycle) begin
      free_count_matches : assert (ms_free_count == free_entries);

      // reads and fills of the chosen entry against the harness records
      read_needed : assert (!act || !rd_need || (reads && !fill0 && !fill1 && !f1_holds && !rd_held &&
                                                 !rd_out_all[pick]));
      maintenance_reads_nothing : assert (!u_mshr.u_ctl.rd_need_q[32]);
      read_after_snoop : assert (!act || !reads || rd_need || snp_idle);
      beat_in_fill_stage : assert (!f1_holds || (act && reads && !rd_need && !rd_held && !fill1 &&
                                   (u_mshr.u_ctl.f1_beat_q ? fill0 && !rd_out_all[pick] :
                                    !fill0 && rd_out_all[pick] && beat1_all[pick])));
      read_in_register : assert (!rd_held || (act && reads && !rd_need && snp_idle && !fill0 && !fill1 &&
                                               !f1_holds && !rd_out_all[pick]));
      read_out : assert (!rd_out_all[pick] || (act && reads && !rd_need && snp_idle && !fill1 && !closing));
      first_beat_due : assert (!rd_out_all[pick] || beat1_all[pick] || (!fill0 && !f1_holds));
      second_beat_due : assert (!rd_out_all[pick] || !beat1_all[pick] || fill0 || (f1_holds && !u_mshr.u_ctl.f1_beat_q));
      no_read_no_beat : assert (rd_out_all[pick] || !beat1_all[pick]);
      filled_in_order : assert (!act || !fill1 || fill0);
      read_progress : assert (!act || !reads || rd_need || fill1 || rd_held || rd_out_all[pick] || f1_holds);

      // grants, snoops and completions of the chosen entry
      source_in_range : assert (!act || src <= 4'd8);
      entry_kind : assert (!act || (kind == KIND_MAINT) == (pick == 6'd32));
      noalloc_no_completion : assert (!act || kind != KIND_NOALLOC || !cmp_need);
      busy_in_register : assert (!act || !busy || (credit && u_mshr.u_ctl.gnt_q[pick] &&
                                 !u_mshr.u_ctl.gnt_done_q[pick] && kind != KIND_NOALLOC &&
                                 (gdat ? dreq_holds : gntn_holds)));
      busy_after_fill : assert (!act || !busy || (snp_idle && (!reads || (fill0 && fill1))));
      filled_no_beat : assert (!act || !reads || !fill1 || (!f1_holds && !rd_out_all[pick]));
      snoop_in_register : assert (!snp_held || (act && u_mshr.u_ctl.snp_wait_q[pick] && !snp_out_q[pick]));
      snoop_once : assert (!u_mshr.u_ctl.snp_need_q[pick] || (!u_mshr.u_ctl.snp_wait_q[pick] && !snp_held &&
                                                             !snp_out_q[pick]));
      snoop_out : assert (!snp_out_q[pick] || (act && u_mshr.u_ctl.snp_wait_q[pick]));
      snoop_waits : assert (!act || !u_mshr.u_ctl.snp_wait_q[pick] || snp_held || snp_out_q[pick]);
      dreq_register : assert (!dreq_holds || (act && busy && gdat));
      gntn_register : assert (!gntn_holds || (act && busy && !gdat));
      completion_in_register : assert (!cmp_held || (act && cmp_need && cmp_sent && !cmp_done &&
                                                    !cmp_out_q[pick]));
      completion_out : assert (!cmp_out_q[pick] || (act && cmp_need && cmp_sent && !cmp_done));
      completion_waits : assert (!act || !cmp_sent || cmp_done || cmp_held || cmp_out_q[pick]);
      completion_needed : assert (!act || cmp_need || (!cmp_sent && !cmp_done));
      completion_done_after_sent : assert (!act || !cmp_done || cmp_sent);

      // an entry with a hold has no grant of its own, and once held it waits for nothing but its
      // release
      hold_grant_idle : assert (!hold || (!u_mshr.u_ctl.gnt_done_q[pick] && !busy));
      held_when_done : assert ((!held || u_mshr.u_ctl.want_done[pick]) &&
                               (!u_mshr.u_ctl.held_q[32] || u_mshr.u_ctl.want_done[32]));
    end
  end
`endif

  // one task proves the bound, one the progress of the chosen entry and one the arbiter limits
`ifdef CHECK_BOUND
  wire held_now = ms_held_valid && ms_held_idx == pick;

  always @(*) begin
    if (rst_n && !first_cycle) begin
      retires_within_bound : assert (!(retiring && tracked_q) || count_q <= RETIRE_BOUND);
      held_within_bound : assert (!(held_now && tracked_q) || count_q <= RETIRE_BOUND);

      // the entry after its last fill beat
      tracked_entry : assert (!tracked_q || (act && reads && !rd_need && snp_idle && fill0 && !rd_out_all[pick] &&
                                             !rd_held));
      closing_counted_once : assert (!tracked_q || fill1 || (closing && count_q == 6'd0));
      steps_bound_count : assert (!tracked_q || stuck || {2'b00, count_q} + {4'b0000, steps_left} <= RETIRE_BOUND);
    end
  end

  // Counted cycles from the release of a held entry, for the chosen entry and the maintenance
  // entry. The entry requests retirement from the next cycle on, so every cycle until it is
  // chosen is a pass.
  wire [5:0] release_idx[0:1];
  assign release_idx[0] = pick;
  assign release_idx[1] = 6'd32;

  genvar r;
  for (r = 0; r < 2; r = r + 1) begin : gen_release
    wire [5:0] idx = release_idx[r];
    wire released = tp_release_valid_t3 && tp_release_idx_t3 == idx;
    wire retired = ms_retire_valid && ms_retire_idx == idx;
    wire wants = u_mshr.u_ctl.want_retire[idx];
    wire passed_by = wants && !u_mshr.u_ctl.retire_grant[idx];
    wire becomes_held = ms_held_valid && ms_held_idx == idx;
    reg tracked;
    reg [5:0] count;
    reg written;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tracked <= 1'b0;
        count   <= 6'd0;
        written <= 1'b0;
      end else begin
        if (released) begin
          tracked <= 1'b1;
          count   <= 6'd0;
        end else if (retired) begin
          tracked <= 1'b0;
        end else if (tracked && !passed_by && count != 6'h3f) begin
          count <= count + 6'd1;
        end
        if (tp_alloc_valid_t3 && ms_alloc_idx == idx) written <= 1'b0;
        else if (tp_cmp_done_go && tp_cmp_done_idx == idx) written <= 1'b1;
      end
    end

    always @(*) begin
      if (rst_n && !first_cycle) begin
        released_within_bound : assert (!(retired && tracked) || count <= RETIRE_BOUND);
        held_after_completion : assert (!becomes_held || (written && !u_mshr.u_ctl.rls_need_q[idx]));

        released_entry : assert (!tracked || (u_mshr.act_q[idx] && wants && !u_mshr.u_ctl.hold_q[idx] &&
                                              count == 6'd0));
        written_as_done : assert (written == u_mshr.u_ctl.cmp_done_q[idx]);
      end
    end
  end

  // retirements the assumptions must leave reachable
`ifdef CHECK_COVER
  always @(*) begin
    if (rst_n && !first_cycle) begin
      retires : cover (retiring && tracked_q);
      retires_after_two : cover (retiring && tracked_q && count_q >= 6'd2);
      retires_after_three : cover (retiring && tracked_q && count_q >= 6'd3);
      held_after_fill : cover (held_now && tracked_q);
      retires_after_release : cover (gen_release[0].retired && gen_release[0].tracked);
      maintenance_retires_after_release : cover (gen_release[1].retired && gen_release[1].tracked);
    end
  end
`endif
`endif


`include "yl2_mshr_live_formal.svh"

  // passes at each round-robin arbiter
`ifdef CHECK_LIMITS
  wire check = rst_n && !first_cycle;

  yl2_rr_limit_formal u_cmp_limit (
      .clk          (clk),
      .rst_n        (rst_n),
      .check        (check),
      .pick         (pick),
      .waiting      (want_cmp),
      .advance      (u_mshr.u_ctl.cmp_load),
      .granted      (u_mshr.u_ctl.cmp_grant[pick]),
      .priority_mask(u_mshr.u_ctl.u_cmp_arb.priority_mask)
  );

  yl2_rr_limit_formal u_take_limit (
      .clk          (clk),
      .rst_n        (rst_n),
      .check        (check),
      .pick         (pick),
      .waiting      (want_take),
      .advance      (u_mshr.u_ctl.take_fire),
      .granted      (u_mshr.u_ctl.take_grant[pick]),
      .priority_mask(u_mshr.u_ctl.u_take_arb.priority_mask)
  );

  yl2_rr_limit_formal u_dreq_limit (
      .clk          (clk),
      .rst_n        (rst_n),
      .check        (check),
      .pick         (pick),
      .waiting      (want_dreq),
      .advance      (u_mshr.u_ctl.dreq_load),
      .granted      (u_mshr.u_ctl.dreq_grant[pick]),
      .priority_mask(u_mshr.u_ctl.u_dreq_arb.priority_mask)
  );

  yl2_rr_limit_formal u_gntn_limit (
      .clk          (clk),
      .rst_n        (rst_n),
      .check        (check),
      .pick         (pick),
      .waiting      (want_gntn),
      .advance      (u_mshr.u_ctl.gntn_load),
      .granted      (u_mshr.u_ctl.gntn_grant[pick]),
      .priority_mask(u_mshr.u_ctl.u_gntn_arb.priority_mask)
  );

  yl2_rr_limit_formal u_rls_limit (
      .clk          (clk),
      .rst_n        (rst_n),
      .check        (check),
      .pick         (pick),
      .waiting      (want_rls),
      .advance      (u_mshr.u_ctl.rls_any),
      .granted      (u_mshr.u_ctl.rls_grant[pick]),
      .priority_mask(u_mshr.u_ctl.u_rls_arb.priority_mask)
  );

  yl2_rr_limit_formal u_retire_limit (
      .clk          (clk),
      .rst_n        (rst_n),
      .check        (check),
      .pick         (pick),
      .waiting      (want_retire),
      .advance      (u_mshr.u_ctl.retire_any),
      .granted      (u_mshr.u_ctl.retire_grant[pick]),
      .priority_mask(u_mshr.u_ctl.u_retire_arb.priority_mask)
  );
`endif

endmodule
