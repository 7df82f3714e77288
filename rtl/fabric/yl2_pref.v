module yl2_pref (
    clk,
    rst_n,
    cp_train_valid,
    cp_train_addr,
    pf_req_valid,
    pf_req_addr,
    cp_pf_ready,
    bk_mshr_busy,
    cfg_pref_en,
    cfg_pref_degree,
    cfg_pref_threshold,
    pf_drop_valid,
    pf_drop_bank
);

  `include "yl2_defs.vh"

  localparam ENTRIES = YL2_PF_ENTRIES;
  localparam ENTRY_W = 3;
  localparam REGION_LSB = 12;
  localparam REGION_W = YL2_ADDR_W - REGION_LSB;
  localparam OFFSET_W = REGION_LSB - YL2_OFFSET_W;
  localparam STRIDE_W = OFFSET_W + 1;
  localparam CONF_W = 2;
  localparam [CONF_W-1:0] CONF_MAX = 2'd3;
  localparam [CONF_W-1:0] CONF_ONE = 2'd1;
  localparam LANES = YL2_PF_DEGREE_MAX;
  localparam MULT_W = STRIDE_W + 3;
  localparam CAND_W = MULT_W + 1;
  localparam QUEUE = YL2_PF_QUEUE;
  localparam QUEUE_PTR_W = 2;
  localparam QUEUE_COUNT_W = 3;
  localparam JOBS = 2;
  localparam JOB_COUNT_W = 2;
  localparam integer OLDEST = ENTRIES - 1;
  localparam [ENTRY_W-1:0] AGE_OLDEST = OLDEST[ENTRY_W-1:0];
  localparam [ENTRY_W-1:0] AGE_ONE = 1;
  localparam [QUEUE_PTR_W-1:0] QUEUE_PTR_ONE = 1;
  localparam [QUEUE_COUNT_W-1:0] QUEUE_COUNT_ONE = 1;
  localparam [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE;
  localparam [JOB_COUNT_W-1:0] JOB_COUNT_ONE = 1;
  localparam [JOB_COUNT_W-1:0] JOBS_FULL = JOBS;
  localparam [YL2_PF_DEGREE_W-1:0] DEGREE_TOP = LANES;

  input clk;
  input rst_n;

  // training from the core port
  input cp_train_valid;
  input [YL2_ADDR_W-1:0] cp_train_addr;

  // prefetches to the core port
  output pf_req_valid;
  output [YL2_ADDR_W-1:0] pf_req_addr;
  input cp_pf_ready;

  // occupancy and configuration
  input [YL2_BANKS*YL2_MSHR_W-1:0] bk_mshr_busy;
  input cfg_pref_en;
  input [YL2_PF_DEGREE_W-1:0] cfg_pref_degree;
  input [YL2_PF_THRESHOLD_W-1:0] cfg_pref_threshold;

  // throttle drops to the counters
  output pf_drop_valid;
  output [YL2_BANK_W-1:0] pf_drop_bank;

  wire enabled = cfg_pref_en && (cfg_pref_degree != {YL2_PF_DEGREE_W{1'b0}});
  wire [YL2_PF_DEGREE_W-1:0] degree = (cfg_pref_degree > DEGREE_TOP) ? DEGREE_TOP : cfg_pref_degree;

  // region table
  reg [ENTRIES-1:0] entry_valid_q;
  reg [REGION_W-1:0] entry_region_q[0:ENTRIES-1];
  reg [OFFSET_W-1:0] entry_last_q[0:ENTRIES-1];
  reg [STRIDE_W-1:0] entry_stride_q[0:ENTRIES-1];
  reg [CONF_W-1:0] entry_conf_q[0:ENTRIES-1];
  reg [ENTRY_W-1:0] entry_age_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] entry_issued_q;
  reg [OFFSET_W-1:0] entry_issued_offset_q[0:ENTRIES-1];

  genvar g;

  // p0: training input
  reg train_valid_p0;
  reg [REGION_W-1:0] train_region_p0;
  reg [OFFSET_W-1:0] train_offset_p0;
  reg [YL2_PF_DEGREE_W-1:0] train_degree_p0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_valid_p0 <= 1'b0;
    end else begin
      train_valid_p0 <= cp_train_valid && enabled;
    end
  end

  always @(posedge clk) begin
    if (cp_train_valid) begin
      train_region_p0 <= cp_train_addr[YL2_ADDR_W-1:REGION_LSB];
      train_offset_p0 <= cp_train_addr[REGION_LSB-1:YL2_OFFSET_W];
      train_degree_p0 <= degree;
    end
  end

  // p1: region match
  reg train_valid_p1;
  reg [REGION_W-1:0] train_region_p1;
  reg [OFFSET_W-1:0] train_offset_p1;
  reg [YL2_PF_DEGREE_W-1:0] train_degree_p1;
  reg [ENTRIES-1:0] match_p1;
  reg same_region_p1;
  wire [ENTRIES-1:0] region_match;

  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : gen_match
      assign region_match[g] = entry_valid_q[g] && (entry_region_q[g] == train_region_p0);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_valid_p1 <= 1'b0;
      match_p1       <= {ENTRIES{1'b0}};
      same_region_p1 <= 1'b0;
    end else begin
      train_valid_p1 <= train_valid_p0;
      match_p1       <= region_match;
      same_region_p1 <= train_valid_p1 && (train_region_p1 == train_region_p0);
    end
  end

  always @(posedge clk) begin
    if (train_valid_p0) begin
      train_region_p1 <= train_region_p0;
      train_offset_p1 <= train_offset_p0;
      train_degree_p1 <= train_degree_p0;
    end
  end

  // p2: entry update
  reg update_valid_p2;
  reg update_alloc_p2;
  reg [ENTRIES-1:0] update_entry_p2;
  reg [REGION_W-1:0] update_region_p2;
  reg [OFFSET_W-1:0] update_offset_p2;
  reg [STRIDE_W-1:0] update_stride_p2;
  reg [YL2_PF_DEGREE_W-1:0] update_degree_p2;
  reg update_gen_p2;
  reg update_clear_p2;

  // the match was taken before the previous update reached the table
  wire [ENTRIES-1:0] replaced = (update_valid_p2 && update_alloc_p2) ? update_entry_p2 :
      {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] hit_vector = (match_p1 & ~replaced) |
      (same_region_p1 ? update_entry_p2 : {ENTRIES{1'b0}});
  wire hit = |hit_vector;

  // victim, an unused entry first
  reg [ENTRIES-1:0] victim;
  reg victim_found;
  always @(*) begin : victim_pick
    integer e;
    victim       = {ENTRIES{1'b0}};
    victim_found = 1'b0;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (!entry_valid_q[e] && !victim_found) begin
        victim[e]    = 1'b1;
        victim_found = 1'b1;
      end
    end
    if (!victim_found) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        victim[e] = (entry_age_q[e] == AGE_OLDEST);
      end
    end
  end

  wire [ ENTRIES-1:0] entry_select = hit ? hit_vector : victim;

  reg  [OFFSET_W-1:0] hit_last;
  reg  [STRIDE_W-1:0] hit_stride;
  reg  [  CONF_W-1:0] hit_conf;
  reg  [ ENTRY_W-1:0] select_age;
  always @(*) begin : entry_fields
    integer e;
    hit_last   = {OFFSET_W{1'b0}};
    hit_stride = {STRIDE_W{1'b0}};
    hit_conf   = {CONF_W{1'b0}};
    select_age = {ENTRY_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      hit_last   = hit_last | ({OFFSET_W{hit_vector[e]}} & entry_last_q[e]);
      hit_stride = hit_stride | ({STRIDE_W{hit_vector[e]}} & entry_stride_q[e]);
      hit_conf   = hit_conf | ({CONF_W{hit_vector[e]}} & entry_conf_q[e]);
      select_age = select_age | ({ENTRY_W{entry_select[e]}} & entry_age_q[e]);
    end
  end

  wire [STRIDE_W-1:0] delta = {1'b0, train_offset_p1} - {1'b0, hit_last};
  wire delta_zero = (train_offset_p1 == hit_last);
  wire stride_same = (delta == hit_stride);
  wire stride_kept = delta_zero || stride_same;

  reg [STRIDE_W-1:0] next_stride;
  reg [CONF_W-1:0] next_conf;
  always @(*) begin
    if (!hit) begin
      next_stride = {STRIDE_W{1'b0}};
      next_conf   = {CONF_W{1'b0}};
    end else if (delta_zero) begin
      next_stride = hit_stride;
      next_conf   = hit_conf;
    end else if (stride_same) begin
      next_stride = hit_stride;
      next_conf   = (hit_conf == CONF_MAX) ? CONF_MAX : hit_conf + CONF_ONE;
    end else begin
      next_stride = delta;
      next_conf   = {CONF_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin : table_control
    integer e;
    if (!rst_n) begin
      entry_valid_q <= {ENTRIES{1'b0}};
      for (e = 0; e < ENTRIES; e = e + 1) begin
        entry_conf_q[e] <= {CONF_W{1'b0}};
        entry_age_q[e]  <= e[ENTRY_W-1:0];
      end
    end else if (train_valid_p1) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (entry_select[e]) begin
          entry_valid_q[e] <= 1'b1;
          entry_conf_q[e]  <= next_conf;
          entry_age_q[e]   <= {ENTRY_W{1'b0}};
        end else if (entry_age_q[e] < select_age) begin
          entry_age_q[e] <= entry_age_q[e] + AGE_ONE;
        end
      end
    end
  end

  always @(posedge clk) begin : table_data
    integer e;
    if (train_valid_p1) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (entry_select[e]) begin
          entry_region_q[e] <= train_region_p1;
          entry_last_q[e]   <= train_offset_p1;
          entry_stride_q[e] <= next_stride;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_p2 <= 1'b0;
      update_alloc_p2 <= 1'b0;
      update_entry_p2 <= {ENTRIES{1'b0}};
      update_gen_p2   <= 1'b0;
      update_clear_p2 <= 1'b0;
    end else begin
      update_valid_p2 <= train_valid_p1;
      update_alloc_p2 <= !hit;
      update_entry_p2 <= entry_select;
      update_gen_p2   <= hit && (next_conf != {CONF_W{1'b0}});
      update_clear_p2 <= !hit || !stride_kept;
    end
  end

  always @(posedge clk) begin
    if (train_valid_p1) begin
      update_region_p2 <= train_region_p1;
      update_offset_p2 <= train_offset_p1;
      update_stride_p2 <= next_stride;
      update_degree_p2 <= train_degree_p1;
    end
  end

  // p3: stride multiples, one add each
  reg gen_valid_p3;
  reg [ENTRIES-1:0] gen_entry_p3;
  reg [REGION_W-1:0] gen_region_p3;
  reg [OFFSET_W-1:0] gen_offset_p3;
  reg gen_lanes_on_p3;
  reg gen_clear_p3;
  reg gen_negative_p3;
  reg [YL2_PF_DEGREE_W-1:0] gen_degree_p3;
  reg [MULT_W-1:0] mult_p3[1:LANES];

  wire [MULT_W-1:0] stride_1 = {
    {(MULT_W - STRIDE_W) {update_stride_p2[STRIDE_W-1]}}, update_stride_p2
  };
  wire [MULT_W-1:0] stride_2 = stride_1 << 1;
  wire [MULT_W-1:0] stride_4 = stride_1 << 2;
  wire [MULT_W-1:0] stride_8 = stride_1 << 3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_valid_p3 <= 1'b0;
    end else begin
      gen_valid_p3 <= update_valid_p2;
    end
  end

  always @(posedge clk) begin
    if (update_valid_p2) begin
      gen_entry_p3    <= update_entry_p2;
      gen_region_p3   <= update_region_p2;
      gen_offset_p3   <= update_offset_p2;
      gen_lanes_on_p3 <= update_gen_p2;
      gen_clear_p3    <= update_clear_p2;
      gen_negative_p3 <= update_stride_p2[STRIDE_W-1];
      gen_degree_p3   <= update_degree_p2;
      mult_p3[1]      <= stride_1;
      mult_p3[2]      <= stride_2;
      mult_p3[3]      <= stride_2 + stride_1;
      mult_p3[4]      <= stride_4;
      mult_p3[5]      <= stride_4 + stride_1;
      mult_p3[6]      <= stride_4 + stride_2;
      mult_p3[7]      <= stride_8 - stride_1;
      mult_p3[8]      <= stride_8;
    end
  end

  // p4: candidate offsets inside the region and the degree
  reg cand_valid_p4;
  reg [ENTRIES-1:0] cand_entry_p4;
  reg [REGION_W-1:0] cand_region_p4;
  reg cand_clear_p4;
  reg cand_negative_p4;
  reg [LANES-1:0] cand_lane_p4;
  reg [OFFSET_W-1:0] cand_offset_p4[1:LANES];
  reg [CAND_W-1:0] cand_sum[1:LANES];
  reg [LANES-1:0] cand_lane;

  always @(*) begin : candidate_lanes
    integer k;
    for (k = 1; k <= LANES; k = k + 1) begin
      cand_sum[k] = {{(CAND_W - OFFSET_W) {1'b0}}, gen_offset_p3} +
          {mult_p3[k][MULT_W-1], mult_p3[k]};
      cand_lane[k-1] = gen_lanes_on_p3 &&
          (cand_sum[k][CAND_W-1:OFFSET_W] == {(CAND_W - OFFSET_W) {1'b0}}) &&
          (k <= gen_degree_p3);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_p4 <= 1'b0;
    end else begin
      cand_valid_p4 <= gen_valid_p3;
    end
  end

  always @(posedge clk) begin : candidate_data
    integer k;
    if (gen_valid_p3) begin
      cand_entry_p4    <= gen_entry_p3;
      cand_region_p4   <= gen_region_p3;
      cand_clear_p4    <= gen_clear_p3;
      cand_negative_p4 <= gen_negative_p3;
      cand_lane_p4     <= cand_lane;
      for (k = 1; k <= LANES; k = k + 1) begin
        cand_offset_p4[k] <= cand_sum[k][OFFSET_W-1:0];
      end
    end
  end

  // p5: lines beyond the last one prefetched
  reg issued_before;
  reg [OFFSET_W-1:0] issued_offset;
  always @(*) begin : region_pick
    integer e;
    issued_before = 1'b0;
    issued_offset = {OFFSET_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      issued_before = issued_before | (cand_entry_p4[e] && entry_issued_q[e]);
      issued_offset = issued_offset | ({OFFSET_W{cand_entry_p4[e]}} & entry_issued_offset_q[e]);
    end
    if (cand_clear_p4) issued_before = 1'b0;
  end

  reg [LANES-1:0] issue;
  reg [OFFSET_W-1:0] issue_last;
  always @(*) begin : beyond_last
    integer k;
    issue_last = issued_offset;
    for (k = 1; k <= LANES; k = k + 1) begin
      issue[k-1] = cand_lane_p4[k-1] && (!issued_before ||
          (cand_negative_p4 ? (cand_offset_p4[k] < issued_offset) :
                              (cand_offset_p4[k] > issued_offset)));
      if (issue[k-1]) issue_last = cand_offset_p4[k];
    end
  end

  wire issued_next = issued_before || (|issue);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_issued_q <= {ENTRIES{1'b0}};
    end else if (cand_valid_p4) begin
      entry_issued_q <= (entry_issued_q & ~cand_entry_p4) | ({ENTRIES{issued_next}} & cand_entry_p4);
    end
  end

  always @(posedge clk) begin : last_data
    integer e;
    if (cand_valid_p4 && (|issue)) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (cand_entry_p4[e]) entry_issued_offset_q[e] <= issue_last;
      end
    end
  end

  // lines of one training wait as a job and move to the queue one per cycle
  reg [JOB_COUNT_W-1:0] job_count_q;
  reg job_read_q;
  reg job_write_q;
  reg [REGION_W-1:0] job_region_q[0:JOBS-1];
  reg [LANES-1:0] job_lanes_q[0:JOBS-1];
  reg [LANES*OFFSET_W-1:0] job_offsets_q[0:JOBS-1];
  reg [LANES-1:0] job_sent_q;

  wire job_valid = (job_count_q != {JOB_COUNT_W{1'b0}});
  wire [LANES-1:0] job_left = job_lanes_q[job_read_q] & ~job_sent_q;
  wire [LANES-1:0] job_pick = job_left & (~job_left + {{(LANES - 1) {1'b0}}, 1'b1});
  wire job_emit = enabled && job_valid;
  wire job_done = job_emit && (job_left == job_pick);
  wire job_push = enabled && cand_valid_p4 && (|issue) && ((job_count_q != JOBS_FULL) || job_done);

  reg [OFFSET_W-1:0] pick_offset;
  always @(*) begin : job_lanes
    integer k;
    pick_offset = {OFFSET_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      pick_offset = pick_offset |
          ({OFFSET_W{job_pick[k]}} & job_offsets_q[job_read_q][k*OFFSET_W+:OFFSET_W]);
    end
  end

  wire [YL2_LINE_W-1:0] emit_line = {job_region_q[job_read_q], pick_offset};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_count_q <= {JOB_COUNT_W{1'b0}};
      job_read_q  <= 1'b0;
      job_write_q <= 1'b0;
      job_sent_q  <= {LANES{1'b0}};
    end else if (!enabled) begin
      job_count_q <= {JOB_COUNT_W{1'b0}};
      job_read_q  <= 1'b0;
      job_write_q <= 1'b0;
      job_sent_q  <= {LANES{1'b0}};
    end else begin
      if (job_push) job_write_q <= !job_write_q;
      if (job_done) begin
        job_read_q <= !job_read_q;
        job_sent_q <= {LANES{1'b0}};
      end else if (job_emit) begin
        job_sent_q <= job_sent_q | job_pick;
      end
      if (job_push && !job_done) job_count_q <= job_count_q + JOB_COUNT_ONE;
      if (job_done && !job_push) job_count_q <= job_count_q - JOB_COUNT_ONE;
    end
  end

  always @(posedge clk) begin : job_data
    integer k;
    if (job_push) begin
      job_region_q[job_write_q] <= cand_region_p4;
      job_lanes_q[job_write_q]  <= issue;
      for (k = 1; k <= LANES; k = k + 1) begin
        job_offsets_q[job_write_q][(k-1)*OFFSET_W+:OFFSET_W] <= cand_offset_p4[k];
      end
    end
  end

  // prefetch queue
  reg [QUEUE_COUNT_W-1:0] queue_count_q;
  reg [QUEUE_PTR_W-1:0] queue_read_q;
  reg [QUEUE_PTR_W-1:0] queue_write_q;
  reg [YL2_LINE_W-1:0] queue_line_q[0:QUEUE-1];

  wire queue_valid = enabled && (queue_count_q != {QUEUE_COUNT_W{1'b0}});
  wire [YL2_LINE_W-1:0] head_line = queue_line_q[queue_read_q];
  wire [YL2_BANK_W-1:0] head_bank = head_line[YL2_BANK_W-1:0];

  // occupancy throttle, compared per bank ahead of the head select
  wire [YL2_BANKS-1:0] bank_full;
  generate
    for (g = 0; g < YL2_BANKS; g = g + 1) begin : gen_throttle
      assign bank_full[g] = (bk_mshr_busy[g*YL2_MSHR_W+:YL2_MSHR_W] >= cfg_pref_threshold);
    end
  endgenerate
  wire head_throttled = bank_full[head_bank];

  assign pf_req_valid  = queue_valid && !head_throttled;
  assign pf_req_addr   = {head_line, {YL2_OFFSET_W{1'b0}}};
  assign pf_drop_valid = queue_valid && head_throttled;
  assign pf_drop_bank  = head_bank;

  wire queue_pop = pf_drop_valid || (pf_req_valid && cp_pf_ready);
  wire queue_push = job_emit && ((queue_count_q != QUEUE_FULL) || queue_pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= {QUEUE_COUNT_W{1'b0}};
      queue_read_q  <= {QUEUE_PTR_W{1'b0}};
      queue_write_q <= {QUEUE_PTR_W{1'b0}};
    end else if (!enabled) begin
      queue_count_q <= {QUEUE_COUNT_W{1'b0}};
      queue_read_q  <= {QUEUE_PTR_W{1'b0}};
      queue_write_q <= {QUEUE_PTR_W{1'b0}};
    end else begin
      if (queue_push) queue_write_q <= queue_write_q + QUEUE_PTR_ONE;
      if (queue_pop) queue_read_q <= queue_read_q + QUEUE_PTR_ONE;
      if (queue_push && !queue_pop) queue_count_q <= queue_count_q + QUEUE_COUNT_ONE;
      if (queue_pop && !queue_push) queue_count_q <= queue_count_q - QUEUE_COUNT_ONE;
    end
  end

  always @(posedge clk) begin
    if (queue_push) queue_line_q[queue_write_q] <= emit_line;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire train_unused = &{1'b0, cp_train_addr[YL2_OFFSET_W-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
