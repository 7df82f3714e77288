// lane counters shared by the core port monitors and the bank monitors
package yl2_perf_pkg;
  bit lane_window[4];
  longint unsigned lane_held[4];
  longint unsigned lane_cycles[4];
endpackage

module yl2_bank_perf #(
    parameter int BANK = 0,
    parameter int ENTRIES = 32,
    parameter int WB_ENTRIES = 32,
    parameter int WR_SLOTS = 16,
    parameter int SLOTS = 52,
    parameter int REQ_SLOTS = 36,
    parameter int SET_W = 9
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic alloc_valid,
    input logic [5:0] alloc_idx,
    input logic ar_valid,
    input logic ar_ready,
    input logic [4:0] ar_id,
    input logic r_valid,
    input logic r_ready,
    input logic [4:0] r_id,
    input logic r_last,
    input logic [ENTRIES:0] gnt_done,
    input logic cmp_valid,
    input logic cmp_ready,
    input logic [5:0] cmp_idx,
    input logic retire_valid,
    input logic [5:0] retire_idx,
    input logic [WB_ENTRIES-1:0] wb_valid,
    input logic [WR_SLOTS-1:0] slot_valid,
    input logic [WB_ENTRIES-1:0] wb_complete,
    input logic [WB_ENTRIES-1:0] wb_cleared,
    input logic [WB_ENTRIES-1:0] wb_ready,
    input logic [WB_ENTRIES-1:0] wb_issued,
    input logic t3_done_valid,
    input logic t3_alloc_valid,
    input logic t3_merge_valid,
    input logic t3_merge_adopt,
    input logic [1:0] t3_action,
    input logic [1:0] t3_wait,
    input logic pick_valid,
    input logic wq_ready,
    input logic [7:0] snoop_block,
    input logic [SLOTS-1:0] slot_occupied,
    input logic [SLOTS-1:0] slot_arrived,
    input logic [SLOTS-1:0] slot_credit_ok,
    input logic [1:0] slot_phase[0:SLOTS-1],
    input logic [ENTRIES-1:0] entry_active,
    input logic pick_evict,
    input logic [3:0] pick_opcode,
    input logic state_write,
    input logic t4_write,
    input logic t3_row_write,
    input logic t3_age_write,
    input logic pick_enable,
    input logic wq_urgent,
    input logic data_hold,
    input logic gntn_bubble,
    input logic inq_pick,
    input logic [5:0] inq_slot,
    input logic [3:0] inq_opcode,
    input logic svc_pick,
    input logic [SLOTS-1:0] slot_wake,
    input logic [1:0] slot_wait[0:SLOTS-1],
    input logic [61:0] slot_header[0:SLOTS-1],
    input logic [SET_W-1:0] retire_set,
    input logic [5:0] t3_slot,
    input logic t3_ecc,
    input logic t3_ecc_quiet
);

  localparam logic [1:0] ACT_FREE = 2'd0;
  localparam logic [1:0] ACT_PARK = 2'd1;
  localparam logic [1:0] ACT_REPLAY = 2'd2;
  localparam logic [1:0] WAIT_ENTRY = 2'd0;
  localparam logic [1:0] WAIT_ANY = 2'd1;
  localparam logic [1:0] WAIT_SET = 2'd2;
  localparam logic [1:0] WAIT_WB = 2'd3;
  localparam logic [1:0] PHASE_QUEUED = 2'd0;
  localparam logic [1:0] PHASE_PARKED = 2'd2;
  localparam logic [1:0] PHASE_READY = 2'd3;
  localparam logic [3:0] OPC_PREFETCH = 4'd8;
  localparam int SET_LSB = 8;

  typedef enum int {
    PH_ALLOC_AR,
    PH_AR_R,
    PH_R_GNT,
    PH_R_CMP,
    PH_R_RETIRE,
    PH_ALLOC_RETIRE,
    PHASES
  } phase_e;

  typedef enum int {
    BL_ENTRY,
    BL_WB,
    BL_CREDIT,
    BL_SET,
    BL_SNOOP,
    BL_WQ,
    BLOCKS
  } block_e;

  // why a slot became ready for T0 again
  typedef enum int {
    RS_ENTRY,
    RS_ANY,
    RS_SET_RETIRE,
    RS_SET_SERVICE,
    RS_WB,
    RS_RACE,
    RS_ECC,
    RS_OTHER,
    REASONS
  } reason_e;

  typedef enum int {
    LK_NEW,
    LK_PREFETCH,
    LK_REPLAY,
    LK_EVICT,
    LK_SERVICE,
    KINDS
  } kind_e;

  typedef enum int {
    PK_MERGE,
    PK_OWN,
    PK_HELD,
    PK_ANY,
    PK_SET,
    PK_WB,
    PK_RACE,
    PK_ECC,
    OUTCOMES
  } park_e;

  // every cycle without a lookup falls in exactly one of these
  typedef enum int {
    ID_WQ_FULL,
    ID_WQ_DRAIN,
    ID_DATA,
    ID_BUBBLE,
    ID_CREDIT,
    ID_SNOOP,
    ID_EMPTY,
    ID_PARKED,
    ID_PIPE,
    IDLES
  } idle_e;

  bit enabled;
  longint unsigned cycle;
  longint unsigned t_alloc[ENTRIES];
  longint unsigned t_ar[ENTRIES];
  longint unsigned t_last[ENTRIES];
  bit seen_alloc[ENTRIES];
  bit seen_ar[ENTRIES];
  bit seen_first[ENTRIES];
  bit seen_last[ENTRIES];
  bit seen_gnt[ENTRIES];
  bit seen_cmp[ENTRIES];
  longint unsigned phase_sum[PHASES];
  longint unsigned phase_count[PHASES];
  longint unsigned block_cycles[BLOCKS];
  longint unsigned wb_sum;
  int wb_peak;
  longint unsigned slot_sum;
  int slot_peak;
  longint unsigned wb_data_sum;
  longint unsigned wb_release_sum;
  longint unsigned wb_ready_sum;
  logic [ENTRIES-1:0] active_q;
  longint unsigned entry_sum;
  int entry_peak;
  longint unsigned lookups;
  longint unsigned lookups_evict;
  longint unsigned lookups_prefetch;
  longint unsigned state_writes;
  longint unsigned t4_writes;
  longint unsigned age_writes;
  longint unsigned merges;
  longint unsigned adoptions;
  logic [ENTRIES-1:0] gnt_done_q;
  reason_e ready_reason[SLOTS];
  bit pipe_replay[SLOTS];
  reason_e pipe_reason[SLOTS];
  longint unsigned kind_count[KINDS];
  longint unsigned replay_count[REASONS];
  longint unsigned replay_repeat[REASONS];
  longint unsigned park_count[OUTCOMES];
  longint unsigned idle_count[IDLES];
  longint unsigned occupied_sum;
  longint unsigned parked_sum[4];

  logic [4:0] alloc_entry;
  logic [4:0] cmp_entry;
  logic [4:0] retire_entry;
  logic [SLOTS-1:0] slot_waiting;
  logic [SLOTS-1:0] slot_snooped;
  logic [SLOTS-1:0] slot_parked;
  logic credit_held;

  assign alloc_entry  = alloc_idx[4:0];
  assign cmp_entry    = cmp_idx[4:0];
  assign retire_entry = retire_idx[4:0];

  // requests that T0 could choose but for a grant credit
  always_comb begin
    for (int s = 0; s < SLOTS; s++)
    slot_waiting[s] = slot_occupied[s] && slot_arrived[s] && !slot_credit_ok[s] &&
        (slot_phase[s] == PHASE_QUEUED || slot_phase[s] == PHASE_READY);
  end
  assign credit_held = |slot_waiting;

  // a snoop block stops both credits of its core, so a waiting slot of that core waits for the snoop
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      int core;
      core = core_of(s);
      slot_snooped[s] = slot_waiting[s] && core < 8 && snoop_block[core[2:0]];
      slot_parked[s]  = slot_occupied[s] && slot_phase[s] == PHASE_PARKED;
    end
  end

  initial enabled = $test$plusargs("perf_phases");

  // core of a slot, or 8 for the I/O port's request slots
  function automatic int core_of(int slot);
    return slot < REQ_SLOTS ? slot / 4 : (slot - REQ_SLOTS) / 2;
  endfunction

  // controls for the performance tests
  function automatic void start();
    cycle = 0;
    wb_sum = 0;
    wb_peak = 0;
    slot_sum = 0;
    slot_peak = 0;
    wb_data_sum = 0;
    wb_release_sum = 0;
    wb_ready_sum = 0;
    entry_sum = 0;
    entry_peak = 0;
    lookups = 0;
    lookups_evict = 0;
    lookups_prefetch = 0;
    state_writes = 0;
    t4_writes = 0;
    age_writes = 0;
    yl2_perf_pkg::lane_held[BANK] = 0;
    yl2_perf_pkg::lane_cycles[BANK] = 0;
    yl2_perf_pkg::lane_window[BANK] = 1'b1;
    merges = 0;
    adoptions = 0;
    for (int p = 0; p < PHASES; p++) begin
      phase_sum[p]   = 0;
      phase_count[p] = 0;
    end
    for (int b = 0; b < BLOCKS; b++) block_cycles[b] = 0;
    for (int k = 0; k < KINDS; k++) kind_count[k] = 0;
    for (int r = 0; r < REASONS; r++) begin
      replay_count[r]  = 0;
      replay_repeat[r] = 0;
    end
    for (int o = 0; o < OUTCOMES; o++) park_count[o] = 0;
    for (int i = 0; i < IDLES; i++) idle_count[i] = 0;
    occupied_sum = 0;
    for (int w = 0; w < 4; w++) parked_sum[w] = 0;
    enabled = 1'b1;
  endfunction

  function automatic void stop();
    enabled = 1'b0;
    yl2_perf_pkg::lane_window[BANK] = 1'b0;
  endfunction

  function automatic real mean(phase_e phase);
    return phase_count[phase] == 0 ? 0.0 : real'(phase_sum[phase]) / real'(phase_count[phase]);
  endfunction

  function automatic real wb_average();
    return cycle == 0 ? 0.0 : real'(wb_sum) / real'(cycle);
  endfunction

  function automatic real per_cycle(longint unsigned count);
    return cycle == 0 ? 0.0 : real'(count) / real'(cycle);
  endfunction

  function automatic void report();
    longint unsigned replays = 0;
    longint unsigned repeats = 0;
    longint unsigned idle = 0;
    longint unsigned held = 0;
    longint unsigned offered_none = 0;
    for (int r = 0; r < REASONS; r++) begin
      replays += replay_count[r];
      repeats += replay_repeat[r];
    end
    for (int i = 0; i < IDLES; i++) idle += idle_count[i];
    for (int i = ID_WQ_FULL; i <= ID_BUBBLE; i++) held += idle_count[i];
    for (int i = ID_EMPTY; i <= ID_PIPE; i++) offered_none += idle_count[i];
    $display("PERF bank %0d phases over %0d cycles: allocation to AR %0.1f, AR to first R %0.1f, last R to grant %0.1f, to completion write %0.1f, to release %0.1f, allocation to release %0.1f (%0d fills)",
             BANK, cycle, mean(PH_ALLOC_AR), mean(PH_AR_R), mean(PH_R_GNT), mean(PH_R_CMP),
             mean(PH_R_RETIRE), mean(PH_ALLOC_RETIRE), phase_count[PH_R_RETIRE]);
    $display("PERF bank %0d writeback line entries in use: %0.2f average, %0d peak; AXI write slots in use: %0.2f average, %0d peak; %0d reads adopted by prefetch entries, %0d merged",
             BANK, wb_average(), wb_peak, per_cycle(slot_sum), slot_peak, adoptions, merges);
    $display("PERF bank %0d writeback line entries before their write: %0.2f waiting for data, %0.2f for a release, %0.2f for a slot or the AW queue (average)",
             BANK, per_cycle(wb_data_sum), per_cycle(wb_release_sum), per_cycle(wb_ready_sum));
    $display("PERF bank %0d misses parked for no entry %0d, no writeback entry %0d, set conflict %0d; cycles T0 idle for a grant credit %0d, for a snoop block %0d, write queue full %0d",
             BANK, block_cycles[BL_ENTRY], block_cycles[BL_WB], block_cycles[BL_SET],
             block_cycles[BL_CREDIT], block_cycles[BL_SNOOP], block_cycles[BL_WQ]);
    $display("PERF bank %0d miss entries in use: %0.2f average, %0d peak",
             BANK, per_cycle(entry_sum), entry_peak);
    $display("PERF bank %0d lookups per cycle %0.3f (evictions %0.3f, prefetches %0.3f); state array writes per cycle %0.3f (T4 %0.3f, of them with aging %0.3f, completions %0.3f)",
             BANK, per_cycle(lookups), per_cycle(lookups_evict), per_cycle(lookups_prefetch),
             per_cycle(state_writes), per_cycle(t4_writes), per_cycle(age_writes),
             per_cycle(state_writes - t4_writes));
    $display("PERF bank %0d core lanes held without credit: %0.2f%% of core cycles (%0d of %0d)",
             BANK, yl2_perf_pkg::lane_cycles[BANK] == 0 ? 0.0 :
             100.0 * real'(yl2_perf_pkg::lane_held[BANK]) / real'(yl2_perf_pkg::lane_cycles[BANK]),
             yl2_perf_pkg::lane_held[BANK], yl2_perf_pkg::lane_cycles[BANK]);
    $display("PERF bank %0d lookups by kind per cycle: new requests %0.3f, prefetches %0.3f, replays %0.3f, evictions %0.3f, services %0.3f",
             BANK, per_cycle(kind_count[LK_NEW]), per_cycle(kind_count[LK_PREFETCH]),
             per_cycle(kind_count[LK_REPLAY]), per_cycle(kind_count[LK_EVICT]),
             per_cycle(kind_count[LK_SERVICE]));
    $display("PERF bank %0d replays by wake %0d: one entry %0d, any entry %0d, entry of the set %0d, service left the set %0d, writeback entry %0d, wake during the lookup %0d, ECC %0d, other %0d",
             BANK, replays, replay_count[RS_ENTRY],
             replay_count[RS_ANY], replay_count[RS_SET_RETIRE], replay_count[RS_SET_SERVICE],
             replay_count[RS_WB], replay_count[RS_RACE], replay_count[RS_ECC],
             replay_count[RS_OTHER]);
    $display("PERF bank %0d replays parked again without an entry or merge %0d: one entry %0d, any entry %0d, entry of the set %0d, service left the set %0d, writeback entry %0d, wake during the lookup %0d, ECC %0d, other %0d",
             BANK, repeats, replay_repeat[RS_ENTRY],
             replay_repeat[RS_ANY], replay_repeat[RS_SET_RETIRE],
             replay_repeat[RS_SET_SERVICE], replay_repeat[RS_WB], replay_repeat[RS_RACE],
             replay_repeat[RS_ECC], replay_repeat[RS_OTHER]);
    $display("PERF bank %0d parks at T3: merged %0d, on its own entry %0d, line held by an entry %0d, no entry %0d, set %0d, no writeback entry %0d; replayed at once for a wake during the lookup %0d, ECC %0d",
             BANK, park_count[PK_MERGE], park_count[PK_OWN], park_count[PK_HELD],
             park_count[PK_ANY], park_count[PK_SET], park_count[PK_WB], park_count[PK_RACE],
             park_count[PK_ECC]);
    $display("PERF bank %0d input slots occupied %0.2f average, parked %0.2f on one entry, %0.2f on any entry, %0.2f on the set, %0.2f on a writeback entry",
             BANK, per_cycle(occupied_sum), per_cycle(parked_sum[WAIT_ENTRY]),
             per_cycle(parked_sum[WAIT_ANY]), per_cycle(parked_sum[WAIT_SET]),
             per_cycle(parked_sum[WAIT_WB]));
    $display("PERF bank %0d T0 idle %0d cycles: held by the stage %0d (write queue full %0d, write queue drain %0d, data queues near full %0d, grant lane bubble %0d), a grant credit %0d, a snoop block %0d, queue offers nothing eligible %0d (queue empty %0d, some parked %0d, the rest in the pipeline or arriving %0d)",
             BANK, idle, held,
             idle_count[ID_WQ_FULL], idle_count[ID_WQ_DRAIN], idle_count[ID_DATA],
             idle_count[ID_BUBBLE], idle_count[ID_CREDIT], idle_count[ID_SNOOP],
             offered_none, idle_count[ID_EMPTY], idle_count[ID_PARKED],
             idle_count[ID_PIPE]);
  endfunction

  // entry events
  always @(posedge clk) begin
    if (!rst_n || !init_done) begin
      gnt_done_q = '0;
      active_q = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        seen_alloc[e] = 1'b0;
        seen_ar[e] = 1'b0;
        seen_first[e] = 1'b0;
        seen_last[e] = 1'b0;
        seen_gnt[e] = 1'b0;
        seen_cmp[e] = 1'b0;
      end
    end else if (enabled) begin
      cycle++;

      if (ar_valid && ar_ready && seen_alloc[ar_id]) begin
        phase_sum[PH_ALLOC_AR] += cycle - t_alloc[ar_id];
        phase_count[PH_ALLOC_AR]++;
        t_ar[ar_id] = cycle;
        seen_ar[ar_id] = 1'b1;
      end
      if (r_valid && r_ready && seen_ar[r_id]) begin
        if (!seen_first[r_id]) begin
          phase_sum[PH_AR_R] += cycle - t_ar[r_id];
          phase_count[PH_AR_R]++;
        end
        seen_first[r_id] = 1'b1;
        if (r_last) begin
          t_last[r_id] = cycle;
          seen_last[r_id] = 1'b1;
        end
      end
      for (int e = 0; e < ENTRIES; e++) begin
        if (gnt_done[e] && !gnt_done_q[e] && seen_last[e] && !seen_gnt[e]) begin
          phase_sum[PH_R_GNT] += cycle - t_last[e];
          phase_count[PH_R_GNT]++;
          seen_gnt[e] = 1'b1;
        end
      end
      gnt_done_q = gnt_done[ENTRIES-1:0];
      if (cmp_valid && cmp_ready && !cmp_idx[5] && seen_last[cmp_entry] && !seen_cmp[cmp_entry])
      begin
        phase_sum[PH_R_CMP] += cycle - t_last[cmp_entry];
        phase_count[PH_R_CMP]++;
        seen_cmp[cmp_entry] = 1'b1;
      end
      // an entry is free once it leaves the active set, which it does a cycle after its release
      for (int e = 0; e < ENTRIES; e++) begin
        if (active_q[e] && !entry_active[e]) begin
          if (seen_last[e]) begin
            phase_sum[PH_R_RETIRE] += cycle - 1 - t_last[e];
            phase_count[PH_R_RETIRE]++;
            phase_sum[PH_ALLOC_RETIRE] += cycle - 1 - t_alloc[e];
            phase_count[PH_ALLOC_RETIRE]++;
          end
          seen_alloc[e] = 1'b0;
          seen_ar[e] = 1'b0;
          seen_first[e] = 1'b0;
          seen_last[e] = 1'b0;
        end
      end
      if (alloc_valid && !alloc_idx[5]) begin
        t_alloc[alloc_entry] = cycle;
        seen_alloc[alloc_entry] = 1'b1;
        seen_ar[alloc_entry] = 1'b0;
        seen_first[alloc_entry] = 1'b0;
        seen_last[alloc_entry] = 1'b0;
        seen_gnt[alloc_entry] = 1'b0;
        seen_cmp[alloc_entry] = 1'b0;
      end

      // writeback entries in use
      wb_sum += longint'($countones(wb_valid));
      if (int'($countones(wb_valid)) > wb_peak) wb_peak = int'($countones(wb_valid));
      slot_sum += longint'($countones(slot_valid));
      wb_data_sum += longint'($countones(wb_valid & ~wb_issued & ~wb_complete));
      wb_release_sum += longint'($countones(wb_valid & ~wb_issued & wb_complete & ~wb_cleared));
      wb_ready_sum += longint'($countones(wb_ready));
      if (int'($countones(slot_valid)) > slot_peak) slot_peak = int'($countones(slot_valid));

      // miss entries in use
      entry_sum += longint'($countones(entry_active));
      if (int'($countones(entry_active)) > entry_peak)
        entry_peak = int'($countones(entry_active));

      // lookups and state array writes
      if (pick_valid) begin
        lookups++;
        if (pick_evict) lookups_evict++;
        else if (pick_opcode == 4'd8) lookups_prefetch++;
      end
      if (state_write) state_writes++;
      if (t4_write) t4_writes++;
      if (t3_row_write && t3_age_write) age_writes++;

      if (t3_merge_valid && t3_merge_adopt) adoptions++;
      else if (t3_merge_valid) merges++;

      // misses that found no resource to allocate with
      if (t3_done_valid && !t3_alloc_valid && t3_action == ACT_PARK) begin
        if (t3_wait == WAIT_ANY) block_cycles[BL_ENTRY]++;
        if (t3_wait == WAIT_WB) block_cycles[BL_WB]++;
        if (t3_wait == WAIT_SET) block_cycles[BL_SET]++;
      end

      // cycles in which T0 issues nothing while requests wait
      if (!pick_valid && credit_held) block_cycles[BL_CREDIT]++;
      if (!pick_valid && snoop_block != '0) block_cycles[BL_SNOOP]++;
      if (!wq_ready) block_cycles[BL_WQ]++;
    end
    if (rst_n && init_done) active_q = entry_active;
  end

  // wake reasons follow every slot from reset, so a window starts with them known
  always @(posedge clk) begin
    if (!rst_n || !init_done) begin
      for (int s = 0; s < SLOTS; s++) begin
        ready_reason[s] = RS_OTHER;
        pipe_replay[s]  = 1'b0;
        pipe_reason[s]  = RS_OTHER;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_occupied[s] && slot_phase[s] == PHASE_PARKED && slot_wake[s]) begin
          case (slot_wait[s])
            WAIT_ENTRY: ready_reason[s] = RS_ENTRY;
            WAIT_ANY: ready_reason[s] = RS_ANY;
            WAIT_SET:
            ready_reason[s] = retire_valid && retire_set == slot_header[s][SET_LSB+:SET_W] ?
                RS_SET_RETIRE : RS_SET_SERVICE;
            default: ready_reason[s] = RS_WB;
          endcase
        end
      end

      // lookups by kind
      if (inq_pick) begin
        pipe_replay[inq_slot] = slot_phase[inq_slot] == PHASE_READY;
        pipe_reason[inq_slot] = ready_reason[inq_slot];
        if (enabled) begin
          if (pipe_replay[inq_slot]) begin
            kind_count[LK_REPLAY]++;
            replay_count[ready_reason[inq_slot]]++;
          end else if (pick_evict) kind_count[LK_EVICT]++;
          else if (inq_opcode == OPC_PREFETCH) kind_count[LK_PREFETCH]++;
          else kind_count[LK_NEW]++;
        end
      end
      if (svc_pick && enabled) kind_count[LK_SERVICE]++;

      // outcome at T3
      if (t3_done_valid) begin
        if (enabled && pipe_replay[t3_slot] && t3_action != ACT_FREE && !t3_alloc_valid &&
            !t3_merge_valid)
          replay_repeat[pipe_reason[t3_slot]]++;
        if (enabled && t3_action == ACT_PARK) begin
          if (t3_merge_valid && !t3_merge_adopt) park_count[PK_MERGE]++;
          else if (t3_alloc_valid) park_count[PK_OWN]++;
          else if (t3_wait == WAIT_ENTRY) park_count[PK_HELD]++;
          else if (t3_wait == WAIT_ANY) park_count[PK_ANY]++;
          else if (t3_wait == WAIT_SET) park_count[PK_SET]++;
          else park_count[PK_WB]++;
        end
        if (enabled && t3_action == ACT_REPLAY) begin
          if (t3_ecc || t3_ecc_quiet) park_count[PK_ECC]++;
          else park_count[PK_RACE]++;
        end
        if (t3_action == ACT_REPLAY) ready_reason[t3_slot] = t3_ecc || t3_ecc_quiet ? RS_ECC : RS_RACE;
        else if (t3_action != ACT_PARK && t3_action != ACT_FREE) ready_reason[t3_slot] = RS_OTHER;
        pipe_replay[t3_slot] = 1'b0;
      end

      // input slots
      if (enabled) begin
        occupied_sum += longint'($countones(slot_occupied));
        for (int s = 0; s < SLOTS; s++) if (slot_parked[s]) parked_sum[slot_wait[s]]++;
      end

      // cycles without a lookup
      if (enabled && !pick_valid) begin
        if (!pick_enable) begin
          if (!wq_ready) idle_count[ID_WQ_FULL]++;
          else if (wq_urgent) idle_count[ID_WQ_DRAIN]++;
          else if (data_hold) idle_count[ID_DATA]++;
          else idle_count[ID_BUBBLE]++;
        end else if (|(slot_waiting & ~slot_snooped)) idle_count[ID_CREDIT]++;
        else if (|slot_snooped) idle_count[ID_SNOOP]++;
        else if (slot_occupied == '0) idle_count[ID_EMPTY]++;
        else if (|slot_parked) idle_count[ID_PARKED]++;
        else idle_count[ID_PIPE]++;
      end
    end
  end

  final begin
    if (enabled && $test$plusargs("perf_phases")) report();
  end

endmodule

bind yl2_bank yl2_bank_perf #(
    .BANK (BANK),
    .SET_W($clog2(SETS))
) u_yl2_bank_perf (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(dir_init_done),
    .alloc_valid(tp_alloc_valid_t3),
    .alloc_idx(ms_alloc_idx),
    .ar_valid(m_axi_arvalid),
    .ar_ready(m_axi_arready),
    .ar_id(m_axi_arid),
    .r_valid(m_axi_rvalid),
    .r_ready(m_axi_rready),
    .r_id(m_axi_rid),
    .r_last(m_axi_rlast),
    .gnt_done(u_mshr.u_ctl.gnt_done_q),
    .cmp_valid(ms_cmp_valid),
    .cmp_ready(tp_cmp_ready),
    .cmp_idx(ms_cmp_idx),
    .retire_valid(ms_retire_valid),
    .retire_idx(ms_retire_idx),
    .wb_valid(u_mem.wb_valid),
    .slot_valid(u_mem.slot_valid),
    .wb_complete(u_mem.data_complete),
    .wb_cleared(u_mem.cleared),
    .wb_ready(u_mem.write_ready),
    .wb_issued(u_mem.wb_issued),
    .t3_done_valid(u_tagpipe.done_valid_t3),
    .t3_alloc_valid(tp_alloc_valid_t3),
    .t3_merge_valid(tp_merge_valid_t3),
    .t3_merge_adopt(tp_merge_adopt_t3),
    .t3_action(u_tagpipe.u_dec.done_action_t3),
    .t3_wait(u_tagpipe.u_dec.done_wait_t3),
    .pick_valid(u_tagpipe.u_stage.pick_valid_t0),
    .wq_ready(u_tagpipe.u_stage.wq_in_ready),
    .snoop_block(sn_block_src),
    .slot_occupied(u_tagpipe.u_inq.u_slot.occupied),
    .slot_arrived(u_tagpipe.u_inq.u_slot.arrived),
    .slot_credit_ok(u_tagpipe.u_inq.u_slot.credit_ok),
    .slot_phase(u_tagpipe.u_inq.u_slot.phase),
    .entry_active(u_mshr.act_q[31:0]),
    .pick_evict(u_tagpipe.pick_evict_t0),
    .pick_opcode(u_tagpipe.u_stage.pick_hdr_t0[51:48]),
    .state_write(u_tagpipe.u_stage.w_valid),
    .t4_write(u_tagpipe.u_stage.t4_row_valid),
    .t3_row_write(u_tagpipe.t3_valid && u_tagpipe.row_write_t3),
    .t3_age_write(u_tagpipe.u_dec.age_state_mask != '0),
    .pick_enable(u_tagpipe.u_stage.pick_enable_t0),
    .wq_urgent(u_tagpipe.u_stage.wq_urgent),
    .data_hold(dt_hold),
    .gntn_bubble(u_tagpipe.u_stage.gntn_bubble),
    .inq_pick(u_tagpipe.inq_valid_t0),
    .inq_slot(u_tagpipe.pick_slot_t0),
    .inq_opcode(u_tagpipe.inq_hdr_t0[51:48]),
    .svc_pick(u_tagpipe.svc_pick_t0),
    .slot_wake(u_tagpipe.u_inq.u_slot.wake),
    .slot_wait(u_tagpipe.u_inq.u_slot.wait_kind),
    .slot_header(u_tagpipe.u_inq.u_slot.header),
    .retire_set(ms_retire_set),
    .t3_slot(u_tagpipe.t3_slot),
    .t3_ecc(u_tagpipe.done_ecc_t3),
    .t3_ecc_quiet(u_tagpipe.u_dec.ecc_quiet)
);

// A core's request lane is held when its head request is for a bank that has no request credit
// left for it, so requests to the other banks wait too.
module yl2_lane_perf (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic req_valid,
    input logic req_evict,
    input logic req_first,
    input logic [1:0] req_bank,
    input logic [3:0] req_avail
);

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      for (int bank = 0; bank < 4; bank++)
      if (yl2_perf_pkg::lane_window[bank]) yl2_perf_pkg::lane_cycles[bank]++;
      if (req_valid && !req_evict && req_first && !req_avail[req_bank] &&
          yl2_perf_pkg::lane_window[req_bank])
        yl2_perf_pkg::lane_held[req_bank]++;
    end
  end

endmodule

bind yl2_cport yl2_lane_perf u_yl2_lane_perf (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .req_valid(core_req_valid),
    .req_evict(1'b0),
    .req_first(req_first_q),
    .req_bank(req_bank),
    .req_avail(req_avail)
);
