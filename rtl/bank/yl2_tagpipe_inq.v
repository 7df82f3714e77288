module yl2_tagpipe_inq #(
    parameter SETS   = 512,
    parameter AMO_EN = 1
) (
    input clk,
    input rst_n,

    input         xb_req_valid,
    input [ 61:0] xb_req_hdr,
    input [255:0] xb_req_data,
    input [ 31:0] xb_req_mask,
    input         xb_req_poison,
    input         xb_req_last,

    input         xb_evict_valid,
    input [ 61:0] xb_evict_hdr,
    input [255:0] xb_evict_data,
    input         xb_evict_poison,
    input         xb_evict_last,

    output [8:0] bk_req_credit,
    output [7:0] bk_evict_credit,

    input         pick_enable_t0,
    input  [ 8:0] gntd_ok_t0,
    input  [ 8:0] gntn_ok_t0,
    input  [ 8:0] block_t0,
    output        pick_valid_t0,
    output [ 5:0] pick_slot_t0,
    output [61:0] pick_hdr_t0,
    output        pick_evict_t0,
    output        pick_ecc_replayed_t0,
    output        pick_owner_t0,
    output        pick_take_gntd_t0,
    output        pick_take_gntn_t0,

    input       done_valid_t3,
    input [5:0] done_slot_t3,
    input [1:0] done_action_t3,
    input [1:0] done_wait_t3,
    input [5:0] done_entry_t3,
    input       done_ecc_t3,
    input       done_owner_t3,

    input                    ms_retire_valid,
    input [             5:0] ms_retire_idx,
    input [$clog2(SETS)-1:0] ms_retire_set,
    input                    ms_held_valid,
    input [             5:0] ms_held_idx,
    input                    mm_wb_freed,
    input                    svc_set_left_valid,
    input [$clog2(SETS)-1:0] svc_set_left,

    output [511:0] payload_data_t4,
    output [ 63:0] payload_mask_t4,
    output [  1:0] payload_poison_t4
);

  // slot state
  wire [51:0] occupied;
  wire        req_start;
  wire [ 5:0] req_slot;
  wire        req_open;
  wire        req_beat;
  wire        evict_start;
  wire [ 5:0] evict_slot;
  wire        evict_open;
  wire [51:0] ready_eligible;
  wire [51:0] queued_eligible;
  wire [51:0] owner;
  wire [51:0] replay_pick;
  wire [51:0] source_pick;
  wire [51:0] core_pick;

  yl2_tagpipe_slot #(
      .SETS  (SETS),
      .AMO_EN(AMO_EN)
  ) u_slot (
      .clk                 (clk),
      .rst_n               (rst_n),
      .xb_req_valid        (xb_req_valid),
      .xb_req_hdr          (xb_req_hdr),
      .xb_req_last         (xb_req_last),
      .xb_evict_valid      (xb_evict_valid),
      .xb_evict_hdr        (xb_evict_hdr),
      .xb_evict_last       (xb_evict_last),
      .bk_req_credit       (bk_req_credit),
      .bk_evict_credit     (bk_evict_credit),
      .pick_enable_t0      (pick_enable_t0),
      .gntd_ok_t0          (gntd_ok_t0),
      .gntn_ok_t0          (gntn_ok_t0),
      .block_t0            (block_t0),
      .pick_valid_t0       (pick_valid_t0),
      .pick_slot_t0        (pick_slot_t0),
      .pick_hdr_t0         (pick_hdr_t0),
      .pick_evict_t0       (pick_evict_t0),
      .pick_ecc_replayed_t0(pick_ecc_replayed_t0),
      .pick_owner_t0       (pick_owner_t0),
      .pick_take_gntd_t0   (pick_take_gntd_t0),
      .pick_take_gntn_t0   (pick_take_gntn_t0),
      .done_valid_t3       (done_valid_t3),
      .done_slot_t3        (done_slot_t3),
      .done_action_t3      (done_action_t3),
      .done_wait_t3        (done_wait_t3),
      .done_entry_t3       (done_entry_t3),
      .done_ecc_t3         (done_ecc_t3),
      .done_owner_t3       (done_owner_t3),
      .ms_retire_valid     (ms_retire_valid),
      .ms_retire_idx       (ms_retire_idx),
      .ms_retire_set       (ms_retire_set),
      .ms_held_valid       (ms_held_valid),
      .ms_held_idx         (ms_held_idx),
      .mm_wb_freed         (mm_wb_freed),
      .svc_set_left_valid  (svc_set_left_valid),
      .svc_set_left        (svc_set_left),
      .occupied            (occupied),
      .req_start           (req_start),
      .req_slot            (req_slot),
      .req_open            (req_open),
      .req_beat            (req_beat),
      .evict_start         (evict_start),
      .evict_slot          (evict_slot),
      .evict_open          (evict_open),
      .ready_eligible      (ready_eligible),
      .queued_eligible     (queued_eligible),
      .owner               (owner),
      .replay_pick         (replay_pick),
      .source_pick         (source_pick),
      .core_pick           (core_pick)
  );

  // arrival order
  yl2_tagpipe_age u_age (
      .clk            (clk),
      .rst_n          (rst_n),
      .occupied       (occupied),
      .req_start      (req_start),
      .req_slot       (req_slot),
      .evict_start    (evict_start),
      .evict_slot     (evict_slot),
      .ready_eligible (ready_eligible),
      .queued_eligible(queued_eligible),
      .owner          (owner),
      .replay_pick    (replay_pick),
      .source_pick    (source_pick),
      .core_pick      (core_pick)
  );

  // payload arrays
  yl2_tagpipe_pay u_pay (
      .clk              (clk),
      .rst_n            (rst_n),
      .xb_req_valid     (xb_req_valid),
      .xb_req_data      (xb_req_data),
      .xb_req_mask      (xb_req_mask),
      .xb_req_poison    (xb_req_poison),
      .req_slot         (req_slot),
      .req_open         (req_open),
      .req_beat         (req_beat),
      .xb_evict_valid   (xb_evict_valid),
      .xb_evict_data    (xb_evict_data),
      .xb_evict_poison  (xb_evict_poison),
      .evict_slot       (evict_slot),
      .evict_open       (evict_open),
      .done_valid_t3    (done_valid_t3),
      .done_slot_t3     (done_slot_t3),
      .payload_data_t4  (payload_data_t4),
      .payload_mask_t4  (payload_mask_t4),
      .payload_poison_t4(payload_poison_t4)
  );

endmodule
