`ifdef CHECK_LIVE
  // environment bounds in cycles
  localparam RD_REFUSAL_BOUND = 8;
  localparam FILL_BOUND = 64;
  localparam SNP_REFUSAL_BOUND = 8;
  localparam SNP_DONE_BOUND = 64;
  localparam CMP_REFUSAL_BOUND = 25;
  localparam CMP_DONE_BOUND = 25;
  localparam DATA_REFUSAL_BOUND = 8;
  localparam GNTN_REFUSAL_BOUND = 6;
  localparam CREDIT_BOUND = 32;
  localparam RELEASE_BOUND = 128;

  wire check = rst_n && !first_cycle;
  wire start = tp_alloc_valid_t3 && ms_alloc_idx == pick;

  // A read without allocation and a grant without data cannot take a credit after allocation, so
  // the tag pipeline hands them the requester's credit. The maintenance entry has no grant.
  // yl2_tagpipe_sva asserts the same.
  always @(*) begin
    if (tp_alloc_valid_t3 && tp_alloc_gnt_t3) begin
      assume (tp_alloc_kind_t3 != KIND_MAINT);
      if (tp_alloc_kind_t3 == KIND_NOALLOC) assume (tp_alloc_gnt_data_t3 && tp_alloc_credit_t3);
      if (!tp_alloc_gnt_data_t3) assume (tp_alloc_credit_t3);
    end
  end

  // registers refused for a bounded run
  reg [7:0] rd_run_q;
  reg [7:0] snp_run_q;
  reg [7:0] cmp_run_q;
  reg [7:0] data_run_q;
  reg [7:0] gntn_run_q;

  // answers to the chosen entry and its credit
  reg [7:0] fill_age_q;
  reg [7:0] snp_age_q;
  reg [7:0] cmp_age_q;
  reg [7:0] credit_run_q;
  reg [7:0] held_age_q;

  wire snp_need = u_mshr.u_ctl.snp_need_q[pick];
  wire gnt_done = u_mshr.u_ctl.gnt_done_q[pick];
  wire rd_refused = u_mshr.u_ctl.rd_valid_q && !mm_rd_ready;
  wire snp_refused = ms_snp_valid && !sn_snp_ready;
  wire cmp_refused = ms_cmp_valid && !tp_cmp_ready;
  wire data_refused = u_mshr.u_ctl.dreq_valid_q && !dt_ms_ready;
  wire gntn_refused = u_mshr.u_ctl.gntn_valid_q && !tp_gntn_ready;
  wire fill_last = mm_fill_valid && {1'b0, mm_fill_id} == pick && beat1_all[pick];
  wire snp_answer = sn_done_go && sn_done_idx == pick;
  wire cmp_answer = tp_cmp_done_go && tp_cmp_done_idx == pick;
  wire take_pending = u_mshr.u_ctl.credit_wait[pick];
  wire release_answer = tp_release_valid_t3 && tp_release_idx_t3 == pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_run_q     <= 8'd0;
      snp_run_q    <= 8'd0;
      cmp_run_q    <= 8'd0;
      data_run_q   <= 8'd0;
      gntn_run_q   <= 8'd0;
      fill_age_q   <= 8'd0;
      snp_age_q    <= 8'd0;
      cmp_age_q    <= 8'd0;
      credit_run_q <= 8'd0;
      held_age_q   <= 8'd0;
    end else begin
      rd_run_q     <= rd_refused ? rd_run_q + 8'd1 : 8'd0;
      snp_run_q    <= snp_refused ? snp_run_q + 8'd1 : 8'd0;
      cmp_run_q    <= cmp_refused ? cmp_run_q + 8'd1 : 8'd0;
      data_run_q   <= data_refused ? data_run_q + 8'd1 : 8'd0;
      gntn_run_q   <= gntn_refused ? gntn_run_q + 8'd1 : 8'd0;
      fill_age_q   <= rd_out_all[pick] && !fill_last ? fill_age_q + 8'd1 : 8'd0;
      snp_age_q    <= snp_out_q[pick] && !snp_answer ? snp_age_q + 8'd1 : 8'd0;
      cmp_age_q    <= cmp_out_q[pick] && !cmp_answer ? cmp_age_q + 8'd1 : 8'd0;
      credit_run_q <= take_pending && !tp_gntd_avail[src] ? credit_run_q + 8'd1 : 8'd0;
      held_age_q   <= held_seen_q[pick] && !release_answer ? held_age_q + 8'd1 : 8'd0;
    end
  end

  // The memory, the snoop unit, the write queue, the data array, the dataless grant lane, the
  // cores and the held entry's requester answer within these bounds. The unit holds none of
  // them, and the lookup pipeline asserts the dataless lane's and the completion write's.
  always @(*) begin
    assume (!rd_refused || rd_run_q < RD_REFUSAL_BOUND);
    assume (!snp_refused || snp_run_q < SNP_REFUSAL_BOUND);
    assume (!cmp_refused || cmp_run_q < CMP_REFUSAL_BOUND);
    assume (!data_refused || data_run_q < DATA_REFUSAL_BOUND);
    assume (!gntn_refused || gntn_run_q < GNTN_REFUSAL_BOUND);
    assume (!rd_out_all[pick] || fill_age_q < FILL_BOUND || fill_last);
    assume (!snp_out_q[pick] || snp_age_q < SNP_DONE_BOUND || snp_answer);
    assume (!cmp_out_q[pick] || cmp_age_q < CMP_DONE_BOUND || cmp_answer);
    assume (!take_pending || tp_gntd_avail[src] || credit_run_q < CREDIT_BOUND);
    assume (!held_seen_q[pick] || held_age_q < RELEASE_BOUND || release_answer);
  end

  // A destination that an entry waits on keeps its free credit until the unit takes it, because
  // T0 takes none of its credits meanwhile. yl2_tagpipe_sva asserts the same.
  reg [8:0] kept_q;
  integer d;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) kept_q <= 9'd0;
    else
      for (d = 0; d < 9; d = d + 1)
        kept_q[d] <= tp_gntd_avail[d] && ms_gntd_wait[d] && !(ms_gntd_take && ms_gntd_dest == d);
  end
  always @(*) begin
    for (d = 0; d < 9; d = d + 1) if (kept_q[d]) assume (tp_gntd_avail[d]);
  end

  // pass counts of the arbiters the chosen entry waits at
  yl2_rr_limit_formal u_snp_limit (
      .clk          (clk),
      .rst_n        (rst_n),
      .check        (check),
      .pick         (pick),
      .waiting      (u_mshr.u_ctl.want_snp[pick]),
      .advance      (u_mshr.u_ctl.snp_load),
      .granted      (u_mshr.u_ctl.snp_grant[pick]),
      .priority_mask(u_mshr.u_ctl.u_snp_arb.priority_mask)
  );

  yl2_rr_limit_formal u_rd_limit (
      .clk          (clk),
      .rst_n        (rst_n),
      .check        (check),
      .pick         (pick),
      .waiting      (u_mshr.u_ctl.want_rd[pick]),
      .advance      (u_mshr.u_ctl.rd_load),
      .granted      (u_mshr.u_ctl.rd_grant[pick]),
      .priority_mask(u_mshr.u_ctl.u_rd_arb.priority_mask)
  );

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

  // Credit take of the chosen entry. Once it waits, T0 takes no credit of its destination and
  // chooses no new request that needs one, so the destination's credits go to the other entries
  // that already need one and to at most three allocated by lookups past T0. Each credit taken by
  // another entry starts a new episode, in which the credit is free after at most CREDIT_BOUND
  // cycles and the take arbiter passes the entry at most 32 times, each pass after at most four
  // cycles in which the fill stage takes the credit.
  localparam FIRST_RUN_BOUND = 4;
  localparam TAKE_EPISODE = CREDIT_BOUND + 5 * 32 + 6;
  localparam TAKE_BOUND = 35 * TAKE_EPISODE;

  // An allocation that needs a data credit, for its grant or for its requester's replay, was chosen
  // at T0 three cycles earlier, which waits for its destination to be free of waiting entries.
  // yl2_tagpipe_sva asserts the same.
  reg [8:0] wait_h1_q;
  reg [8:0] wait_h2_q;
  reg [8:0] wait_h3_q;
  always @(*) begin
    if (tp_alloc_valid_t3 && (tp_alloc_gnt_t3 || tp_alloc_hold_t3) && tp_alloc_gnt_data_t3 &&
        !tp_alloc_credit_t3)
      assume (!wait_h3_q[tp_alloc_src_t3]);
  end

  // A first beat holds one of the four fill buffer credits of the memory master until its second
  // beat has passed, so no five cycles in a row carry first beats. yl2_mshr_formal_sva asserts it.
  wire port_first = mm_fill_valid && !fill_beat;
  wire f1_first_beat = u_mshr.u_ctl.f1_valid_q && !u_mshr.u_ctl.f1_beat_q;
  reg [2:0] port_run_q;
  reg [2:0] f1_run_q;
  always @(*) assume (!port_first || port_run_q < FIRST_RUN_BOUND);

  wire [5:0] taker = u_mshr.u_ctl.f1_take ? {1'b0, u_mshr.u_ctl.f1_id_q} : u_mshr.u_ctl.take_gidx;
  wire other_take = take_pending && ms_gntd_take && ms_gntd_dest == src && taker != pick;
  wire late_alloc = take_pending && tp_alloc_valid_t3 && (tp_alloc_gnt_t3 || tp_alloc_hold_t3) &&
      tp_alloc_gnt_data_t3 && !tp_alloc_credit_t3 && tp_alloc_src_t3 == src;
  wire credit_free = tp_gntd_avail[src];

  // other entries that can still take a credit of the destination
  reg [5:0] needers;
  integer n;
  always @(*) begin
    needers = 6'd0;
    for (n = 0; n < 32; n = n + 1) begin
      if (n != pick && u_mshr.act_q[n] && (u_mshr.u_ctl.gnt_q[n] || u_mshr.u_ctl.hold_q[n]) &&
          u_mshr.u_ctl.ent_gdat[n] &&
          !u_mshr.u_ctl.credit_q[n] && !u_mshr.u_ctl.gnt_done_q[n] && u_mshr.u_gnt.ent_src[n] == src)
        needers = needers + 6'd1;
    end
  end

  reg [13:0] take_elapsed;
  reg [5:0] taken_q;
  reg [2:0] late_q;
  reg [9:0] episode_q;
  reg [7:0] low_q;
  reg high_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_h1_q      <= 9'd0;
      wait_h2_q      <= 9'd0;
      wait_h3_q      <= 9'd0;
      port_run_q     <= 3'd0;
      f1_run_q       <= 3'd0;
      take_elapsed   <= 14'd0;
      taken_q        <= 6'd0;
      late_q         <= 3'd0;
      episode_q      <= 10'd0;
      low_q          <= 8'd0;
      high_seen_q    <= 1'b0;
    end else begin
      wait_h1_q  <= ms_gntd_wait;
      wait_h2_q  <= wait_h1_q;
      wait_h3_q  <= wait_h2_q;
      port_run_q <= port_first ? port_run_q + 3'd1 : 3'd0;
      f1_run_q   <= f1_first_beat ? f1_run_q + 3'd1 : 3'd0;
      if (start) begin
        take_elapsed <= 14'd0;
        taken_q      <= 6'd0;
        late_q       <= 3'd0;
        episode_q    <= 10'd0;
        low_q        <= 8'd0;
        high_seen_q  <= 1'b0;
      end else if (take_pending) begin
        if (take_elapsed != 14'h3fff) take_elapsed <= take_elapsed + 14'd1;
        if (late_alloc) late_q <= late_q + 3'd1;
        if (other_take) begin
          taken_q     <= taken_q + 6'd1;
          episode_q   <= 10'd0;
          low_q       <= 8'd0;
          high_seen_q <= 1'b0;
        end else begin
          if (episode_q != 10'h3ff) episode_q <= episode_q + 10'd1;
          if (!credit_free) low_q <= low_q + 8'd1;
          high_seen_q <= high_seen_q || credit_free;
        end
      end else begin
        taken_q     <= 6'd0;
        late_q      <= 3'd0;
        episode_q   <= 10'd0;
        low_q       <= 8'd0;
        high_seen_q <= 1'b0;
      end
    end
  end

  wire [15:0] take_rank = TAKE_EPISODE * {10'd0, taken_q} + {6'd0, episode_q};
  wire [11:0] episode_rank = {4'd0, low_q} + 12'd5 * {6'd0, u_take_limit.passed_q} + {9'd0, f1_run_q};

  always @(*) begin
    if (check) begin
      take_within_bound : assert (take_elapsed <= TAKE_BOUND);
      take_once : assert (take_pending || credit || gnt_done || (!u_mshr.u_ctl.gnt_q[pick] && !hold) ||
                          take_elapsed == 14'd0);
      take_ranked : assert (!take_pending || {2'b00, take_elapsed} <= take_rank);
      episode_ranked : assert (!take_pending || {2'b00, episode_q} <= episode_rank);
      episode_low : assert (!take_pending || high_seen_q || (episode_q == {2'b00, low_q} && low_q == credit_run_q));
      episode_credit_kept : assert (!take_pending || !high_seen_q || credit_free);
      episode_low_bound : assert (low_q <= CREDIT_BOUND);
      credits_to_others : assert (!take_pending || {1'b0, taken_q} + {1'b0, needers} <= 7'd31 + {4'd0, late_q});
      late_allocations : assert (!take_pending || (late_q <= 3'd3 && {11'd0, late_q} <= take_elapsed));
      waited_one : assert (!take_pending || take_elapsed < 14'd1 || wait_h1_q[src]);
      waited_two : assert (!take_pending || take_elapsed < 14'd2 || wait_h2_q[src]);
      waited_three : assert (!take_pending || take_elapsed < 14'd3 || wait_h3_q[src]);
      first_run_delayed : assert (port_run_q == (f1_first_beat ? f1_run_q + 3'd1 : 3'd0));
      first_run_bound : assert (port_run_q <= FIRST_RUN_BOUND && f1_run_q <= FIRST_RUN_BOUND);
    end
  end

  // fill beats of every read against the harness records
  genvar r;
  for (r = 0; r < 32; r = r + 1) begin : gen_read
    wire f1_here = u_mshr.u_ctl.f1_valid_q && u_mshr.u_ctl.f1_id_q == r;
    wire rd_here = u_mshr.u_ctl.rd_valid_q && u_mshr.u_ctl.rd_id_q == r;
    wire live = u_mshr.act_q[r] && (u_mshr.u_ctl.ent_kind[r] == KIND_ALLOC || u_mshr.u_ctl.ent_kind[r] == KIND_NOALLOC);
    wire need = u_mshr.u_ctl.rd_need_q[r];
    wire got0 = u_mshr.u_ctl.fill0_q[r];
    wire got1 = u_mshr.u_ctl.fill1_q[r];

    always @(*) begin
      if (check) begin
        beat_after_read : assert (!beat1_q[r] || rd_out_q[r]);
        read_out_live : assert (!rd_out_q[r] || (live && !need && !got1 && !rd_here));
        second_beat_ready : assert (!rd_out_q[r] || !beat1_q[r] || got0 || (f1_here && !u_mshr.u_ctl.f1_beat_q));
        first_beat_ready : assert (!rd_out_q[r] || beat1_q[r] || (!got0 && !f1_here));
        fill_stage_live : assert (!f1_here || (live && !need && !got1 && !rd_here &&
                                  (u_mshr.u_ctl.f1_beat_q ? got0 && !rd_out_q[r] :
                                   !got0 && rd_out_q[r] && beat1_q[r])));
        read_register_live : assert (!rd_here || (live && !need && !got0 && !got1 && !rd_out_q[r]));
        read_need_fresh : assert (!u_mshr.act_q[r] || !need || (live && !got0 && !got1 && !rd_out_q[r]));
        fill_ordered : assert (!u_mshr.act_q[r] || !got1 || got0);
      end
    end
  end

  // steps of the chosen entry, each pending for a bounded number of cycles
  wire [11:0] snp_req_elapsed;
  wire [11:0] snp_held_elapsed;
  wire [11:0] snp_out_elapsed;
  wire [11:0] rd_req_elapsed;
  wire [11:0] rd_held_elapsed;
  wire [11:0] fill_elapsed;
  wire [11:0] close_elapsed;
  wire [11:0] cmp_req_elapsed;
  wire [11:0] cmp_held_elapsed;
  wire [11:0] cmp_out_elapsed;
  wire [11:0] dreq_req_elapsed;
  wire [11:0] dreq_held_elapsed;
  wire [11:0] gntn_req_elapsed;
  wire [11:0] gntn_held_elapsed;
  wire [11:0] rls_elapsed;
  wire [11:0] hold_elapsed;
  wire [11:0] held_elapsed;
  wire [11:0] retire_elapsed;

  yl2_live_wait_formal #(
      .STALL(SNP_REFUSAL_BOUND),
      .LIMIT(32)
  ) u_snp_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (check),
      .start    (start),
      .pending  (u_mshr.u_ctl.want_snp[pick]),
      .finished (!snp_need),
      .passed   (u_snp_limit.passed_q),
      .run      (snp_run_q),
      .elapsed_q(snp_req_elapsed)
  );

  yl2_live_wait_formal #(
      .STALL(SNP_REFUSAL_BOUND),
      .LIMIT(0)
  ) u_snp_held (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (check),
      .start    (start),
      .pending  (snp_held),
      .finished (!snp_need && !snp_held),
      .passed   (6'd0),
      .run      (snp_run_q),
      .elapsed_q(snp_held_elapsed)
  );

  yl2_live_wait_formal #(
      .STALL(SNP_DONE_BOUND),
      .LIMIT(0)
  ) u_snp_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (check),
      .start    (start),
      .pending  (snp_out_q[pick]),
      .finished (!snp_need && !snp_held && !snp_out_q[pick]),
      .passed   (6'd0),
      .run      (snp_age_q),
      .elapsed_q(snp_out_elapsed)
  );

  yl2_live_wait_formal #(
      .STALL(RD_REFUSAL_BOUND),
      .LIMIT(32)
  ) u_rd_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (check),
      .start    (start),
      .pending  (u_mshr.u_ctl.want_rd[pick]),
      .finished (!rd_need),
      .passed   (u_rd_limit.passed_q),
      .run      (rd_run_q),
      .elapsed_q(rd_req_elapsed)
  );

  yl2_live_wait_formal #(
      .STALL(RD_REFUSAL_BOUND),
      .LIMIT(0)
  ) u_rd_held (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (check),
      .start    (start),
      .pending  (rd_held),
      .finished (!rd_need && !rd_held),
      .passed   (6'd0),
      .run      (rd_run_q),
      .elapsed_q(rd_held_elapsed)
  );

  yl2_live_wait_formal #(
      .STALL(FILL_BOUND),
      .LIMIT(0)
  ) u_fill (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (check),
      .start    (start),
      .pending  (rd_out_all[pick]),
      .finished (!rd_need && !rd_held && !rd_out_all[pick]),
      .passed   (6'd0),
      .run      (fill_age_q),
      .elapsed_q(fill_elapsed)
  );

  yl2_live_wait_formal #(
      .STALL(0),
      .LIMIT(0)
  ) u_close (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (check),
      .start    (start),
      .pending  (closing),
      .finished (fill1),
      .passed   (6'd0),
      .run      (8'd0),
      .elapsed_q(close_elapsed)
  );

  yl2_live_wait_formal #(
      .STALL(CMP_REFUSAL_BOUND),
      .LIMIT(32)
  ) u_cmp_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (check),
      .start    (start),
      .pending  (want_cmp),
      .finished (cmp_sent || !cmp_need),
      .passed   (u_cmp_limit.passed_q),
      .run      (cmp_run_q),
      .elapsed_q(cmp_req_elapsed)
  );

  yl2_live_wait_formal #(
      .STALL(CMP_REFUSAL_BOUND),
      .LIMIT(0)
  ) u_cmp_held (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (check),
      .start    (start),
      .pending  (cmp_held),
      .finished ((cmp_sent && !cmp_held) || !cmp_need),
      .passed   (6'd0),
      .run      (cmp_run_q),
      .elapsed_q(cmp_held_elapsed)
  );

  yl2_live_wait_formal #(
      .STALL(CMP_DONE_BOUND),
      .LIMIT(0)
  ) u_cmp_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (check),
      .start    (start),
      .pending  (cmp_out_q[pick]),
      .finished (cmp_done || !cmp_need),
      .passed   (6'd0),
      .run      (cmp_age_q),
      .elapsed_q(cmp_out_elapsed)
  );

  yl2_live_wait_formal #(
      .STALL(DATA_REFUSAL_BOUND),
      .LIMIT(32)
  ) u_dreq_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (check),
      .start    (start),
      .pending  (want_dreq),
      .finished (busy || gnt_done),
      .passed   (u_dreq_limit.passed_q),
      .run      (data_run_q),
      .elapsed_q(dreq_req_elapsed)
  );

  yl2_live_wait_formal #(
      .STALL(DATA_REFUSAL_BOUND),
      .LIMIT(0)
  ) u_dreq_held (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (check),
      .start    (start),
      .pending  (act && busy && gdat),
      .finished (gnt_done),
      .passed   (6'd0),
      .run      (data_run_q),
      .elapsed_q(dreq_held_elapsed)
  );

  yl2_live_wait_formal #(
      .STALL(GNTN_REFUSAL_BOUND),
      .LIMIT(32)
  ) u_gntn_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (check),
      .start    (start),
      .pending  (want_gntn),
      .finished (busy || gnt_done),
      .passed   (u_gntn_limit.passed_q),
      .run      (gntn_run_q),
      .elapsed_q(gntn_req_elapsed)
  );

  yl2_live_wait_formal #(
      .STALL(GNTN_REFUSAL_BOUND),
      .LIMIT(0)
  ) u_gntn_held (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (check),
      .start    (start),
      .pending  (act && busy && !gdat),
      .finished (gnt_done),
      .passed   (6'd0),
      .run      (gntn_run_q),
      .elapsed_q(gntn_held_elapsed)
  );

  yl2_live_wait_formal #(
      .STALL(0),
      .LIMIT(32)
  ) u_rls (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (check),
      .start    (start),
      .pending  (want_rls),
      .finished (!u_mshr.u_ctl.rls_need_q[pick]),
      .passed   (u_rls_limit.passed_q),
      .run      (8'd0),
      .elapsed_q(rls_elapsed)
  );

  // The retirement arbiter chooses an entry with a hold twice, once to become held and once to
  // retire after its release.
  yl2_live_wait_formal #(
      .STALL(0),
      .LIMIT(32)
  ) u_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (check),
      .start    (start),
      .pending  (want_retire && hold),
      .finished (held || !hold),
      .passed   (u_retire_limit.passed_q),
      .run      (8'd0),
      .elapsed_q(hold_elapsed)
  );

  yl2_live_wait_formal #(
      .STALL(RELEASE_BOUND),
      .LIMIT(0)
  ) u_held (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (check),
      .start    (start),
      .pending  (held),
      .finished (!hold),
      .passed   (6'd0),
      .run      (held_age_q),
      .elapsed_q(held_elapsed)
  );

  yl2_live_wait_formal #(
      .STALL(0),
      .LIMIT(32)
  ) u_retire (
      .clk      (clk),
      .rst_n    (rst_n),
      .check    (check),
      .start    (start),
      .pending  (want_retire && !hold),
      .finished (!act),
      .passed   (u_retire_limit.passed_q),
      .run      (8'd0),
      .elapsed_q(retire_elapsed)
  );

  // the sum of the step bounds, (STALL + 1) * LIMIT + STALL + 1 each
  localparam ARB_WAIT = 33;
  localparam LIVE_BOUND = (SNP_REFUSAL_BOUND + 1) * (ARB_WAIT + 1) + SNP_DONE_BOUND + 1 +
      (RD_REFUSAL_BOUND + 1) * (ARB_WAIT + 1) + FILL_BOUND + 1 + 1 +
      (CMP_REFUSAL_BOUND + 1) * (ARB_WAIT + 1) + CMP_DONE_BOUND + 1 +
      TAKE_BOUND + (DATA_REFUSAL_BOUND + 1) * (ARB_WAIT + 1) +
      (GNTN_REFUSAL_BOUND + 1) * (ARB_WAIT + 1) + 3 * ARB_WAIT + RELEASE_BOUND + 1;

  // counts and pending flags of the steps, in order
  wire [16:0] step_elapsed[19];
  assign step_elapsed[0] = {5'd0, snp_req_elapsed};
  assign step_elapsed[1] = {5'd0, snp_held_elapsed};
  assign step_elapsed[2] = {5'd0, snp_out_elapsed};
  assign step_elapsed[3] = {5'd0, rd_req_elapsed};
  assign step_elapsed[4] = {5'd0, rd_held_elapsed};
  assign step_elapsed[5] = {5'd0, fill_elapsed};
  assign step_elapsed[6] = {5'd0, close_elapsed};
  assign step_elapsed[7] = {5'd0, cmp_req_elapsed};
  assign step_elapsed[8] = {5'd0, cmp_held_elapsed};
  assign step_elapsed[9] = {5'd0, cmp_out_elapsed};
  assign step_elapsed[10] = {3'd0, take_elapsed};
  assign step_elapsed[11] = {5'd0, dreq_req_elapsed};
  assign step_elapsed[12] = {5'd0, dreq_held_elapsed};
  assign step_elapsed[13] = {5'd0, gntn_req_elapsed};
  assign step_elapsed[14] = {5'd0, gntn_held_elapsed};
  assign step_elapsed[15] = {5'd0, rls_elapsed};
  assign step_elapsed[16] = {5'd0, hold_elapsed};
  assign step_elapsed[17] = {5'd0, held_elapsed};
  assign step_elapsed[18] = {5'd0, retire_elapsed};

  wire [18:0] step_pending = {want_retire && !hold, held, want_retire && hold, want_rls,
      act && busy && !gdat, want_gntn, act && busy && gdat, want_dreq, take_pending, cmp_out_q[pick],
      cmp_held, want_cmp, closing, rd_out_all[pick], rd_held, u_mshr.u_ctl.want_rd[pick], snp_out_q[pick],
      snp_held, u_mshr.u_ctl.want_snp[pick]};
  wire some_pending = |step_pending;

  // cycles since the chosen entry was allocated
  reg [16:0] age_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) age_q <= 17'd0;
    else if (start) age_q <= 17'd0;
    else if (act && age_q != 17'h1ffff) age_q <= age_q + 17'd1;
  end

  // Cycles since allocation in which one of the steps 0 to k is pending. Each count exceeds the one
  // before by at most the count of step k, so the age meets the sum of the step counts one step at
  // a time. A single comparison with the sum holds too, but its induction step does not finish.
  wire [16:0] covered[19];
  genvar k;
  for (k = 0; k < 19; k = k + 1) begin : gen_step
    reg [16:0] covered_q;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) covered_q <= 17'd0;
      else if (start) covered_q <= 17'd0;
      else if (|step_pending[k:0]) covered_q <= covered_q + 17'd1;
    end
    assign covered[k] = covered_q;

    wire [17:0] below = k == 0 ? 18'd0 : {1'b0, covered[k == 0 ? 0 : k - 1]};

    always @(*) begin
      if (check) begin
        covered_by_step : assert ({1'b0, covered_q} <= below + {1'b0, step_elapsed[k]});
        covered_within_age : assert (covered_q <= age_q);
      end
    end
  end

  always @(*) begin
    if (check) begin
      retires_in_time : assert (!act || age_q <= LIVE_BOUND);

      // grants that hold their credit from allocation, and none for the maintenance entry
      dataless_grant_credit : assert (!grant_pending || gdat || credit);
      maintenance_no_grant : assert (!u_mshr.act_q[32] || !u_mshr.u_ctl.gnt_q[32]);
      noalloc_grant_forwarded : assert (!grant_pending || kind != KIND_NOALLOC || (gdat && credit && !fill0));

      // every cycle of an entry is a cycle of a pending step
      entry_progresses : assert (!act || some_pending);
      age_covered : assert (age_q <= covered[18]);

      // records of the environment bounds
      fill_in_time : assert (fill_age_q <= FILL_BOUND);
      snoop_in_time : assert (snp_age_q <= SNP_DONE_BOUND);
      completion_in_time : assert (cmp_age_q <= CMP_DONE_BOUND);
      read_refusal_run : assert (rd_run_q <= RD_REFUSAL_BOUND);
      snoop_refusal_run : assert (snp_run_q <= SNP_REFUSAL_BOUND);
      completion_refusal_run : assert (cmp_run_q <= CMP_REFUSAL_BOUND);
      data_refusal_run : assert (data_run_q <= DATA_REFUSAL_BOUND);
      dataless_refusal_run : assert (gntn_run_q <= GNTN_REFUSAL_BOUND);
      credit_run : assert (credit_run_q <= CREDIT_BOUND);
      release_in_time : assert (held_age_q <= RELEASE_BOUND);
    end
  end

  // the fill stage taking the credit the chosen entry waits for, twice in one wait
`ifdef CHECK_COVER
  reg [1:0] steals_q;
  wire steal = take_pending && tp_gntd_avail[src] && u_mshr.u_ctl.f1_take && ms_gntd_dest == src;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) steals_q <= 2'd0;
    else if (!take_pending) steals_q <= 2'd0;
    else if (steal && steals_q != 2'd3) steals_q <= steals_q + 2'd1;
  end

  // the chosen entry retiring after its release from the hold
  reg released_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) released_q <= 1'b0;
    else if (start) released_q <= 1'b0;
    else if (release_answer) released_q <= 1'b1;
  end

  always @(*) begin
    if (check) begin
      retires_after_release : cover (released_q && ms_retire_valid && ms_retire_idx == pick);
      credit_taken_ahead : cover (steal);
      credit_taken_ahead_twice : cover (steal && steals_q != 2'd0);
      miss_credit_taken_ahead_twice : cover (steal && steals_q != 2'd0 && kind == KIND_ALLOC);
    end
  end
`endif
`endif
