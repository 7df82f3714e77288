module yl2_tagpipe_inq_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        pick_enable_t0,
    input logic [ 8:0] block_t0,
    input logic        pick_valid_t0,
    input logic [ 5:0] pick_slot_t0,
    input logic        done_valid_t3,
    input logic [ 5:0] done_slot_t3,
    input logic [ 1:0] done_action_t3,
    input logic        done_owner_t3,
    input logic [51:0] occupied,
    input logic [51:0] owner,
    input logic [51:0] arrived,
    input logic [ 1:0] phase          [0:51],
    input logic [51:0] older          [0:51]
);

  localparam int REQ_SLOTS = 36;
  localparam int SLOTS_PER_SOURCE = 4;
  localparam logic [6:0] WAIT_BOUND = 7'd36;
  localparam logic [6:0] BUDGET_MAX = 7'd127;
  localparam logic [1:0] PHASE_QUEUED = 2'd0;
  localparam logic [1:0] PHASE_READY = 2'd3;
  localparam logic [51:0] REQ_MASK = {16'd0, {REQ_SLOTS{1'b1}}};

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // T3 answers the lookup chosen three cycles earlier
  lookup_answered :
  assert property (done_valid_t3 == $past(pick_valid_t0, 3));
  answer_names_slot :
  assert property (done_valid_t3 |-> done_slot_t3 == $past(pick_slot_t0, 3));

  // only a request parks or replays as the requester of a held entry
  owner_outcome :
  assert property (done_valid_t3 && done_owner_t3 |-> done_action_t3 != 2'd0 && done_slot_t3 < 6'(REQ_SLOTS));

  // only occupied request slots hold the mark
  owner_is_request :
  assert property ((owner & ~(occupied & REQ_MASK)) == '0);

  // T3 keeps the mark of a held requester, or sets it anew
  logic done_slot_in_range;
  logic kept;
  logic set_anew;
  always_comb begin
    done_slot_in_range = done_slot_t3 < 6'd52;
    kept = done_valid_t3 && done_owner_t3 && done_slot_in_range && owner[done_slot_t3];
    set_anew = done_valid_t3 && done_owner_t3 && done_slot_in_range && !owner[done_slot_t3] &&
        occupied[done_slot_t3];
  end

  // A woken held requester is chosen within 36 counted cycles, plus one for
  // each mark kept or set anew on an older slot meanwhile (Held entries in the
  // microarchitecture document).
  for (genvar slot = 0; slot < REQ_SLOTS; slot++) begin : g_slot
    logic waiting;
    logic counted;
    logic chosen;
    logic [6:0] extra;
    logic [6:0] budget;

    always_comb begin
      waiting = occupied[slot] && owner[slot] && phase[slot] == PHASE_READY;
      counted = pick_enable_t0 && !block_t0[slot/SLOTS_PER_SOURCE];
      chosen = pick_valid_t0 && pick_slot_t0 == 6'(slot);
      extra = {6'd0, kept || (set_anew && older[slot][done_slot_t3])};
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) budget <= WAIT_BOUND;
      else if (waiting && !chosen) begin
        budget <= ((budget > BUDGET_MAX - extra) ? BUDGET_MAX : budget + extra) - {6'd0, counted};
      end else budget <= WAIT_BOUND;
    end

    release_in_time :
    assert property (waiting && counted && budget <= 7'd1 |-> chosen);

    // T0 chooses the slot or an older woken held requester
    logic ahead_chosen;
    always_comb begin
      ahead_chosen = pick_slot_t0 < 6'd52 && owner[pick_slot_t0] && older[slot][pick_slot_t0] &&
          phase[pick_slot_t0] == PHASE_READY;
    end

    oldest_held_first :
    assert property (waiting && counted |-> pick_valid_t0 && (chosen || ahead_chosen));
  end

  // The slots older than an occupied request slot are older than each of them too. The pairs
  // are folded into one flag, because a property per pair slows every run.
  logic order_broken;
  always_comb begin
    order_broken = 1'b0;
    for (int slot = 0; slot < REQ_SLOTS; slot++) begin
      for (int rival = 0; rival < REQ_SLOTS; rival++) begin
        if (occupied[slot] && occupied[rival] && older[slot][rival] &&
            (older[rival] & occupied & REQ_MASK & ~older[slot]) != '0) begin
          order_broken = 1'b1;
        end
      end
    end
  end

  order_transitive :
  assert property (!order_broken);

  // a slot is chosen only once its message has arrived
  logic [51:0] chosen_early;
  always_comb begin
    for (int slot = 0; slot < 52; slot++) begin
      chosen_early[slot] = occupied[slot] && phase[slot] != PHASE_QUEUED && !arrived[slot];
    end
  end

  arrived_before_queue :
  assert property (chosen_early == '0);

endmodule

bind yl2_tagpipe_inq yl2_tagpipe_inq_sva u_tagpipe_inq_sva (
    .*,
    .arrived(u_slot.arrived),
    .phase(u_slot.phase),
    .older(u_age.older)
);
