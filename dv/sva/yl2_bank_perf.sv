module yl2_bank_perf #(
    parameter int BANK = 0,
    parameter int ENTRIES = 32,
    parameter int WB_ENTRIES = 16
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
    input logic cmp_done_valid,
    input logic [5:0] cmp_done_idx,
    input logic retire_valid,
    input logic [5:0] retire_idx,
    input logic [WB_ENTRIES-1:0] wb_valid,
    input logic t3_done_valid,
    input logic t3_alloc_valid,
    input logic [1:0] t3_action,
    input logic [1:0] t3_wait,
    input logic wq_ready,
    input logic [7:0] snoop_block,
    input logic [8:0] gntd_avail
);

  localparam logic [1:0] ACT_PARK = 2'd1;
  localparam logic [1:0] WAIT_ANY = 2'd1;
  localparam logic [1:0] WAIT_SET = 2'd2;
  localparam logic [1:0] WAIT_WB = 2'd3;

  typedef enum int {
    PH_ALLOC_AR,
    PH_AR_R,
    PH_R_GNT,
    PH_R_CMP,
    PH_R_RETIRE,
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

  bit enabled;
  longint unsigned cycle;
  longint unsigned t_alloc[ENTRIES];
  longint unsigned t_ar[ENTRIES];
  longint unsigned t_last[ENTRIES];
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
  logic [ENTRIES-1:0] gnt_done_q;

  logic [4:0] alloc_entry;
  logic [4:0] cmp_entry;
  logic [4:0] retire_entry;

  assign alloc_entry  = alloc_idx[4:0];
  assign cmp_entry    = cmp_done_idx[4:0];
  assign retire_entry = retire_idx[4:0];

  initial enabled = $test$plusargs("perf_phases");

  function automatic void add(phase_e phase, longint unsigned start);
    phase_sum[phase] += cycle - start;
    phase_count[phase]++;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || !init_done) begin
      gnt_done_q <= '0;
      for (int e = 0; e < ENTRIES; e++) begin
        seen_ar[e] <= 1'b0;
        seen_first[e] <= 1'b0;
        seen_last[e] <= 1'b0;
        seen_gnt[e] <= 1'b0;
        seen_cmp[e] <= 1'b0;
      end
    end else if (enabled) begin
      cycle <= cycle + 1;
      gnt_done_q <= gnt_done[ENTRIES-1:0];

      // entry events
      if (alloc_valid && !alloc_idx[5]) begin
        t_alloc[alloc_entry] <= cycle;
        seen_ar[alloc_entry] <= 1'b0;
        seen_first[alloc_entry] <= 1'b0;
        seen_last[alloc_entry] <= 1'b0;
        seen_gnt[alloc_entry] <= 1'b0;
        seen_cmp[alloc_entry] <= 1'b0;
      end
      if (ar_valid && ar_ready) begin
        add(PH_ALLOC_AR, t_alloc[ar_id]);
        t_ar[ar_id] <= cycle;
        seen_ar[ar_id] <= 1'b1;
      end
      if (r_valid && r_ready && seen_ar[r_id]) begin
        if (!seen_first[r_id]) add(PH_AR_R, t_ar[r_id]);
        seen_first[r_id] <= 1'b1;
        if (r_last) begin
          t_last[r_id] <= cycle;
          seen_last[r_id] <= 1'b1;
        end
      end
      for (int e = 0; e < ENTRIES; e++) begin
        if (gnt_done[e] && !gnt_done_q[e] && seen_last[e] && !seen_gnt[e]) begin
          add(PH_R_GNT, t_last[e]);
          seen_gnt[e] <= 1'b1;
        end
      end
      if (cmp_done_valid && !cmp_done_idx[5] && seen_last[cmp_entry] && !seen_cmp[cmp_entry]) begin
        add(PH_R_CMP, t_last[cmp_entry]);
        seen_cmp[cmp_entry] <= 1'b1;
      end
      if (retire_valid && !retire_idx[5] && seen_last[retire_entry]) begin
        add(PH_R_RETIRE, t_last[retire_entry]);
        seen_last[retire_entry] <= 1'b0;
        seen_ar[retire_entry] <= 1'b0;
      end

      // writeback entries in use
      wb_sum <= wb_sum + longint'($countones(wb_valid));
      if (int'($countones(wb_valid)) > wb_peak) wb_peak <= int'($countones(wb_valid));

      // lookups that found no resource to allocate with
      if (t3_done_valid && !t3_alloc_valid && t3_action == ACT_PARK) begin
        if (t3_wait == WAIT_ANY) block_cycles[BL_ENTRY]++;
        if (t3_wait == WAIT_WB) block_cycles[BL_WB]++;
        if (t3_wait == WAIT_SET) block_cycles[BL_SET]++;
      end

      // cycles in which T0 holds requests back
      if (gntd_avail != '1) block_cycles[BL_CREDIT]++;
      if (snoop_block != '0) block_cycles[BL_SNOOP]++;
      if (!wq_ready) block_cycles[BL_WQ]++;
    end
  end

  function automatic real mean(phase_e phase);
    return phase_count[phase] == 0 ? 0.0 : real'(phase_sum[phase]) / real'(phase_count[phase]);
  endfunction

  final begin
    if (enabled) begin
      $display("perf bank %0d: %0d cycles", BANK, cycle);
      $display("perf bank %0d: allocation to AR %0.1f (%0d), AR to first R %0.1f (%0d)", BANK,
               mean(PH_ALLOC_AR), phase_count[PH_ALLOC_AR], mean(PH_AR_R), phase_count[PH_AR_R]);
      $display("perf bank %0d: last R to grant %0.1f (%0d), to completion write %0.1f (%0d), to retirement %0.1f (%0d)",
               BANK, mean(PH_R_GNT), phase_count[PH_R_GNT], mean(PH_R_CMP),
               phase_count[PH_R_CMP], mean(PH_R_RETIRE), phase_count[PH_R_RETIRE]);
      $display("perf bank %0d: writeback entries in use %0.2f average, %0d peak", BANK,
               cycle == 0 ? 0.0 : real'(wb_sum) / real'(cycle), wb_peak);
      $display("perf bank %0d: misses parked for no entry %0d, no writeback entry %0d, set conflict %0d",
               BANK, block_cycles[BL_ENTRY], block_cycles[BL_WB], block_cycles[BL_SET]);
      $display("perf bank %0d: T0 held by grant credit %0d, snoop block %0d, write queue full %0d cycles",
               BANK, block_cycles[BL_CREDIT], block_cycles[BL_SNOOP], block_cycles[BL_WQ]);
    end
  end

endmodule

bind yl2_bank yl2_bank_perf #(
    .BANK(BANK)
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
    .gnt_done(u_mshr.gnt_done_q),
    .cmp_done_valid(tp_cmp_done_valid),
    .cmp_done_idx(tp_cmp_done_idx),
    .retire_valid(ms_retire_valid),
    .retire_idx(ms_retire_idx),
    .wb_valid(u_mem.wb_valid),
    .t3_done_valid(u_tagpipe.done_valid_t3),
    .t3_alloc_valid(tp_alloc_valid_t3),
    .t3_action(u_tagpipe.u_dec.done_action_t3),
    .t3_wait(u_tagpipe.u_dec.done_wait_t3),
    .wq_ready(u_tagpipe.wq_in_ready),
    .snoop_block(sn_block_src),
    .gntd_avail(u_tagpipe.gntd_avail)
);
