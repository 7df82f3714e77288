module mshr_standin #(
    parameter SETS = 512
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  int                      latency,
    input  logic [            41:0] tp_cam_line_t2,
    input  logic [$clog2(SETS)-1:0] tp_cam_set_t2,
    output logic                    ms_cam_hit_t2,
    output logic [             5:0] ms_cam_idx_t2,
    output logic                    ms_cam_victim_t2,
    output logic                    ms_cam_mergeable_t2,
    output logic [            15:0] ms_set_ways_t2,
    output logic [             5:0] ms_free_count,
    output logic                    ms_maint_free,
    input  logic                    tp_alloc_valid_t3,
    input  logic [             1:0] tp_alloc_kind_t3,
    input  logic [            41:0] tp_alloc_line_t3,
    input  logic [$clog2(SETS)-1:0] tp_alloc_set_t3,
    input  logic [             3:0] tp_alloc_way_t3,
    input  logic [             3:0] tp_alloc_src_t3,
    input  logic [             3:0] tp_alloc_opcode_t3,
    input  logic [             1:0] tp_alloc_gnt_state_t3,
    input  logic                    tp_alloc_gnt_data_t3,
    input  logic                    tp_alloc_gnt_t3,
    input  logic                    tp_alloc_credit_t3,
    input  logic [            14:0] tp_alloc_dir_t3,
    input  logic [             7:0] tp_alloc_snp_targets_t3,
    input  logic                    tp_alloc_snp_opcode_t3,
    input  logic                    tp_alloc_victim_t3,
    input  logic [            41:0] tp_alloc_victim_line_t3,
    output logic [             5:0] ms_alloc_idx,
    input  logic                    tp_merge_valid_t3,
    input  logic [             5:0] tp_merge_idx_t3,
    output logic                    ms_retire_valid,
    output logic [             5:0] ms_retire_idx,
    output logic [$clog2(SETS)-1:0] ms_retire_set,
    output logic                    ms_cmp_valid,
    input  logic                    tp_cmp_ready,
    output logic [             5:0] ms_cmp_idx,
    output logic [$clog2(SETS)-1:0] ms_cmp_set,
    output logic [             3:0] ms_cmp_way,
    output logic                    ms_cmp_tag_we,
    output logic                    ms_cmp_tag_valid,
    output logic [            41:0] ms_cmp_line,
    output logic [            14:0] ms_cmp_dir,
    input  logic                    tp_cmp_done_valid,
    input  logic [             5:0] tp_cmp_done_idx,
    input  logic [             8:0] tp_gntd_avail,
    output logic                    ms_gntd_take,
    output logic [             3:0] ms_gntd_dest,
    output logic                    ms_gntn_valid,
    input  logic                    tp_gntn_ready,
    output logic [            52:0] ms_gntn_hdr,
    output logic                    mg_valid,
    output logic [            52:0] mg_hdr
);

  localparam SW = $clog2(SETS);
  localparam N = 33;

  typedef struct {
    bit        active;
    bit [1:0]  kind;
    bit [41:0] line;
    bit [SW-1:0] set;
    bit [3:0]  way;
    bit [3:0]  src;
    bit [3:0]  opcode;
    bit [1:0]  gnt_state;
    bit        gnt_data;
    bit        gnt;
    bit        victim;
    bit [41:0] victim_line;
    int        timer;
    bit        cmp_needed;
    bit        cmp_sent;
    bit        cmp_done;
    bit        tag_we;
    bit        tag_valid;
    bit [14:0] cmp_dir;
    bit        granted;
    int        merged;
  } entry_t;

  entry_t entries[N];
  int cmp_current;
  int gntn_current;

  function automatic bit [14:0] completion_dir(input bit [1:0] kind, input bit [3:0] opcode,
                                               input bit [3:0] src, input bit gnt,
                                               input bit [14:0] dir, input bit [7:0] targets,
                                               input bit snoop);
    bit [7:0] requester = (src < 8) ? (8'd1 << src[2:0]) : 8'd0;
    bit [14:0] result;
    result = dir;
    case (kind)
      2'd0: result = gnt ? {1'b1, src[2:0], requester, 1'b0, 2'd2} : {1'b0, 3'd0, 8'd0, 1'b0, 2'd2};
      2'd2: begin
        // targets answer S to a downgrade and I to an invalidate, without data
        if (snoop) begin
          if (opcode == 4'd0) result = {1'b0, 3'd0, requester | targets, dir[2], 2'd0};
          else result = {1'b0, 3'd0, dir[10:3] | targets, dir[2], dir[1:0]};
        end else if (gnt) begin
          result = {1'b1, src[2:0], requester, dir[2], 2'd0};
        end else begin
          result = {1'b0, 3'd0, 8'd0, dir[2], dir[1:0]};
        end
      end
      default: result = 15'd0;
    endcase
    return result;
  endfunction

  // lookups
  always_comb begin
    ms_cam_hit_t2 = 1'b0;
    ms_cam_idx_t2 = 6'd0;
    ms_cam_victim_t2 = 1'b0;
    ms_cam_mergeable_t2 = 1'b0;
    ms_set_ways_t2 = 16'd0;
    for (int i = 0; i < N; i++) begin
      if (entries[i].active) begin
        if (entries[i].line == tp_cam_line_t2) begin
          ms_cam_hit_t2 = 1'b1;
          ms_cam_idx_t2 = 6'(i);
          ms_cam_mergeable_t2 = entries[i].kind == 2'd0 && entries[i].timer > 0 &&
              entries[i].merged < 4;
        end else if (entries[i].victim && !entries[i].cmp_done &&
                     entries[i].victim_line == tp_cam_line_t2) begin
          ms_cam_hit_t2 = 1'b1;
          ms_cam_idx_t2 = 6'(i);
          ms_cam_victim_t2 = 1'b1;
        end
        if (entries[i].kind != 2'd1 && entries[i].set == tp_cam_set_t2) begin
          ms_set_ways_t2[entries[i].way] = 1'b1;
        end
      end
    end
    ms_alloc_idx = 6'd32;
    if (tp_alloc_kind_t3 != 2'd3) begin
      for (int i = 31; i >= 0; i--) if (!entries[i].active) ms_alloc_idx = 6'(i);
    end
    ms_maint_free = !entries[32].active;
  end

  // credit take for entries that grant from the fill
  int take_entry;
  always_comb begin
    take_entry = -1;
    for (int i = 0; i < N; i++) begin
      if (take_entry < 0 && entries[i].active && entries[i].kind == 2'd0 && entries[i].gnt &&
          !entries[i].granted && entries[i].timer == 0 && tp_gntd_avail[entries[i].src]) begin
        take_entry = i;
      end
    end
    ms_gntd_take = take_entry >= 0;
    ms_gntd_dest = take_entry >= 0 ? entries[take_entry].src : 4'd0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (entries[i]) entries[i] <= '{default: 0};
      ms_free_count <= 6'd32;
      ms_retire_valid <= 1'b0;
      ms_retire_idx <= 6'd0;
      ms_retire_set <= '0;
      ms_cmp_valid <= 1'b0;
      ms_gntn_valid <= 1'b0;
      mg_valid <= 1'b0;
      cmp_current <= 0;
      gntn_current <= 0;
    end else begin
      int free;
      bit retired;
      entry_t next[N];
      next = entries;
      mg_valid <= 1'b0;
      ms_retire_valid <= 1'b0;

      // grants
      if (take_entry >= 0) begin
        next[take_entry].granted = 1'b1;
        mg_valid <= 1'b1;
        mg_hdr <= {next[take_entry].src, 1'b0, next[take_entry].gnt_state,
                   next[take_entry].opcode, next[take_entry].line};
      end else begin
        for (int i = 0; i < N; i++) begin
          if (next[i].active && next[i].kind != 2'd0 && next[i].gnt &&
              next[i].gnt_data && !next[i].granted && next[i].timer == 0) begin
            next[i].granted = 1'b1;
            mg_valid <= 1'b1;
            mg_hdr <= {next[i].src, 1'b0, next[i].gnt_state, next[i].opcode, next[i].line};
            break;
          end
        end
      end
      if (ms_gntn_valid && tp_gntn_ready) begin
        next[gntn_current].granted = 1'b1;
        ms_gntn_valid <= 1'b0;
      end else if (!ms_gntn_valid) begin
        for (int i = 0; i < N; i++) begin
          if (next[i].active && next[i].gnt && !next[i].gnt_data && !next[i].granted &&
              next[i].timer == 0) begin
            gntn_current <= i;
            ms_gntn_valid <= 1'b1;
            ms_gntn_hdr <= {next[i].src, 1'b0, next[i].gnt_state, next[i].opcode,
                            next[i].line};
            break;
          end
        end
      end

      // completions
      if (tp_cmp_done_valid) next[tp_cmp_done_idx].cmp_done = 1'b1;
      if (ms_cmp_valid && tp_cmp_ready) begin
        next[cmp_current].cmp_sent = 1'b1;
        ms_cmp_valid <= 1'b0;
      end else if (!ms_cmp_valid) begin
        for (int i = 0; i < N; i++) begin
          if (next[i].active && next[i].cmp_needed && !next[i].cmp_sent &&
              next[i].timer == 0) begin
            cmp_current <= i;
            ms_cmp_valid <= 1'b1;
            ms_cmp_idx <= 6'(i);
            ms_cmp_set <= next[i].set;
            ms_cmp_way <= next[i].way;
            ms_cmp_tag_we <= next[i].tag_we;
            ms_cmp_tag_valid <= next[i].tag_valid;
            ms_cmp_line <= next[i].line;
            ms_cmp_dir <= next[i].cmp_dir;
            break;
          end
        end
      end

      // retirement
      retired = 1'b0;
      for (int i = 0; i < N; i++) begin
        if (!retired && next[i].active && next[i].timer == 0 &&
            (!next[i].cmp_needed || next[i].cmp_done) && (!next[i].gnt || next[i].granted)) begin
          next[i].active = 1'b0;
          ms_retire_valid <= 1'b1;
          ms_retire_idx <= 6'(i);
          ms_retire_set <= next[i].set;
          retired = 1'b1;
        end
      end

      for (int i = 0; i < N; i++) if (next[i].active && next[i].timer > 0) next[i].timer--;

      if (tp_merge_valid_t3) next[tp_merge_idx_t3].merged++;

      if (tp_alloc_valid_t3) begin
        automatic int idx = ms_alloc_idx;
        if (next[idx].active) $error("allocation into an active entry %0d", idx);
        next[idx] = '{default: 0};
        next[idx].active = 1'b1;
        next[idx].kind = tp_alloc_kind_t3;
        next[idx].line = tp_alloc_line_t3;
        next[idx].set = tp_alloc_set_t3;
        next[idx].way = tp_alloc_way_t3;
        next[idx].src = tp_alloc_src_t3;
        next[idx].opcode = tp_alloc_opcode_t3;
        next[idx].gnt_state = tp_alloc_gnt_state_t3;
        next[idx].gnt_data = tp_alloc_gnt_data_t3;
        next[idx].gnt = tp_alloc_gnt_t3;
        next[idx].victim = tp_alloc_victim_t3;
        next[idx].victim_line = tp_alloc_victim_line_t3;
        next[idx].timer = latency;
        next[idx].cmp_needed = tp_alloc_kind_t3 != 2'd1;
        next[idx].tag_we = tp_alloc_kind_t3 == 2'd0 || tp_alloc_kind_t3 == 2'd3;
        next[idx].tag_valid = tp_alloc_kind_t3 == 2'd0;
        next[idx].cmp_dir = completion_dir(tp_alloc_kind_t3, tp_alloc_opcode_t3,
                                              tp_alloc_src_t3, tp_alloc_gnt_t3, tp_alloc_dir_t3,
                                              tp_alloc_snp_targets_t3, tp_alloc_snp_opcode_t3);
        if (tp_alloc_credit_t3 != (tp_alloc_gnt_t3 && tp_alloc_kind_t3 != 2'd0)) begin
          $error("credit hand-over %0b does not match the grant", tp_alloc_credit_t3);
        end
      end

      entries <= next;
      free = 0;
      for (int i = 0; i < 32; i++) if (!next[i].active) free++;
      ms_free_count <= 6'(free);
    end
  end

endmodule
