`timescale 1ns / 1ps

module tb;

  localparam int SETS = 512;
  localparam int SW = 9;

  bit clk;
  logic rst_n;
  int unsigned cycle;
  int errors;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // mshr ports
  logic [41:0] tp_cam_line_t2;
  logic [SW-1:0] tp_cam_set_t2;
  logic ms_cam_hit_t2;
  logic [5:0] ms_cam_idx_t2;
  logic ms_cam_victim_t2;
  logic ms_cam_mergeable_t2;
  logic [15:0] ms_set_ways_t2;
  logic [5:0] ms_free_count;
  logic ms_maint_free;
  logic tp_alloc_valid_t3;
  logic [1:0] tp_alloc_kind_t3;
  logic [41:0] tp_alloc_line_t3;
  logic [SW-1:0] tp_alloc_set_t3;
  logic [3:0] tp_alloc_way_t3;
  logic [3:0] tp_alloc_src_t3;
  logic [3:0] tp_alloc_opcode_t3;
  logic [1:0] tp_alloc_gnt_state_t3;
  logic tp_alloc_gnt_data_t3;
  logic tp_alloc_gnt_t3;
  logic tp_alloc_credit_t3;
  logic [14:0] tp_alloc_dir_t3;
  logic [7:0] tp_alloc_snp_targets_t3;
  logic tp_alloc_snp_opcode_t3;
  logic tp_alloc_victim_t3;
  logic [41:0] tp_alloc_victim_line_t3;
  logic [14:0] tp_alloc_victim_dir_t3;
  logic tp_alloc_wb_t3;
  logic [3:0] tp_alloc_wb_idx_t3;
  logic [5:0] ms_alloc_idx;
  logic tp_merge_valid_t3;
  logic [5:0] tp_merge_idx_t3;
  logic ms_retire_valid;
  logic [5:0] ms_retire_idx;
  logic [SW-1:0] ms_retire_set;
  logic ms_cmp_valid;
  logic tp_cmp_ready;
  logic [5:0] ms_cmp_idx;
  logic [SW-1:0] ms_cmp_set;
  logic [3:0] ms_cmp_way;
  logic ms_cmp_tag_we;
  logic ms_cmp_tag_valid;
  logic [41:0] ms_cmp_line;
  logic [14:0] ms_cmp_dir;
  logic tp_cmp_done_valid;
  logic [5:0] tp_cmp_done_idx;
  logic [8:0] tp_gntd_avail;
  logic [8:0] tp_gntn_avail;
  logic ms_gntd_take;
  logic [3:0] ms_gntd_dest;
  logic ms_gntn_valid;
  logic tp_gntn_ready;
  logic [52:0] ms_gntn_hdr;
  logic ms_rd_valid;
  logic mm_rd_ready;
  logic [4:0] ms_rd_id;
  logic [41:0] ms_rd_line;
  logic mm_fill_valid;
  logic [4:0] mm_fill_id;
  logic mm_fill_beat;
  logic [255:0] mm_fill_data;
  logic mm_fill_poison;
  logic ms_wb_release_valid;
  logic [3:0] ms_wb_release_idx;
  logic ms_fill_valid;
  logic [SW-1:0] ms_fill_set;
  logic [3:0] ms_fill_way;
  logic ms_fill_beat;
  logic [255:0] ms_fill_data;
  logic ms_fill_poison;
  logic ms_fill_write;
  logic ms_fill_forward;
  logic [52:0] ms_fill_gnt_hdr;
  logic ms_dreq_valid;
  logic dt_ms_ready;
  logic [SW-1:0] ms_dreq_set;
  logic [3:0] ms_dreq_way;
  logic [52:0] ms_dreq_gnt_hdr;
  logic ms_snp_valid;
  logic sn_snp_ready;
  logic [5:0] ms_snp_idx;
  logic [41:0] ms_snp_line;
  logic [7:0] ms_snp_targets;
  logic ms_snp_opcode;
  logic ms_snp_data;
  logic ms_snp_to_wb;
  logic [3:0] ms_snp_wb_idx;
  logic [SW-1:0] ms_snp_set;
  logic [3:0] ms_snp_way;
  logic ms_snp_forward;
  logic [52:0] ms_snp_gnt_hdr;
  logic sn_done_valid;
  logic [5:0] sn_done_idx;
  logic [7:0] sn_done_kept;
  logic sn_done_data;
  logic [5:0] bk_mshr_busy;

  // snoop ports
  logic bk_snp_valid;
  logic [7:0] bk_snp_targets;
  logic [42:0] bk_snp_hdr;
  logic [7:0] xb_snp_credit;
  logic xb_srsp_valid;
  logic [46:0] xb_srsp_hdr;
  logic [255:0] xb_srsp_data;
  logic xb_srsp_poison;
  logic xb_srsp_last;
  logic sn_sdata_valid;
  logic [SW-1:0] sn_sdata_set;
  logic [3:0] sn_sdata_way;
  logic sn_sdata_beat;
  logic [255:0] sn_sdata_data;
  logic sn_sdata_poison;
  logic sn_sdata_forward;
  logic [52:0] sn_sdata_gnt_hdr;
  logic dt_sdata_free;
  logic sn_wb_valid;
  logic [3:0] sn_wb_idx;
  logic sn_wb_beat;
  logic [255:0] sn_wb_data;
  logic sn_wb_poison;
  logic tp_gnt_issue_valid_t4;
  logic [3:0] tp_gnt_issue_dest_t4;
  logic dt_gntd_valid;
  logic dt_gntd_last;
  logic [52:0] dt_gntd_hdr;
  logic [255:0] dt_gntd_data;
  logic dt_gntd_poison;
  logic bk_gntn_valid;
  logic [52:0] bk_gntn_hdr;
  logic [7:0] sn_block_src;

  yl2_mshr #(.SETS(SETS)) u_mshr (.*);
  yl2_snoop #(.SETS(SETS)) u_snoop (.*);

  // reference model from the specification
  function automatic logic [7:0] core_bit(input logic [3:0] src);
    return src < 8 ? 8'(1) << src[2:0] : 8'd0;
  endfunction

  function automatic logic [14:0] dir_word(input logic owner_valid, input logic [2:0] owner,
                                           input logic [7:0] sharers, input logic dirty,
                                           input logic [1:0] rrpv);
    return {owner_valid, owner, sharers, dirty, rrpv};
  endfunction

  function automatic logic [52:0] gnt_hdr(input logic [41:0] line, input logic [3:0] opc,
                                          input logic [1:0] state, input logic [3:0] dest);
    return {dest, 1'b0, state, opc, line};
  endfunction

  function automatic logic [255:0] mem_beat(input logic [41:0] line, input logic beat);
    return {8{line[31:0] ^ {31'd0, beat} ^ 32'h5a5a_0000}};
  endfunction

  function automatic logic [255:0] core_beat(input int core, input logic [41:0] line,
                                             input logic beat);
    return {8{line[31:0] ^ 32'hc0de_0000 ^ 32'(core << 8) ^ {31'd0, beat}}};
  endfunction

  // tagpipe stand-in: credits, completion queue, dataless lane
  int gntd_count[9];
  int gntn_count[9];
  bit gntd_hold[9];
  int cmp_ready_pct = 70;
  int gntn_ready_pct = 70;

  typedef struct {
    logic [5:0] idx;
    logic [SW-1:0] set;
    logic [3:0] way;
    logic tag_we;
    logic tag_valid;
    logic [41:0] line;
    logic [14:0] dir;
    int unsigned at;
  } cmp_t;
  cmp_t cmp_log[$];
  logic [5:0] cmp_pipe[$];
  int unsigned cmp_pipe_at[$];

  typedef struct {
    logic [52:0] hdr;
    int unsigned at;
  } lane_t;
  lane_t gntn_lane[$];
  logic [52:0] gntn_log[$];

  typedef struct {
    logic [5:0] idx;
    logic [SW-1:0] set;
    int unsigned at;
  } retire_t;
  retire_t retire_log[$];

  always_comb begin
    for (int d = 0; d < 9; d++) begin
      tp_gntd_avail[d] = gntd_count[d] != 0 && !gntd_hold[d];
      tp_gntn_avail[d] = gntn_count[d] != 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (ms_gntd_take) begin
        if (!tp_gntd_avail[ms_gntd_dest]) begin
          $display("ERROR %0d: credit taken without one available", cycle);
          errors++;
        end
        gntd_count[ms_gntd_dest]--;
      end
      if (dt_gntd_valid && dt_gntd_last) gntd_count[dt_gntd_hdr[52:49]]++;
      if (bk_gntn_valid) gntn_count[bk_gntn_hdr[52:49]]++;
      if (ms_cmp_valid && tp_cmp_ready) begin
        cmp_log.push_back('{ms_cmp_idx, ms_cmp_set, ms_cmp_way, ms_cmp_tag_we, ms_cmp_tag_valid,
                          ms_cmp_line, ms_cmp_dir, cycle});
        cmp_pipe.push_back(ms_cmp_idx);
        cmp_pipe_at.push_back(cycle + 3);
      end
      if (ms_gntn_valid && tp_gntn_ready) begin
        gntn_log.push_back(ms_gntn_hdr);
        gntn_lane.push_back('{ms_gntn_hdr, cycle + 1});
      end
      if (ms_retire_valid) retire_log.push_back('{ms_retire_idx, ms_retire_set, cycle});
    end
  end

  always @(negedge clk) begin
    tp_cmp_ready <= $urandom_range(99) < cmp_ready_pct;
    tp_gntn_ready <= $urandom_range(99) < gntn_ready_pct;
    tp_cmp_done_valid <= 1'b0;
    if (cmp_pipe.size() != 0 && cmp_pipe_at[0] <= cycle) begin
      tp_cmp_done_valid <= 1'b1;
      tp_cmp_done_idx   <= cmp_pipe.pop_front();
      void'(cmp_pipe_at.pop_front());
    end
    bk_gntn_valid <= 1'b0;
    if (gntn_lane.size() != 0 && gntn_lane[0].at <= cycle) begin
      bk_gntn_valid <= 1'b1;
      bk_gntn_hdr   <= gntn_lane.pop_front().hdr;
    end
  end

  // memory stand-in
  int mem_latency = 12;
  int rd_ready_pct = 80;
  bit poison_fill;
  typedef struct {
    logic [4:0]  id;
    logic [41:0] line;
    int unsigned at;
  } rd_t;
  rd_t rd_log[$];
  rd_t fill_pending[$];
  logic [3:0] release_log[$];
  int unsigned release_at[$];

  typedef struct {
    logic [3:0] idx;
    logic beat;
    logic [255:0] data;
    logic poison;
  } wb_t;
  wb_t wb_log[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (ms_rd_valid && mm_rd_ready) begin
        rd_log.push_back('{ms_rd_id, ms_rd_line, cycle});
        fill_pending.push_back('{ms_rd_id, ms_rd_line, cycle + mem_latency});
      end
      if (ms_wb_release_valid) begin
        release_log.push_back(ms_wb_release_idx);
        release_at.push_back(cycle);
      end
      if (sn_wb_valid) wb_log.push_back('{sn_wb_idx, sn_wb_beat, sn_wb_data, sn_wb_poison});
    end
  end

  rd_t fill_now;
  bit fill_second;
  int unsigned last_fill_at;

  always @(negedge clk) begin
    mm_rd_ready   <= $urandom_range(99) < rd_ready_pct;
    mm_fill_valid <= 1'b0;
    if (fill_second) begin
      mm_fill_valid <= 1'b1;
      mm_fill_id <= fill_now.id;
      mm_fill_beat <= 1'b1;
      mm_fill_data <= mem_beat(fill_now.line, 1'b1);
      mm_fill_poison <= poison_fill;
      fill_second  = 1'b0;
      last_fill_at = cycle;
    end else if (fill_pending.size() != 0 && fill_pending[0].at <= cycle) begin
      fill_now = fill_pending.pop_front();
      mm_fill_valid <= 1'b1;
      mm_fill_id <= fill_now.id;
      mm_fill_beat <= 1'b0;
      mm_fill_data <= mem_beat(fill_now.line, 1'b0);
      mm_fill_poison <= poison_fill;
      fill_second = 1'b1;
    end
  end

  // data stand-in: array, grant reads, grant lane
  logic [256:0] array[logic [SW+4:0]];
  int dreq_ready_pct = 80;
  typedef struct {
    logic [52:0] hdr;
    logic [255:0] data0;
    logic [255:0] data1;
    logic poison0;
    logic poison1;
    int unsigned at;
  } gnt_t;
  gnt_t lane_q[$];
  gnt_t gntd_log[$];
  gnt_t fwd_fill;
  gnt_t fwd_sdata;
  int sdata_free_at[$];
  int sdata_writes;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ms_fill_valid) begin
        if (ms_fill_write)
          array[{ms_fill_set, ms_fill_way, ms_fill_beat}] = {ms_fill_poison, ms_fill_data};
        if (ms_fill_forward) begin
          if (!ms_fill_beat) begin
            fwd_fill.hdr = ms_fill_gnt_hdr;
            fwd_fill.data0 = ms_fill_data;
            fwd_fill.poison0 = ms_fill_poison;
          end else begin
            fwd_fill.data1 = ms_fill_data;
            fwd_fill.poison1 = ms_fill_poison;
            fwd_fill.at = cycle + 1;
            lane_q.push_back(fwd_fill);
          end
        end
      end
      if (sn_sdata_valid) begin
        array[{sn_sdata_set, sn_sdata_way, sn_sdata_beat}] = {sn_sdata_poison, sn_sdata_data};
        sdata_writes++;
        if (sn_sdata_forward) begin
          if (!sn_sdata_beat) begin
            fwd_sdata.hdr = sn_sdata_gnt_hdr;
            fwd_sdata.data0 = sn_sdata_data;
            fwd_sdata.poison0 = sn_sdata_poison;
          end else begin
            fwd_sdata.data1 = sn_sdata_data;
            fwd_sdata.poison1 = sn_sdata_poison;
            fwd_sdata.at = cycle + 1;
            lane_q.push_back(fwd_sdata);
          end
        end
        if (sn_sdata_beat) sdata_free_at.push_back(cycle + 3);
      end
      if (ms_dreq_valid && dt_ms_ready) begin
        gnt_t g;
        logic [256:0] b0;
        logic [256:0] b1;
        b0 = array[{ms_dreq_set, ms_dreq_way, 1'b0}];
        b1 = array[{ms_dreq_set, ms_dreq_way, 1'b1}];
        g.hdr = ms_dreq_gnt_hdr;
        g.data0 = b0[255:0];
        g.poison0 = b0[256];
        g.data1 = b1[255:0];
        g.poison1 = b1[256];
        g.at = cycle + 2;
        lane_q.push_back(g);
      end
    end
  end

  gnt_t lane_now;
  bit   lane_second;

  always @(negedge clk) begin
    dt_ms_ready   <= $urandom_range(99) < dreq_ready_pct;
    dt_sdata_free <= 1'b0;
    if (sdata_free_at.size() != 0 && sdata_free_at[0] <= cycle) begin
      dt_sdata_free <= 1'b1;
      void'(sdata_free_at.pop_front());
    end
    dt_gntd_valid <= 1'b0;
    if (lane_second) begin
      dt_gntd_valid <= 1'b1;
      dt_gntd_hdr <= lane_now.hdr;
      dt_gntd_data <= lane_now.data1;
      dt_gntd_poison <= lane_now.poison1;
      dt_gntd_last <= 1'b1;
      lane_second = 1'b0;
      gntd_log.push_back(lane_now);
    end else if (lane_q.size() != 0 && lane_q[0].at <= cycle) begin
      lane_now = lane_q.pop_front();
      dt_gntd_valid <= 1'b1;
      dt_gntd_hdr <= lane_now.hdr;
      dt_gntd_data <= lane_now.data0;
      dt_gntd_poison <= lane_now.poison0;
      dt_gntd_last <= 1'b0;
      lane_second = 1'b1;
    end
  end

  // core stand-ins: snoop buffers, credits and responses
  bit credit_hold[8];
  logic resp_state[8];
  bit resp_data[8];
  int resp_delay = 4;
  typedef struct {
    logic [7:0]  targets;
    logic [42:0] hdr;
    int unsigned at;
  } snp_t;
  snp_t snp_log[$];
  int credit_owed[8];

  typedef struct {
    logic [46:0] hdr;
    logic [255:0] data;
    logic last;
    int unsigned at;
  } rsp_t;
  rsp_t rsp_q[$];

  always @(posedge clk) begin
    if (rst_n && bk_snp_valid) begin
      snp_log.push_back('{bk_snp_targets, bk_snp_hdr, cycle});
      for (int c = 0; c < 8; c++) begin
        if (bk_snp_targets[c]) begin
          logic [46:0] h;
          credit_owed[c]++;
          h = {3'(c), resp_data[c], resp_state[c], bk_snp_hdr[41:0]};
          if (resp_data[c]) begin
            rsp_q.push_back('{h, core_beat(c, bk_snp_hdr[41:0], 1'b0), 1'b0, cycle + resp_delay + c
                            });
            rsp_q.push_back('{h, core_beat(c, bk_snp_hdr[41:0], 1'b1), 1'b1, 0});
          end else begin
            rsp_q.push_back('{h, 256'd0, 1'b1, cycle + resp_delay + c});
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int c = 0; c < 8; c++) begin
      xb_snp_credit[c] <= 1'b0;
      if (credit_owed[c] != 0 && !credit_hold[c] && $urandom_range(3) == 0) begin
        xb_snp_credit[c] <= 1'b1;
        credit_owed[c]--;
      end
    end
    xb_srsp_valid <= 1'b0;
    if (rsp_q.size() != 0 && rsp_q[0].at <= cycle) begin
      rsp_t r;
      r = rsp_q.pop_front();
      xb_srsp_valid <= 1'b1;
      xb_srsp_hdr <= r.hdr;
      xb_srsp_data <= r.data;
      xb_srsp_poison <= 1'b0;
      xb_srsp_last <= r.last;
    end
  end

  // grants issued at T4, leaving on the dataless lane after a delay
  task automatic t4_grant(input int dest, input int delay);
    @(negedge clk);
    tp_gnt_issue_valid_t4 <= 1'b1;
    tp_gnt_issue_dest_t4  <= 4'(dest);
    gntn_lane.push_back('{gnt_hdr(42'h3ff_0000 + 42'(dest), 4'd3, 2'd0, 4'(dest)), cycle + delay});
    @(negedge clk);
    tp_gnt_issue_valid_t4 <= 1'b0;
  endtask

  // allocation as the T3 stage does it
  typedef struct {
    logic [1:0] kind;
    logic [41:0] line;
    logic [SW-1:0] set;
    logic [3:0] way;
    logic [3:0] src;
    logic [3:0] opc;
    logic [1:0] gst;
    logic gdat;
    logic gnt;
    logic credit;
    logic [14:0] dir;
    logic [7:0] targets;
    logic sop;
    logic victim;
    logic [41:0] vline;
    logic [14:0] vdir;
    logic wb;
    logic [3:0] wbi;
  } alloc_t;

  function automatic alloc_t blank_alloc();
    alloc_t a;
    a = '{default: '0};
    return a;
  endfunction

  task automatic alloc(input alloc_t a, output int idx);
    @(negedge clk);
    tp_alloc_valid_t3 <= 1'b1;
    tp_alloc_kind_t3 <= a.kind;
    tp_alloc_line_t3 <= a.line;
    tp_alloc_set_t3 <= a.set;
    tp_alloc_way_t3 <= a.way;
    tp_alloc_src_t3 <= a.src;
    tp_alloc_opcode_t3 <= a.opc;
    tp_alloc_gnt_state_t3 <= a.gst;
    tp_alloc_gnt_data_t3 <= a.gdat;
    tp_alloc_gnt_t3 <= a.gnt;
    tp_alloc_credit_t3 <= a.credit;
    tp_alloc_dir_t3 <= a.dir;
    tp_alloc_snp_targets_t3 <= a.targets;
    tp_alloc_snp_opcode_t3 <= a.sop;
    tp_alloc_victim_t3 <= a.victim;
    tp_alloc_victim_line_t3 <= a.vline;
    tp_alloc_victim_dir_t3 <= a.vdir;
    tp_alloc_wb_t3 <= a.wb;
    tp_alloc_wb_idx_t3 <= a.wbi;
    if (a.credit) begin
      if (a.gdat) gntd_count[a.src]--;
      else gntn_count[a.src]--;
    end
    @(posedge clk);
    idx = int'(ms_alloc_idx);
    @(negedge clk);
    tp_alloc_valid_t3 <= 1'b0;
  endtask

  task automatic merge(input int idx);
    @(negedge clk);
    tp_merge_valid_t3 <= 1'b1;
    tp_merge_idx_t3   <= 6'(idx);
    @(negedge clk);
    tp_merge_valid_t3 <= 1'b0;
  endtask

  task automatic cam(input logic [41:0] line, input logic [SW-1:0] set);
    @(negedge clk);
    tp_cam_line_t2 <= line;
    tp_cam_set_t2  <= set;
    @(posedge clk);
    #0.1;
  endtask

  // returns a few cycles after the retirement, once the grant lane has drained
  task automatic wait_retire(input int idx, input int limit);
    int unsigned start;
    start = cycle;
    foreach (retire_log[r]) begin
      if (int'(retire_log[r].idx) == idx) limit = 0;
    end
    while (limit != 0) begin
      @(posedge clk);
      if (ms_retire_valid && int'(ms_retire_idx) == idx) break;
      if (cycle - start > limit) begin
        $display("ERROR %0d: entry %0d did not retire within %0d cycles", cycle, idx, limit);
        errors++;
        break;
      end
    end
    repeat (8) @(negedge clk);
  endtask

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      $display("ERROR %0d: %s", cycle, what);
      errors++;
    end
  endtask

  task automatic clear_logs();
    cmp_log.delete();
    gntn_log.delete();
    retire_log.delete();
    rd_log.delete();
    release_log.delete();
    release_at.delete();
    wb_log.delete();
    gntd_log.delete();
    snp_log.delete();
    sdata_writes = 0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    tp_alloc_valid_t3 = 1'b0;
    tp_merge_valid_t3 = 1'b0;
    tp_gnt_issue_valid_t4 = 1'b0;
    tp_gnt_issue_dest_t4 = 4'd0;
    tp_cam_line_t2 = 42'd0;
    tp_cam_set_t2 = '0;
    for (int d = 0; d < 9; d++) begin
      gntd_count[d] = 4;
      gntn_count[d] = 4;
      gntd_hold[d]  = 1'b0;
    end
    for (int c = 0; c < 8; c++) begin
      credit_hold[c] = 1'b0;
      resp_state[c]  = 1'b0;
      resp_data[c]   = 1'b0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  `include "tests.svh"

  initial begin
    errors = 0;
    reset_dut();
    run_tests();
    repeat (20) @(negedge clk);
    check(bk_mshr_busy == 6'd0 && ms_free_count == 6'd32 && ms_maint_free,
          "entries left busy at the end");
    if (errors == 0) $display("PASS mshr_smoke");
    else $display("FAIL mshr_smoke: %0d errors", errors);
    $finish;
  end

  initial begin
    #200000;
    $display("FAIL mshr_smoke: watchdog");
    $finish;
  end

endmodule
