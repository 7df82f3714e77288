module yl2_cport_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         init_done,
    input logic         core_req_valid,
    input logic         core_req_ready,
    input logic [  3:0] core_req_opcode,
    input logic [ 47:0] core_req_addr,
    input logic         core_evict_valid,
    input logic         core_evict_ready,
    input logic [  3:0] core_evict_opcode,
    input logic [ 47:0] core_evict_addr,
    input logic         core_evict_last,
    input logic         core_snp_valid,
    input logic         core_snp_ready,
    input logic         core_snp_opcode,
    input logic [ 41:0] core_snp_line,
    input logic         core_srsp_ready,
    input logic         core_gnt_valid,
    input logic         core_gnt_ready,
    input logic [ 41:0] core_gnt_line,
    input logic [  3:0] core_gnt_opcode,
    input logic [  1:0] core_gnt_state,
    input logic         core_gnt_has_data,
    input logic         core_gnt_error,
    input logic [255:0] core_gnt_data,
    input logic         core_gnt_poison,
    input logic         core_gnt_last,
    input logic         core_ack_valid,
    input logic         core_ack_ready,
    input logic         cp_req_valid,
    input logic         xb_req_ready,
    input logic [  1:0] cp_req_bank,
    input logic [ 61:0] cp_req_hdr,
    input logic         cp_req_last,
    input logic         cp_train_valid,
    input logic [ 47:0] cp_train_addr,
    input logic         pf_req_valid,
    input logic [ 47:0] pf_req_addr,
    input logic         cp_pf_ready,
    input logic         req_first_q,
    input logic [  3:0] req_avail,
    input logic         cp_evict_valid,
    input logic         xb_evict_ready,
    input logic [  1:0] cp_evict_bank,
    input logic [ 61:0] cp_evict_hdr,
    input logic         evict_first_q,
    input logic [  3:0] evict_avail,
    input logic [  3:0] xb_snp_valid,
    input logic [  3:0] xb_gntd_valid,
    input logic [  3:0] xb_gntn_valid,
    input logic [  7:0] gnt_select,
    input logic [  3:0] snp_select,
    input logic [  3:0] snp_blocked,
    input logic         snp_force_q,
    input logic         window_take,
    input logic         window_full,
    input logic         ack_transfer,
    input logic [  7:0] ack_match
);

  `include "yl2_defs.vh"

  localparam int BANKS = 4;
  localparam int GNTD_BEATS = YL2_BEATS * YL2_GNTD_SLOTS;
  localparam int GNTN_SLOTS = YL2_GNTN_SLOTS;
  localparam int SNP_SLOTS = YL2_SNP_SLOTS;
  localparam int CORES = 8;
  // every other core's eviction of two beats goes first once, plus one gap cycle each
  localparam int EVICT_WAIT = 3 * (CORES - 1);
  localparam logic [3:0] OPC_READ_SHARED = 4'd0;
  localparam logic [3:0] OPC_READ_UNIQUE = 4'd1;
  localparam logic [3:0] OPC_EVICT_CLEAN = 4'd3;
  localparam logic [3:0] OPC_EVICT_DIRTY = 4'd4;
  localparam logic [3:0] OPC_PREFETCH = 4'd8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic gnt_transfer;
  logic snp_transfer;
  logic gnt_second;
  logic [41:0] gnt_first_line;
  logic snp_wait_q;
  logic [42:0] snp_fields_q;
  logic gnt_wait_q;
  logic [307:0] gnt_fields_q;
  logic [42:0] snp_fields;
  logic [307:0] gnt_fields;

  logic demand_valid;
  logic lane_prefetch;

  assign gnt_transfer = core_gnt_valid && core_gnt_ready;
  assign demand_valid = core_req_valid && core_req_opcode != OPC_EVICT_CLEAN &&
      core_req_opcode != OPC_EVICT_DIRTY;
  assign lane_prefetch = cp_req_valid && cp_req_hdr[51:48] == OPC_PREFETCH;
  assign snp_transfer = core_snp_valid && core_snp_ready;

  // history in explicit flops, because $past on combinational nets samples the wrong cycle
  // in Verilator 5.052
  assign snp_fields = {core_snp_opcode, core_snp_line};
  assign gnt_fields = {
    core_gnt_line,
    core_gnt_opcode,
    core_gnt_state,
    core_gnt_has_data,
    core_gnt_error,
    core_gnt_data,
    core_gnt_poison,
    core_gnt_last
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_second <= 1'b0;
      snp_wait_q <= 1'b0;
      gnt_wait_q <= 1'b0;
    end else begin
      if (gnt_transfer) begin
        gnt_second     <= !core_gnt_last;
        gnt_first_line <= core_gnt_line;
      end
      snp_wait_q <= core_snp_valid && !core_snp_ready;
      gnt_wait_q <= core_gnt_valid && !core_gnt_ready;
    end
  end

  always_ff @(posedge clk) begin
    snp_fields_q <= snp_fields;
    gnt_fields_q <= gnt_fields;
  end

  // nothing accepted before every bank is initialized
  no_request_before_init :
  assert property (!init_done |-> !core_req_ready);
  no_srsp_before_init :
  assert property (!init_done |-> !core_srsp_ready);
  ack_ready_after_init :
  assert property (core_ack_ready == init_done);
  request_reaches_crossbar :
  assert property (core_req_valid && core_req_ready |-> cp_req_valid && xb_req_ready);
  no_eviction_on_request_lane :
  assert property (core_req_valid |->
      core_req_opcode != OPC_EVICT_CLEAN && core_req_opcode != OPC_EVICT_DIRTY);

  // evictions sink past any waiting request
  only_evictions_on_eviction_lane :
  assert property (core_evict_valid |->
      core_evict_opcode == OPC_EVICT_CLEAN || core_evict_opcode == OPC_EVICT_DIRTY);
  eviction_reaches_crossbar :
  assert property (core_evict_valid && core_evict_ready |-> cp_evict_valid && xb_evict_ready);
  eviction_fields :
  assert property (cp_evict_valid |-> cp_evict_hdr[47:0] == core_evict_addr &&
      cp_evict_hdr[51:48] == core_evict_opcode && cp_evict_bank == core_evict_addr[7:6]);
  eviction_offered_with_credit :
  assert property (init_done && core_evict_valid && (!evict_first_q ||
      evict_avail[core_evict_addr[7:6]]) |-> cp_evict_valid);
  eviction_sinks_with_credit :
  assert property (init_done && core_evict_valid && (!evict_first_q ||
      evict_avail[core_evict_addr[7:6]]) |-> ##[0:EVICT_WAIT] core_evict_ready);

  // outputs hold until taken
  snoop_held :
  assert property (snp_wait_q |-> core_snp_valid && snp_fields == snp_fields_q);
  grant_held :
  assert property (gnt_wait_q |-> core_gnt_valid && gnt_fields == gnt_fields_q);

  // grant beats
  dataless_grant_one_beat :
  assert property (core_gnt_valid && !core_gnt_has_data |-> core_gnt_last && !gnt_second);
  data_grant_first_beat :
  assert property (core_gnt_valid && core_gnt_has_data && !gnt_second |-> !core_gnt_last);
  data_grant_second_beat :
  assert property (core_gnt_valid && gnt_second |->
      core_gnt_has_data && core_gnt_last && core_gnt_line == gnt_first_line);
  grant_select_one_hot :
  assert property ($onehot0(gnt_select));
  snoop_select_one_hot :
  assert property ($onehot0(snp_select));

  // acknowledge window
  window_not_overfilled :
  assert property (window_take |-> !window_full);
  ack_matches_a_grant :
  assert property (ack_transfer |-> ack_match != 0);
  snoop_chosen_unblocked :
  assert property (core_snp_valid && !snp_force_q |-> (snp_select & snp_blocked) == 0);

  // training and prefetch handshake
  train_on_accepted_reads :
  assert property (cp_train_valid == (core_req_valid && core_req_ready && req_first_q &&
      (core_req_opcode == OPC_READ_SHARED || core_req_opcode == OPC_READ_UNIQUE)));
  train_address :
  assert property (cp_train_valid |-> cp_train_addr == core_req_addr);
  prefetch_taken_when_idle :
  assert property (cp_pf_ready |-> pf_req_valid && init_done && !demand_valid && req_first_q &&
      req_avail[pf_req_addr[7:6]] && xb_req_ready);
  prefetch_fields :
  assert property (lane_prefetch |-> cp_req_last && cp_req_hdr[5:0] == 6'd0 &&
      cp_req_bank == cp_req_hdr[7:6] && cp_req_hdr[47:6] == pf_req_addr[47:6]);
  prefetch_only_offered :
  assert property (lane_prefetch |-> pf_req_valid && req_avail[cp_req_bank]);
  prefetch_taken_on_transfer :
  assert property (lane_prefetch && xb_req_ready |-> cp_pf_ready);
  demand_not_behind_prefetch :
  assert property (demand_valid |-> !lane_prefetch);
  no_prefetch_grant :
  assert property (core_gnt_valid |-> core_gnt_opcode != OPC_PREFETCH);

  // buffers never overflow, so the bank counts its credits right
  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    int   gntd_beats;
    int   gntn_count;
    int   snp_count;
    logic gntd_full;
    logic gntd_pop;
    logic gntn_pop;
    logic snp_pop;

    assign gntd_pop = gnt_transfer && gnt_select[b];
    assign gntn_pop = gnt_transfer && gnt_select[BANKS+b];
    assign snp_pop  = snp_transfer && snp_select[b];
    assign gntd_full = gntd_beats >= GNTD_BEATS;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gntd_beats <= 0;
        gntn_count <= 0;
        snp_count  <= 0;
      end else begin
        gntd_beats <= gntd_beats + int'(xb_gntd_valid[b]) - int'(gntd_pop);
        gntn_count <= gntn_count + int'(xb_gntn_valid[b]) - int'(gntn_pop);
        snp_count  <= snp_count + int'(xb_snp_valid[b]) - int'(snp_pop);
      end
    end

    gntd_buffer_bound :
    assert property (gntd_beats <= GNTD_BEATS);
    gntn_buffer_bound :
    assert property (gntn_count <= GNTN_SLOTS);
    snoop_buffer_bound :
    assert property (snp_count <= SNP_SLOTS);
  end

endmodule

bind yl2_cport yl2_cport_sva u_cport_sva (.*);
