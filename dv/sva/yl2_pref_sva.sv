module yl2_pref_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        cp_train_valid,
    input logic        pf_req_valid,
    input logic [47:0] pf_req_addr,
    input logic        cp_pf_ready,
    input logic [23:0] bk_mshr_busy,
    input logic        cfg_pref_en,
    input logic [ 3:0] cfg_pref_degree,
    input logic [ 5:0] cfg_pref_threshold,
    input logic        pf_drop_valid,
    input logic [ 1:0] pf_drop_bank,
    input logic        enabled,
    input logic [ 7:0] entry_valid_q,
    input logic [35:0] entry_region_q    [0:7],
    input logic [ 2:0] entry_age_q       [0:7],
    input logic [ 7:0] hit_vector,
    input logic        train_valid_p1,
    input logic [ 2:0] queue_count_q,
    input logic        queue_push,
    input logic        queue_pop,
    input logic [ 1:0] job_count_q,
    input logic        job_push,
    input logic        job_done,
    input logic        job_emit,
    input logic [ 7:0] job_left,
    input logic [ 7:0] job_pick
);

  localparam int ENTRIES = 8;
  localparam int QUEUE = 4;
  localparam int JOBS = 2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [5:0] head_busy;
  logic [1:0] head_bank;
  logic       taken;
  logic       running;
  int         queue_model;
  logic [7:0] valid_q;

  assign head_bank = pf_req_addr[7:6];
  assign head_busy = bk_mshr_busy[6*head_bank+:6];
  assign taken     = pf_req_valid && cp_pf_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= 8'd0;
    else valid_q <= entry_valid_q;
  end

  // queue occupancy from its own transfers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) queue_model <= 0;
    else if (!enabled) queue_model <= 0;
    else queue_model <= queue_model + int'(queue_push) - int'(queue_pop);
  end

  // offers and drops
  offer_line_aligned :
  assert property (pf_req_valid |-> pf_req_addr[5:0] == 6'd0);
  offer_below_threshold :
  assert property (pf_req_valid |-> head_busy < cfg_pref_threshold);
  drop_at_threshold :
  assert property (pf_drop_valid |-> head_busy >= cfg_pref_threshold && pf_drop_bank == head_bank);
  offer_or_drop :
  assert property (!(pf_req_valid && pf_drop_valid));
  nothing_while_disabled :
  assert property (!(cfg_pref_en && cfg_pref_degree != 4'd0) |-> !pf_req_valid && !pf_drop_valid);
  head_leaves_once :
  assert property (queue_pop |-> taken || pf_drop_valid);
  offer_needs_queue :
  assert property ((pf_req_valid || pf_drop_valid) |-> queue_count_q != 3'd0);

  // queue
  queue_bound :
  assert property (int'(queue_count_q) <= QUEUE);
  queue_count_follows :
  assert property (running |-> int'(queue_count_q) == queue_model);
  queue_no_overflow :
  assert property (int'(queue_count_q) == QUEUE && queue_push |-> queue_pop);
  queue_no_underflow :
  assert property (queue_count_q == 3'd0 |-> !queue_pop);
  queue_empty_after_disable :
  assert property (!enabled |=> queue_count_q == 3'd0 && job_count_q == 2'd0);

  // jobs
  job_bound :
  assert property (int'(job_count_q) <= JOBS);
  job_emits_one_line :
  assert property (job_emit |-> $onehot(job_pick) && (job_pick & ~job_left) == 8'd0);
  job_no_overflow :
  assert property (int'(job_count_q) == JOBS && job_push |-> job_done);

  // table
  one_entry_per_region :
  assert property (train_valid_p1 |-> $onehot0(hit_vector));
  entries_stay_valid :
  assert property (running |-> (valid_q & ~entry_valid_q) == 8'd0);
  for (genvar i = 0; i < ENTRIES; i++) begin : gen_entry
    for (genvar j = i + 1; j < ENTRIES; j++) begin : gen_pair
      regions_distinct :
      assert property (!(entry_valid_q[i] && entry_valid_q[j] &&
          entry_region_q[i] == entry_region_q[j]));
      ages_distinct :
      assert property (entry_age_q[i] != entry_age_q[j]);
    end
  end

  // coverage
  cover_train :
  cover property (cp_train_valid);
  cover_offer_taken :
  cover property (taken);
  cover_drop :
  cover property (pf_drop_valid);
  cover_queue_full :
  cover property (int'(queue_count_q) == QUEUE);

endmodule

bind yl2_pref yl2_pref_sva u_pref_sva (.*);
