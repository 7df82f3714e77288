module yl2_tagpipe_age (
    clk,
    rst_n,
    occupied,
    req_start,
    req_slot,
    evict_start,
    evict_slot,
    ready_eligible,
    queued_eligible,
    owner,
    replay_pick,
    source_pick,
    core_pick
);

  // the shared constants are included whole
  /* verilator lint_off UNUSEDPARAM */
  `include "yl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REQ_SLOTS = YL2_SRCS * YL2_REQ_SLOTS;
  localparam EVICT_SLOTS = YL2_CORES * YL2_EVICT_SLOTS;
  localparam SLOTS = REQ_SLOTS + EVICT_SLOTS;
  localparam SLOT_W = 6;

  input clk;
  input rst_n;
  input [SLOTS-1:0] occupied;
  input req_start;
  input [SLOT_W-1:0] req_slot;
  input evict_start;
  input [SLOT_W-1:0] evict_slot;
  input [SLOTS-1:0] ready_eligible;
  input [SLOTS-1:0] queued_eligible;
  input [SLOTS-1:0] owner;
  output reg [SLOTS-1:0] replay_pick;
  output reg [SLOTS-1:0] source_pick;
  output reg [SLOTS-1:0] core_pick;

  // older[i][j] is set when slot j arrived before slot i. Of two occupied
  // slots exactly one is older, so only the pairs j < i are stored (below)
  // and older[j][i] is read as the complement. A pair with a free slot may
  // hold either value, because it is written again when that slot is taken.
  reg [SLOTS-1:0] below[0:SLOTS-1];
  reg [SLOTS-1:0] older[0:SLOTS-1];

  integer row;
  integer column;
  always @(*) begin
    for (row = 0; row < SLOTS; row = row + 1) begin
      for (column = 0; column < SLOTS; column = column + 1) begin
        if (column < row) older[row][column] = below[row][column];
        else if (column > row) older[row][column] = !below[column][row];
        else older[row][column] = 1'b0;
      end
    end
  end

  // Woken requesters of held entries go first, oldest first, then the other
  // woken requests. The order is built from flops only, so the eligible
  // inputs see no more logic than the age compare.
  reg [SLOTS-1:0] ahead[0:SLOTS-1];
  integer waiter;
  integer rival;
  always @(*) begin
    for (waiter = 0; waiter < SLOTS; waiter = waiter + 1) begin
      for (rival = 0; rival < SLOTS; rival = rival + 1) begin
        ahead[waiter][rival] = owner[rival] ? (!owner[waiter] || older[waiter][rival]) :
            (!owner[waiter] && older[waiter][rival]);
      end
    end
  end

  // oldest woken request
  integer replay;
  always @(*) begin
    for (replay = 0; replay < SLOTS; replay = replay + 1) begin
      replay_pick[replay] = ready_eligible[replay] &&
          ((ready_eligible & ahead[replay]) == {SLOTS{1'b0}});
    end
  end

  // oldest queued request per source
  reg [SLOTS-1:0] group_mask;
  integer source;
  integer member;
  always @(*) begin
    source_pick = {SLOTS{1'b0}};
    group_mask  = {SLOTS{1'b0}};
    for (source = 0; source < YL2_SRCS; source = source + 1) begin
      group_mask = {{SLOTS - YL2_REQ_SLOTS{1'b0}}, {YL2_REQ_SLOTS{1'b1}}} << (source * YL2_REQ_SLOTS);
      for (member = 0; member < YL2_REQ_SLOTS; member = member + 1) begin
        source_pick[source*YL2_REQ_SLOTS+member] = queued_eligible[source*YL2_REQ_SLOTS+member] &&
            ((queued_eligible & group_mask & older[source*YL2_REQ_SLOTS+member]) == {SLOTS{1'b0}});
      end
    end
  end

  // older queued eviction per core
  integer core;
  integer first;
  always @(*) begin
    core_pick = {SLOTS{1'b0}};
    for (core = 0; core < YL2_CORES; core = core + 1) begin
      first = REQ_SLOTS + core * YL2_EVICT_SLOTS;
      core_pick[first] = queued_eligible[first] &&
          !(queued_eligible[first+1] && older[first][first+1]);
      core_pick[first+1] = queued_eligible[first+1] && !core_pick[first];
    end
  end

  // age order, a new slot is younger than every occupied slot, and an
  // eviction is younger than a request that starts in the same cycle
  integer slot;
  integer other;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        below[slot] <= {SLOTS{1'b0}};
      end
    end else begin
      for (slot = 1; slot < SLOTS; slot = slot + 1) begin
        for (other = 0; other < slot; other = other + 1) begin
          if (evict_start && (evict_slot == slot[SLOT_W-1:0])) begin
            below[slot][other] <= occupied[other] || (req_start && (req_slot == other[SLOT_W-1:0]));
          end else if (req_start && (req_slot == slot[SLOT_W-1:0])) begin
            below[slot][other] <= occupied[other];
          end else if ((req_start && (req_slot == other[SLOT_W-1:0])) ||
                       (evict_start && (evict_slot == other[SLOT_W-1:0]))) begin
            below[slot][other] <= 1'b0;
          end
        end
      end
    end
  end

endmodule
