module tb_lookup;

  `include "yl2_defs.vh"

  localparam SETS = 32;
  localparam SW = 5;
  localparam TAG_W = 40 - SW;
  localparam TAG_CODE_W = 48 - SW;
  localparam STATE_CODE_W = 21;
  localparam [1:0] BANK = 2'd2;
  localparam MAX_OUT = 4096;
  // the 32 miss entries and the maintenance entry
  localparam ENTRIES = 33;
  localparam MAINT = 32;

  localparam OUT_HIT = 0;
  localparam OUT_TXN = 1;
  localparam OUT_ALLOC = 2;
  localparam OUT_NONALLOC = 3;

  localparam L1_I = 0;
  localparam L1_S = 1;
  localparam L1_E = 2;
  localparam L1_M = 3;

  localparam PH_WAIT = 0;
  localparam PH_GRANT = 1;
  localparam PH_CMP = 2;
  localparam PH_DONE = 3;
  localparam PH_RETIRE = 4;
  localparam PH_RETIRING = 5;
  localparam PH_HOLDING = 6;
  localparam PH_HELD = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int cycle;
  int errors;
  string test;
  int seed;

  // random source
  longint unsigned rng_state;

  function automatic int unsigned rnd(int unsigned n);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return (n == 0) ? 0 : int'(rng_state[47:16] % n);
  endfunction

  function automatic bit chance(int percent);
    return rnd(100) < percent;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("FAIL %s seed=%0d cycle=%0d: %s", test, seed, cycle, what);
  endfunction

  // request and eviction lanes
  logic xb_req_valid, xb_req_poison, xb_req_last;
  logic [ 61:0] xb_req_hdr;
  logic [255:0] xb_req_data;
  logic [ 31:0] xb_req_mask;
  logic xb_evict_valid, xb_evict_poison, xb_evict_last;
  logic [ 61:0] xb_evict_hdr;
  logic [255:0] xb_evict_data;
  logic [  8:0] bk_req_credit;
  logic [  7:0] bk_evict_credit;
  logic [8:0] xb_gntd_credit, xb_gntn_credit;
  logic bk_gntn_valid;
  logic [52:0] bk_gntn_hdr;
  logic [17:0] cfg_class_of_src;
  logic [63:0] cfg_way_mask;
  logic tp_err_valid;
  logic [3:0] tp_err_kind, tp_err_way;
  logic [47:0] tp_err_addr;
  logic [ 7:0] tp_err_syndrome;
  logic [14:0] tp_event;

  // arrays
  logic tp_dir_ren_t0, tp_dir_wen, dir_init_done;
  logic [SW-1:0] tp_dir_raddr_t0, tp_dir_waddr;
  logic [  16*TAG_CODE_W-1:0] dir_tag_code_t1;
  logic [16*STATE_CODE_W-1:0] dir_state_code_t1;
  logic [15:0] dir_oos_t1, tp_dir_tag_wmask, tp_dir_state_wmask, tp_dir_oos_wmask, tp_dir_oos_wdata;
  logic [16*(TAG_W+1)-1:0] tp_dir_tag_wdata;
  logic [16*15-1:0] tp_dir_state_wdata;

  // miss entries
  logic [41:0] tp_cam_line_t2;
  logic [SW-1:0] tp_cam_set_t2;
  logic ms_cam_hit_t2, ms_cam_victim_t2, ms_cam_mergeable_t2, ms_maint_free;
  logic [5:0] ms_cam_idx_t2, ms_free_count, ms_alloc_idx;
  logic [15:0] ms_set_ways_t2;
  logic tp_alloc_valid_t3, tp_alloc_gnt_data_t3, tp_alloc_gnt_t3, tp_alloc_credit_t3;
  logic tp_alloc_snp_opcode_t3, tp_alloc_victim_t3, tp_alloc_wb_t3;
  logic [1:0] tp_alloc_kind_t3, tp_alloc_gnt_state_t3;
  logic [41:0] tp_alloc_line_t3, tp_alloc_victim_line_t3;
  logic [SW-1:0] tp_alloc_set_t3;
  logic [3:0] tp_alloc_way_t3, tp_alloc_src_t3, tp_alloc_opcode_t3, tp_alloc_wb_idx_t3;
  logic [14:0] tp_alloc_dir_t3, tp_alloc_victim_dir_t3;
  logic [7:0] tp_alloc_snp_targets_t3;
  logic tp_merge_valid_t3;
  logic [5:0] tp_merge_idx_t3;
  logic tp_alloc_hold_t3, ms_cam_held_t2, tp_release_valid_t3, ms_held_valid;
  logic [5:0] tp_release_idx_t3, ms_held_idx;
  logic ms_retire_valid;
  logic [5:0] ms_retire_idx;
  logic [SW-1:0] ms_retire_set;
  logic ms_cmp_valid, tp_cmp_ready, ms_cmp_tag_we, ms_cmp_tag_valid;
  logic [5:0] ms_cmp_idx;
  logic [SW-1:0] ms_cmp_set;
  logic [3:0] ms_cmp_way;
  logic [41:0] ms_cmp_line;
  logic [14:0] ms_cmp_dir;
  logic tp_cmp_done_valid;
  logic [5:0] tp_cmp_done_idx;
  logic [8:0] tp_gntd_avail, tp_gntn_avail;
  logic ms_gntd_take, ms_gntn_valid, tp_gntn_ready;
  logic [3:0] ms_gntd_dest;
  logic [8:0] ms_gntd_wait;
  logic [52:0] ms_gntn_hdr;
  logic tp_gnt_issue_valid_t4;
  logic [3:0] tp_gnt_issue_dest_t4;
  logic [7:0] sn_block_src;

  // data array and writeback entries
  logic tp_dreq_valid_t4, tp_dreq_amo_size_t4, dt_hold;
  logic [2:0] tp_dreq_op_t4;
  logic [1:0] tp_dreq_poison_t4;
  logic [SW-1:0] tp_dreq_set_t4;
  logic [3:0] tp_dreq_way_t4, tp_dreq_wb_idx_t4, tp_dreq_amo_op_t4;
  logic [511:0] tp_dreq_data_t4;
  logic [ 63:0] tp_dreq_mask_t4;
  logic [ 52:0] tp_dreq_gnt_hdr_t4;
  logic [  5:0] tp_dreq_amo_offset_t4;
  logic mm_wb_avail, mm_wb_freed;
  logic [3:0] mm_wb_free_idx, mm_wb_freed_idx;

  // flush and scrub
  logic flush_start, flush_done, scrub_tick;
  logic tp_wb_alloc_t3, tp_wb_array_t3, tp_wb_wait_t3, tp_wb_poison_t3;
  logic [41:0] tp_wb_line_t3;

  yl2_dir #(
      .SETS(SETS)
  ) u_dir (
      .clk               (clk),
      .rst_n             (rst_n),
      .tp_dir_ren_t0     (tp_dir_ren_t0),
      .tp_dir_raddr_t0   (tp_dir_raddr_t0),
      .dir_tag_code_t1   (dir_tag_code_t1),
      .dir_state_code_t1 (dir_state_code_t1),
      .dir_oos_t1        (dir_oos_t1),
      .tp_dir_wen        (tp_dir_wen),
      .tp_dir_waddr      (tp_dir_waddr),
      .tp_dir_tag_wmask  (tp_dir_tag_wmask),
      .tp_dir_tag_wdata  (tp_dir_tag_wdata),
      .tp_dir_state_wmask(tp_dir_state_wmask),
      .tp_dir_state_wdata(tp_dir_state_wdata),
      .tp_dir_oos_wmask  (tp_dir_oos_wmask),
      .tp_dir_oos_wdata  (tp_dir_oos_wdata),
      .dir_init_done     (dir_init_done)
  );

  yl2_tagpipe #(
      .SETS   (SETS),
      .BANK   (BANK),
      .PART_EN(1),
      .AMO_EN (1)
  ) u_tagpipe (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .xb_req_valid           (xb_req_valid),
      .xb_req_hdr             (xb_req_hdr),
      .xb_req_data            (xb_req_data),
      .xb_req_mask            (xb_req_mask),
      .xb_req_poison          (xb_req_poison),
      .xb_req_last            (xb_req_last),
      .xb_evict_valid         (xb_evict_valid),
      .xb_evict_hdr           (xb_evict_hdr),
      .xb_evict_data          (xb_evict_data),
      .xb_evict_poison        (xb_evict_poison),
      .xb_evict_last          (xb_evict_last),
      .bk_req_credit          (bk_req_credit),
      .bk_evict_credit        (bk_evict_credit),
      .xb_gntd_credit         (xb_gntd_credit),
      .xb_gntn_credit         (xb_gntn_credit),
      .bk_gntn_valid          (bk_gntn_valid),
      .bk_gntn_hdr            (bk_gntn_hdr),
      .cfg_class_of_src       (cfg_class_of_src),
      .cfg_way_mask           (cfg_way_mask),
      .tp_err_valid           (tp_err_valid),
      .tp_err_kind            (tp_err_kind),
      .tp_err_addr            (tp_err_addr),
      .tp_err_way             (tp_err_way),
      .tp_err_syndrome        (tp_err_syndrome),
      .tp_event               (tp_event),
      .cs_mnt_valid           (1'b0),
      .bk_mnt_ready           (),
      .cs_mnt_op              (3'd0),
      .cs_mnt_by_way          (1'b0),
      .cs_mnt_addr            (48'd0),
      .cs_mnt_set             ('0),
      .cs_mnt_way             (4'd0),
      .bk_mnt_done            (),
      .cs_flush_start         (flush_start),
      .bk_flush_done          (flush_done),
      .cs_scrub_tick          (scrub_tick),
      .tp_dir_ren_t0          (tp_dir_ren_t0),
      .tp_dir_raddr_t0        (tp_dir_raddr_t0),
      .dir_tag_code_t1        (dir_tag_code_t1),
      .dir_state_code_t1      (dir_state_code_t1),
      .dir_oos_t1             (dir_oos_t1),
      .tp_dir_wen             (tp_dir_wen),
      .tp_dir_waddr           (tp_dir_waddr),
      .tp_dir_tag_wmask       (tp_dir_tag_wmask),
      .tp_dir_tag_wdata       (tp_dir_tag_wdata),
      .tp_dir_state_wmask     (tp_dir_state_wmask),
      .tp_dir_state_wdata     (tp_dir_state_wdata),
      .tp_dir_oos_wmask       (tp_dir_oos_wmask),
      .tp_dir_oos_wdata       (tp_dir_oos_wdata),
      .dir_init_done          (dir_init_done),
      .tp_cam_line_t2         (tp_cam_line_t2),
      .tp_cam_set_t2          (tp_cam_set_t2),
      .ms_cam_hit_t2          (ms_cam_hit_t2),
      .ms_cam_idx_t2          (ms_cam_idx_t2),
      .ms_cam_victim_t2       (ms_cam_victim_t2),
      .ms_cam_mergeable_t2    (ms_cam_mergeable_t2),
      .ms_cam_adopt_t2        (1'b0),
      .ms_cam_held_t2         (ms_cam_held_t2),
      .ms_set_ways_t2         (ms_set_ways_t2),
      .ms_free_count          (ms_free_count),
      .ms_maint_free          (ms_maint_free),
      .tp_alloc_valid_t3      (tp_alloc_valid_t3),
      .tp_alloc_kind_t3       (tp_alloc_kind_t3),
      .tp_alloc_line_t3       (tp_alloc_line_t3),
      .tp_alloc_set_t3        (tp_alloc_set_t3),
      .tp_alloc_way_t3        (tp_alloc_way_t3),
      .tp_alloc_src_t3        (tp_alloc_src_t3),
      .tp_alloc_opcode_t3     (tp_alloc_opcode_t3),
      .tp_alloc_gnt_state_t3  (tp_alloc_gnt_state_t3),
      .tp_alloc_gnt_data_t3   (tp_alloc_gnt_data_t3),
      .tp_alloc_gnt_t3        (tp_alloc_gnt_t3),
      .tp_alloc_credit_t3     (tp_alloc_credit_t3),
      .tp_alloc_dir_t3        (tp_alloc_dir_t3),
      .tp_alloc_snp_targets_t3(tp_alloc_snp_targets_t3),
      .tp_alloc_snp_opcode_t3 (tp_alloc_snp_opcode_t3),
      .tp_alloc_victim_t3     (tp_alloc_victim_t3),
      .tp_alloc_victim_line_t3(tp_alloc_victim_line_t3),
      .tp_alloc_victim_dir_t3 (tp_alloc_victim_dir_t3),
      .tp_alloc_wb_t3         (tp_alloc_wb_t3),
      .tp_alloc_wb_idx_t3     (tp_alloc_wb_idx_t3),
      .tp_alloc_hold_t3       (tp_alloc_hold_t3),
      .ms_alloc_idx           (ms_alloc_idx),
      .tp_merge_valid_t3      (tp_merge_valid_t3),
      .tp_merge_idx_t3        (tp_merge_idx_t3),
      .tp_merge_adopt_t3      (),
      .tp_release_valid_t3    (tp_release_valid_t3),
      .tp_release_idx_t3      (tp_release_idx_t3),
      .ms_retire_valid        (ms_retire_valid),
      .ms_retire_idx          (ms_retire_idx),
      .ms_retire_set          (ms_retire_set),
      .ms_held_valid          (ms_held_valid),
      .ms_held_idx            (ms_held_idx),
      .ms_cmp_valid           (ms_cmp_valid),
      .tp_cmp_ready           (tp_cmp_ready),
      .ms_cmp_idx             (ms_cmp_idx),
      .ms_cmp_set             (ms_cmp_set),
      .ms_cmp_way             (ms_cmp_way),
      .ms_cmp_tag_we          (ms_cmp_tag_we),
      .ms_cmp_tag_valid       (ms_cmp_tag_valid),
      .ms_cmp_line            (ms_cmp_line),
      .ms_cmp_dir             (ms_cmp_dir),
      .tp_cmp_done_valid      (tp_cmp_done_valid),
      .tp_cmp_done_idx        (tp_cmp_done_idx),
      .tp_gntd_avail          (tp_gntd_avail),
      .tp_gntn_avail          (tp_gntn_avail),
      .ms_gntd_take           (ms_gntd_take),
      .ms_gntd_dest           (ms_gntd_dest),
      .ms_gntd_wait           (ms_gntd_wait),
      .ms_gntn_valid          (ms_gntn_valid),
      .tp_gntn_ready          (tp_gntn_ready),
      .ms_gntn_hdr            (ms_gntn_hdr),
      .tp_gnt_issue_valid_t4  (tp_gnt_issue_valid_t4),
      .tp_gnt_issue_dest_t4   (tp_gnt_issue_dest_t4),
      .sn_block_src           (sn_block_src),
      .tp_dreq_valid_t4       (tp_dreq_valid_t4),
      .tp_dreq_op_t4          (tp_dreq_op_t4),
      .tp_dreq_line_t4        (),
      .tp_dreq_set_t4         (tp_dreq_set_t4),
      .tp_dreq_way_t4         (tp_dreq_way_t4),
      .tp_dreq_data_t4        (tp_dreq_data_t4),
      .tp_dreq_mask_t4        (tp_dreq_mask_t4),
      .tp_dreq_poison_t4      (tp_dreq_poison_t4),
      .tp_dreq_gnt_hdr_t4     (tp_dreq_gnt_hdr_t4),
      .tp_dreq_wb_idx_t4      (tp_dreq_wb_idx_t4),
      .tp_dreq_amo_op_t4      (tp_dreq_amo_op_t4),
      .tp_dreq_amo_size_t4    (tp_dreq_amo_size_t4),
      .tp_dreq_amo_offset_t4  (tp_dreq_amo_offset_t4),
      .dt_hold                (dt_hold),
      .mm_wb_avail            (mm_wb_avail),
      .mm_wb_free_idx         (mm_wb_free_idx),
      .tp_wb_alloc_t3         (tp_wb_alloc_t3),
      .tp_wb_line_t3          (tp_wb_line_t3),
      .tp_wb_array_t3         (tp_wb_array_t3),
      .tp_wb_wait_t3          (tp_wb_wait_t3),
      .tp_wb_poison_t3        (tp_wb_poison_t3),
      .mm_wb_freed            (mm_wb_freed),
      .mm_wb_freed_idx        (mm_wb_freed_idx)
  );

  // knobs
  int max_entries;
  int wb_capacity;
  int hold_percent;
  int block_percent;
  int fill_min, fill_max;
  int credit_free_percent;
  bit cmp_sync;
  bit [8:0] dest_stall;
  bit generate_on;
  int gen_percent;

  // address helpers
  function automatic [41:0] line_of(int set, int tag);
    return {tag[TAG_W-1:0], set[SW-1:0], BANK};
  endfunction

  function automatic int set_of(logic [41:0] line);
    return int'(line[SW+1:2]);
  endfunction

  function automatic [14:0] dir_word(bit dirty, bit [7:0] sharers, bit owner_valid, int owner,
                                     int rrpv);
    logic [14:0] word;
    word = '0;
    word[1:0] = rrpv[1:0];
    word[2] = dirty;
    word[10:3] = sharers;
    word[13:11] = owner[2:0];
    word[14] = owner_valid;
    return word;
  endfunction

  // directory reference, RRPV kept as a set of possible values
  bit ref_valid[SETS][16];
  logic [41:0] ref_line[SETS][16];
  logic [14:0] ref_dir[SETS][16];
  bit [3:0] ref_rrpv[SETS][16];
  int last_age_cycle[SETS];
  int last_age_dmax[SETS];

  function automatic int find_way(logic [41:0] line);
    int s;
    s = set_of(line);
    for (int w = 0; w < 16; w++) if (ref_valid[s][w] && ref_line[s][w] == line) return w;
    return -1;
  endfunction

  // ways taken out of use by an injected uncorrectable tag error
  bit [15:0] ref_oos[SETS];

  // ways valid when the flush started and not yet dropped
  bit flush_pending[SETS][16];

  // owner number is a don't care while the owner is not valid
  function automatic bit dir_same(logic [14:0] a, logic [14:0] b);
    return a[2] == b[2] && a[10:3] == b[10:3] && a[14] == b[14] && (!a[14] || a[13:11] == b[13:11]);
  endfunction

  function automatic int rrpv_min(bit [3:0] m);
    for (int v = 0; v < 4; v++) if (m[v]) return v;
    return 3;
  endfunction

  function automatic int rrpv_max(bit [3:0] m);
    for (int v = 3; v >= 0; v--) if (m[v]) return v;
    return 0;
  endfunction

  function automatic bit [3:0] rrpv_shift(bit [3:0] m, int dlo, int dhi);
    bit [3:0] r;
    r = '0;
    for (int v = 0; v < 4; v++)
    if (m[v]) for (int d = dlo; d <= dhi; d++) r[(v+d>3)?3 : v+d] = 1'b1;
    return r;
  endfunction

  // L1 model used to keep the traffic legal and to answer snoops
  int l1_state[8][int];
  bit l1_evicting[8][int];
  bit l1_evict_dirty[8][int];

  function automatic int l1_get(int core, logic [41:0] line);
    if (!l1_state[core].exists(int'(line[31:0]))) return L1_I;
    return l1_state[core][int'(line[31:0])];
  endfunction

  // apply a snoop to one core, returns {data, kept S}
  function automatic bit [1:0] l1_snoop(int core, logic [41:0] line, bit downgrade);
    int key;
    int st;
    key = int'(line[31:0]);
    if (l1_evicting[core].exists(key) && l1_evicting[core][key])
      return {l1_evict_dirty[core][key], 1'b0};
    st = l1_get(core, line);
    if (st == L1_I) return 2'b00;
    l1_state[core][key] = downgrade ? L1_S : L1_I;
    return {st == L1_M, downgrade};
  endfunction

  // outstanding requests
  typedef struct {
    bit valid;
    int src;
    logic [3:0] opc;
    logic [41:0] line;
    logic [5:0] offset;
    bit two_beats;
    logic [511:0] data;
    logic [63:0] mask;
    logic [1:0] poison;
    logic [3:0] amo_op;
    bit amo_size;
    int arrive;
    int sent;
  } req_t;

  req_t reqs[MAX_OUT];
  int open_reqs;
  int total_sent, total_granted;

  function automatic int find_req(int src, logic [41:0] line);
    for (int i = 0; i < MAX_OUT; i++)
    if (reqs[i].valid && reqs[i].src == src && reqs[i].line == line) return i;
    return -1;
  endfunction

  // expected outcome of a lookup from the grant table
  typedef struct {
    int outcome;
    logic [1:0] gstate;
    bit gdata;
    bit gnt;
    logic [7:0] targets;
    bit snp_opc;
    bit write;
    bit amo;
    logic [14:0] newdir;
    bit [3:0] newrrpv;
  } expect_t;

  function automatic expect_t classify(int src, logic [3:0] opc, logic [41:0] line);
    expect_t x;
    int s, w;
    logic [14:0] d;
    logic [7:0] sh, rb, others;
    bit ov;
    int ow;
    s = set_of(line);
    w = find_way(line);
    x = '{default: 0};
    x.gnt = 1'b1;
    rb = (src < 8) ? 8'(1 << src) : 8'h00;
    if (w >= 0) begin
      d = ref_dir[s][w];
      x.newdir = d;
      x.newrrpv = ref_rrpv[s][w] | 4'b0001;
    end else begin
      d = '0;
    end
    sh = d[10:3];
    ov = d[14];
    ow = int'(d[13:11]);
    others = sh & ~rb;
    case (opc)
      YL2_OPC_READ_SHARED: begin
        x.gdata = 1'b1;
        if (w < 0) begin
          x.outcome = OUT_ALLOC;
          x.gstate  = YL2_STATE_E;
        end else if (others == 0) begin
          x.gstate  = YL2_STATE_E;
          x.newdir  = dir_word(d[2], rb, 1'b1, src, 0);
          x.newrrpv = 4'b0001;
        end else if (ov && ow != src) begin
          x.outcome = OUT_TXN;
          x.gstate  = YL2_STATE_S;
          x.targets = 8'(1 << ow);
          x.snp_opc = YL2_SNP_DOWNGRADE;
        end else begin
          x.gstate  = YL2_STATE_S;
          x.newdir  = dir_word(d[2], sh | rb, 1'b0, 0, 0);
          x.newrrpv = 4'b0001;
        end
      end
      YL2_OPC_READ_UNIQUE, YL2_OPC_UPGRADE: begin
        x.gstate = YL2_STATE_E;
        x.gdata  = !(opc == YL2_OPC_UPGRADE && w >= 0 && (sh & rb) != 0);
        if (w < 0) begin
          x.outcome = OUT_ALLOC;
        end else if (others == 0) begin
          x.newdir  = dir_word(d[2], rb, 1'b1, src, 0);
          x.newrrpv = 4'b0001;
        end else begin
          x.outcome = OUT_TXN;
          x.targets = others;
          x.snp_opc = YL2_SNP_INVALIDATE;
        end
      end
      YL2_OPC_EVICT_CLEAN, YL2_OPC_EVICT_DIRTY: begin
        x.gstate = YL2_STATE_I;
        if (w >= 0 && (sh & rb) != 0) begin
          x.newdir[10:3] = sh & ~rb;
          if (ov && ow == src) begin
            x.newdir[14] = 1'b0;
            if (opc == YL2_OPC_EVICT_DIRTY) begin
              x.newdir[2] = 1'b1;
              x.write = 1'b1;
            end
          end
        end
      end
      YL2_OPC_READ_UNCACHED: begin
        x.gstate = YL2_STATE_I;
        x.gdata  = 1'b1;
        if (w < 0) begin
          x.outcome = OUT_NONALLOC;
        end else if (ov && ow != src) begin
          x.outcome = OUT_TXN;
          x.targets = 8'(1 << ow);
          x.snp_opc = YL2_SNP_DOWNGRADE;
        end
      end
      default: begin
        x.gstate = YL2_STATE_I;
        x.gdata  = (opc == YL2_OPC_ATOMIC);
        if (w < 0) begin
          x.outcome = OUT_ALLOC;
          x.gnt = 1'b0;
        end else if (sh != 0) begin
          x.outcome = OUT_TXN;
          x.gnt = 1'b0;
          x.targets = sh;
          x.snp_opc = YL2_SNP_INVALIDATE;
        end else begin
          x.newdir[2] = 1'b1;
          x.write = (opc == YL2_OPC_WRITE_UNCACHED);
          x.amo = (opc == YL2_OPC_ATOMIC);
        end
      end
    endcase
    return x;
  endfunction

  // miss entry model
  bit e_valid[ENTRIES];
  int e_kind[ENTRIES];
  logic [41:0] e_line[ENTRIES];
  int e_set[ENTRIES];
  int e_way[ENTRIES];
  int e_src[ENTRIES];
  logic [3:0] e_opc[ENTRIES];
  bit e_gnt[ENTRIES];
  logic [1:0] e_gstate[ENTRIES];
  bit e_gdata[ENTRIES];
  bit e_credit[ENTRIES];
  logic [14:0] e_dir[ENTRIES];
  logic [7:0] e_targets[ENTRIES];
  bit e_snp_opc[ENTRIES];
  bit e_victim[ENTRIES];
  logic [41:0] e_vline[ENTRIES];
  logic [14:0] e_vdir[ENTRIES];
  bit e_wb[ENTRIES];
  int e_wb_idx[ENTRIES];
  int e_merges[ENTRIES];
  int e_phase[ENTRIES];
  int e_timer[ENTRIES];
  int e_alloc_cycle[ENTRIES];
  logic [14:0] e_newdir[ENTRIES];
  bit e_cmp_tag[ENTRIES];
  bit e_cmp_valid[ENTRIES];
  bit e_granted[ENTRIES];
  bit e_gntn_sent[ENTRIES];

  // A WriteUncached or Atomic entry is held where it would retire, until its requester's replay
  // releases it.
  bit e_hold[ENTRIES];
  bit e_released[ENTRIES];
  int e_release_cycle[ENTRIES];
  int holds_seen, releases_seen, absent_releases;

  // an injected uncorrectable tag error takes the way of this held line out of use
  bit absent_armed;
  logic [41:0] absent_line;
  int entries_used;
  bit merge_ok_now[ENTRIES];
  bit merge_ok_prev[ENTRIES];
  int allocs, merges_seen, retires;

  // recently retired entries for the one-cycle CAM window
  int rr_cycle[ENTRIES];
  logic [41:0] rr_line[ENTRIES];
  logic [41:0] rr_vline[ENTRIES];
  bit rr_victim[ENTRIES];
  int rr_set[ENTRIES];
  int rr_way[ENTRIES];
  bit rr_reserve[ENTRIES];

  // Registered copy of the entry and writeback models, loaded with nonblocking assignments at the
  // end of the clocked model, for the design inputs below. Read directly, the blocking updates of
  // the model reached the design in the same edge or one edge later depending on the evaluation
  // order, which line coverage changes.
  bit e_valid_q[ENTRIES];
  int e_kind_q[ENTRIES];
  logic [41:0] e_line_q[ENTRIES];
  int e_set_q[ENTRIES];
  int e_way_q[ENTRIES];
  int e_src_q[ENTRIES];
  bit e_victim_q[ENTRIES];
  logic [41:0] e_vline_q[ENTRIES];
  int e_merges_q[ENTRIES];
  int e_phase_q[ENTRIES];
  int max_entries_q;
  bit take_valid_q;
  int take_idx_q;

  function automatic bit reserves_way(int i);
    return e_kind[i] != 1;
  endfunction

  // CAM and set reservation, combinational over the registered entries
  always_comb begin
    ms_cam_hit_t2 = 1'b0;
    ms_cam_idx_t2 = '0;
    ms_cam_victim_t2 = 1'b0;
    ms_cam_mergeable_t2 = 1'b0;
    ms_cam_held_t2 = 1'b0;
    ms_set_ways_t2 = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (e_valid_q[i]) begin
        if (e_line_q[i] == tp_cam_line_t2) begin
          ms_cam_hit_t2 = 1'b1;
          ms_cam_idx_t2 = 6'(i);
          ms_cam_victim_t2 = 1'b0;
          ms_cam_mergeable_t2 = e_kind_q[i] == 0 && e_phase_q[i] == PH_WAIT && e_merges_q[i] < 4;
          ms_cam_held_t2 = e_phase_q[i] == PH_HELD;
        end else if (e_victim_q[i] && e_vline_q[i] == tp_cam_line_t2) begin
          ms_cam_hit_t2 = 1'b1;
          ms_cam_idx_t2 = 6'(i);
          ms_cam_victim_t2 = 1'b1;
          // the flag describes the entry, whichever of its lines matched
          ms_cam_mergeable_t2 = e_kind_q[i] == 0 && e_phase_q[i] == PH_WAIT && e_merges_q[i] < 4;
        end
        if (e_set_q[i] == int'(tp_cam_set_t2) && e_kind_q[i] != 1) ms_set_ways_t2[e_way_q[i]] = 1'b1;
      end
    end
  end

  always_comb begin
    ms_alloc_idx = 6'd63;
    for (int i = 31; i >= 0; i--) if (!e_valid_q[i] && i < max_entries_q) ms_alloc_idx = 6'(i);
    if (tp_alloc_kind_t3 == 2'd3) ms_alloc_idx = 6'(MAINT);
  end

  assign ms_maint_free = !e_valid_q[MAINT];

  // grant credits taken by the entries
  logic take_valid;
  int take_idx;
  logic count_take;
  logic [3:0] count_dest;
  assign ms_gntd_take = count_take || (take_valid_q && tp_gntd_avail[e_src_q[take_idx_q]]);
  assign ms_gntd_dest = count_take ? count_dest : 4'(e_src_q[take_idx_q]);

  // the entry chosen for a take waits on its destination until it has the credit
  always_comb begin
    ms_gntd_wait = '0;
    if (take_valid_q) ms_gntd_wait[e_src_q[take_idx_q]] = 1'b1;
  end

  // an entry's dataless grant waits at most six cycles behind T4 grants
  int gntn_blocked;
  int gntn_blocked_max;
  always @(posedge clk)
    if (!rst_n || !ms_gntn_valid || tp_gntn_ready) gntn_blocked <= 0;
    else begin
      gntn_blocked <= gntn_blocked + 1;
      if (gntn_blocked + 1 > gntn_blocked_max) gntn_blocked_max <= gntn_blocked + 1;
      if (gntn_blocked + 1 > 6)
        fail($sformatf("an entry's dataless grant has waited %0d cycles behind T4 grants",
                       gntn_blocked + 1));
    end

  always @(posedge clk)
    if (rst_n && u_tagpipe.u_stage.pick_take_gntd_t0 &&
        ms_gntd_wait[u_tagpipe.u_stage.pick_source_t0])
      fail($sformatf("T0 takes a data credit of destination %0d while an entry waits for one",
                     u_tagpipe.u_stage.pick_source_t0));

  always_comb begin
    ms_free_count = '0;
    for (int i = 0; i < 32; i++)
    if (!e_valid_q[i] && i < max_entries_q) ms_free_count = ms_free_count + 6'd1;
  end

  // destination grant buffers
  int gd_occ[9], gn_occ[9];
  int gd_count[9];

  // writeback entries
  bit wb_busy[16];
  bit wb_kick;
  // a freed writeback entry reported in every cycle wakes the requests parked for one again and again
  bit wb_wake_all;
  bit wb_array[16];
  bit wb_got_array[16];
  bit wb_released[16];
  int wb_timer[16];
  bit wb_busy_q[16];
  int wb_capacity_q;

  // As in yl2_mem, an entry is offered again only after the cycle that reports it freed, because
  // the lookup drops an allocation of an entry freed in the same cycle.
  always_comb begin
    mm_wb_avail = 1'b0;
    mm_wb_free_idx = '0;
    for (int i = 15; i >= 0; i--)
    if (!wb_busy_q[i] && !(mm_wb_freed && int'(mm_wb_freed_idx) == i) && i < wb_capacity_q) begin
      mm_wb_avail = 1'b1;
      mm_wb_free_idx = 4'(i);
    end
  end

  // history of the block and hold inputs
  bit [7:0] block_hist[8];
  bit hold_hist[8];

  // source side
  int req_credits[9];
  int evict_credits[8];
  req_t lane_q[9][$];
  req_t evict_q[8][$];
  int req_beat_src, evict_beat_src;
  int req_beat, evict_beat;
  int rr_req, rr_evict;

  // queued grants from entries
  logic [52:0] ms_gntn_expect[$];

  task automatic send_request(int src, logic [3:0] opc, logic [41:0] line);
    req_t r;
    int   slot;
    r = '{default: 0};
    r.valid = 1'b1;
    r.src = src;
    r.opc = opc;
    r.line = line;
    r.sent = cycle;
    r.arrive = -1;
    for (int b = 0; b < 16; b++) r.data[b*32+:32] = rnd(32'hffffffff);
    r.poison = {chance(5), chance(5)};
    if (opc == YL2_OPC_WRITE_UNCACHED) begin
      r.two_beats = chance(50);
      r.offset = r.two_beats ? 6'd0 : (chance(50) ? 6'd32 : 6'd0);
      r.mask = {rnd(32'hffffffff), rnd(32'hffffffff)};
      if (!r.two_beats) r.mask = r.offset[5] ? {r.mask[63:32], 32'h0} : {32'h0, r.mask[31:0]};
    end else if (opc == YL2_OPC_ATOMIC) begin
      r.amo_op   = 4'(rnd(9));
      r.amo_size = chance(50);
      r.offset   = r.amo_size ? 6'(rnd(8) * 8) : 6'(rnd(16) * 4);
    end else if (opc == YL2_OPC_EVICT_DIRTY) begin
      r.mask = '1;
    end
    slot = -1;
    for (int i = 0; i < MAX_OUT; i++)
      if (!reqs[i].valid) begin
        slot = i;
        break;
      end
    if (slot < 0) begin
      fail("request table full");
      return;
    end
    reqs[slot] = r;
    open_reqs++;
    total_sent++;
    if (src < 8) begin
      if (opc == YL2_OPC_EVICT_CLEAN || opc == YL2_OPC_EVICT_DIRTY) begin
        l1_evicting[src][int'(line[31:0])] = 1'b1;
        l1_evict_dirty[src][int'(line[31:0])] = (opc == YL2_OPC_EVICT_DIRTY);
        l1_state[src][int'(line[31:0])] = L1_I;
        evict_q[src].push_back(r);
        return;
      end
    end
    lane_q[src].push_back(r);
  endtask

  // traffic generator
  logic [41:0] pool[$];

  task automatic make_pool(int sets, int lines_per_set, int first_set);
    pool.delete();
    for (int s = 0; s < sets; s++)
      for (int t = 0; t < lines_per_set; t++)
        pool.push_back(line_of(first_set + s, 100 + t * 7 + s));
  endtask

  function automatic bit source_busy(int src, logic [41:0] line);
    return find_req(src, line) >= 0;
  endfunction

  task automatic random_request();
    int src;
    logic [41:0] line;
    int st;
    int pick;
    logic [3:0] opc;
    src  = rnd(9);
    line = pool[rnd(pool.size())];
    if (source_busy(src, line)) return;
    if (src < 8 && l1_evicting[src].exists(int'(line[31:0])) && l1_evicting[src][int'(line[31:0])])
      return;
    pick = rnd(100);
    if (src == 8) begin
      opc = pick < 40 ? YL2_OPC_READ_UNCACHED : pick < 75 ? YL2_OPC_WRITE_UNCACHED : YL2_OPC_ATOMIC;
    end else begin
      st = l1_get(src, line);
      case (st)
        L1_I:
        opc = pick < 40 ? YL2_OPC_READ_SHARED : pick < 65 ? YL2_OPC_READ_UNIQUE :
              pick < 80 ? YL2_OPC_READ_UNCACHED : pick < 92 ? YL2_OPC_WRITE_UNCACHED : YL2_OPC_ATOMIC;
        L1_S: opc = pick < 50 ? YL2_OPC_UPGRADE : YL2_OPC_EVICT_CLEAN;
        L1_E: begin
          if (pick < 50) begin
            l1_state[src][int'(line[31:0])] = L1_M;
            return;
          end
          opc = YL2_OPC_EVICT_CLEAN;
        end
        default: opc = YL2_OPC_EVICT_DIRTY;
      endcase
    end
    send_request(src, opc, line);
  endtask

  // lane beat for a request
  function automatic [61:0] req_hdr(req_t r);
    logic [61:0] h;
    logic [47:0] addr;
    addr = {r.line, r.offset};
    h = '0;
    h[47:0] = addr;
    h[51:48] = r.opc;
    h[55:52] = r.amo_op;
    h[56] = r.amo_size;
    h[57] = r.two_beats;
    h[61:58] = 4'(r.src);
    return h;
  endfunction

  function automatic int beats_of(req_t r);
    if (r.opc == YL2_OPC_EVICT_DIRTY) return 2;
    if (r.opc == YL2_OPC_WRITE_UNCACHED && r.two_beats) return 2;
    return 1;
  endfunction

  function automatic int beat_index(req_t r, int b);
    if (beats_of(r) == 2) return b;
    return r.offset[5];
  endfunction

  // grant checks
  task automatic grant_seen(int dest, logic [41:0] line, logic [3:0] opc, logic [1:0] state,
                            string path);
    int i;
    i = find_req(dest, line);
    if (i < 0) begin
      fail($sformatf("%s grant to %0d line %h with no request", path, dest, line));
      return;
    end
    if (reqs[i].opc != opc)
      fail($sformatf(
           "%s grant to %0d line %h opcode %0d, request %0d", path, dest, line, opc, reqs[i].opc));
    if (dest < 8) begin
      case (reqs[i].opc)
        YL2_OPC_READ_SHARED, YL2_OPC_READ_UNIQUE, YL2_OPC_UPGRADE:
        l1_state[dest][int'(line[31:0])] = (state == YL2_STATE_S) ? L1_S : L1_E;
        YL2_OPC_EVICT_CLEAN, YL2_OPC_EVICT_DIRTY: l1_evicting[dest][int'(line[31:0])] = 1'b0;
        default: ;
      endcase
    end
    reqs[i].valid = 1'b0;
    open_reqs--;
    total_granted++;
  endtask

  // lines of grant data buffer per destination, the I/O port last
  function automatic int gntd_slots(int dest);
    return dest == 8 ? YL2_IO_GNTD_SLOTS : YL2_GNTD_SLOTS;
  endfunction

  task automatic gntd_deliver(int dest);
    gd_occ[dest]++;
    gd_count[dest]++;
    if (gd_occ[dest] > gntd_slots(dest))
      fail($sformatf("grant-with-data buffer of destination %0d overflows (%0d)", dest, gd_occ[dest]
           ));
  endtask

  // an entry that the lookup in T3 at cycle t must have seen holds the line
  function automatic bit line_busy(logic [41:0] line, int t3_cycle, output int idx);
    idx = -1;
    for (int i = 0; i < ENTRIES; i++)
    if (e_valid[i] && e_alloc_cycle[i] < t3_cycle &&
        (e_line[i] == line || (e_victim[i] && e_vline[i] == line))) begin
      idx = i;
      return 1'b1;
    end
    for (int i = 0; i < ENTRIES; i++)
    if (rr_cycle[i] >= t3_cycle - 1 && (rr_line[i] == line || (rr_victim[i] && rr_vline[i] == line)))
    begin
      idx = i;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // victim rule check, with the retired-last-cycle ways optionally counted as reserved
  function automatic bit victim_ok(int s, int src, int way, bit count_retired, output string why);
    bit [15:0] allowed, reserved, cand, inv, free_lines, held;
    int cls;
    logic [15:0] mask;
    int best;
    allowed = '1;
    cls = int'(cfg_class_of_src[src*2+:2]);
    mask = cfg_way_mask[cls*16+:16];
    if (mask != 0) allowed = mask;
    reserved = '0;
    for (int i = 0; i < ENTRIES; i++)
    if (e_valid[i] && e_set[i] == s && reserves_way(i)) reserved[e_way[i]] = 1'b1;
    if (count_retired)
      for (int i = 0; i < ENTRIES; i++)
      if (rr_cycle[i] == cycle - 1 && rr_set[i] == s && rr_reserve[i]) reserved[rr_way[i]] = 1'b1;
    cand = allowed & ~reserved & ~ref_oos[s];
    inv = '0;
    free_lines = '0;
    held = '0;
    for (int w = 0; w < 16; w++)
    if (cand[w]) begin
      if (!ref_valid[s][w]) inv[w] = 1'b1;
      else if (ref_dir[s][w][10:3] == 0 && !ref_dir[s][w][14]) free_lines[w] = 1'b1;
      else held[w] = 1'b1;
    end
    why = "";
    if (cand == 0) begin
      why = "allocation with every allowed way reserved";
      return 1'b0;
    end
    if (inv != 0) begin
      if (!inv[way]) why = $sformatf("way %0d chosen while invalid ways %h are free", way, inv);
      return inv[way];
    end
    if (free_lines != 0) begin
      if (!free_lines[way]) begin
        why = $sformatf("way %0d chosen while unheld lines %h exist", way, free_lines);
        return 1'b0;
      end
    end else if (!held[way]) begin
      why = $sformatf("way %0d not a candidate", way);
      return 1'b0;
    end
    best = 0;
    for (int w = 0; w < 16; w++)
    if ((free_lines != 0 ? free_lines[w] : held[w]) && rrpv_min(ref_rrpv[s][w]) > best)
      best = rrpv_min(ref_rrpv[s][w]);
    if (rrpv_max(ref_rrpv[s][way]) < best) begin
      why = $sformatf("way %0d rrpv %b below the oldest candidate (%0d)", way, ref_rrpv[s][way],
                      best);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // T4 checks wait one cycle behind the T3 decision
  bit pend_wbread;
  int pend_wb_set, pend_wb_way, pend_wb_idx;
  int t3_events, t4_grants;

  // flush and scrub observation
  bit flush_on;
  bit flush_quiet;
  bit flush_wb_line[logic [41:0]];
  int flush_drops, flush_maint, flush_wbs;
  int scrub_reads;
  int scrub_last_set;
  int scrub_progress;
  int scrub_lag_max;
  int scrub_due_max;
  logic [41:0] line_t3;
  int cov_victim_mergeable;
  int cov_victim_parked;
  int cov_lock_parked;
  int cov_claim_parked;
  int cov_claim_kept;
  bit claim_repeated;
  int last_alloc_cycle;
  bit last_alloc_victim;
  logic [41:0] last_alloc_vline;
  bit flush_done_seen;
  int flush_done_cycle;
  int flush_set_longest;
  int flush_set_longest_at;
  int flush_set_since;
  int flush_set_seen;

  // a flush drop reaches the array at T4 with the tag valid bit clear
  task automatic flush_drop_check();
    int s;
    s = int'(tp_dir_waddr);
    for (int w = 0; w < 16; w++) begin
      if (!tp_dir_tag_wmask[w] || tp_dir_tag_wdata[w*(TAG_W+1)+TAG_W] || !ref_valid[s][w]) continue;
      if (ref_dir[s][w][10:3] != 0 || ref_dir[s][w][14])
        fail($sformatf("line %h dropped by the flush while L1s hold it (%h)", ref_line[s][w],
                       ref_dir[s][w]));
      if (ref_dir[s][w][2] && !flush_wb_line.exists(ref_line[s][w]))
        fail($sformatf("dirty line %h dropped by the flush without a writeback", ref_line[s][w]));
      if (flush_wb_line.exists(ref_line[s][w])) flush_wb_line.delete(ref_line[s][w]);
      ref_valid[s][w] = 1'b0;
      ref_dir[s][w] = '0;
      flush_pending[s][w] = 1'b0;
      flush_drops++;
    end
  endtask

  // coverage
  int cov_hazard;
  int cov_line_gap [4];
  int cov_set_gap  [4];
  int cov_compared;
  int cov_blocked;
  int shared_dirty_wait, shared_dirty_nowait;
  int line_arrive[logic  [41:0]];
  int set_arrive [SETS];

  task automatic note_arrival(logic [41:0] line);
    int g;
    if (line_arrive.exists(line)) begin
      g = cycle - line_arrive[line];
      if (g >= 1 && g <= 3) cov_line_gap[g]++;
    end
    g = cycle - set_arrive[set_of(line)];
    if (g >= 1 && g <= 3) cov_set_gap[g]++;
    line_arrive[line] = cycle;
    set_arrive[set_of(line)] = cycle;
  endtask

  task automatic check_block(int src, int back, string what);
    if (src < 8 && block_hist[back][src] && block_hist[back+1][src])
      fail($sformatf("%s of source %0d chosen at T0 while sn_block_src held it", what, src));
  endtask

  // T4 grants and data requests
  task automatic observe_t4();
    logic [52:0] hdr;
    int dest, i, busy_idx, s, w;
    logic [41:0] line;
    expect_t x;
    bit dreq_used;
    dreq_used = 1'b0;

    if (pend_wbread) begin
      if (!(tp_dreq_valid_t4 && tp_dreq_op_t4 == 2'd1 && int'(tp_dreq_set_t4) == pend_wb_set &&
            int'(tp_dreq_way_t4) == pend_wb_way && int'(tp_dreq_wb_idx_t4) == pend_wb_idx))
        fail($sformatf(
             "victim read of set %0d way %0d into writeback entry %0d missing at T4",
             pend_wb_set,
             pend_wb_way,
             pend_wb_idx
             ));
      else begin
        dreq_used = 1'b1;
        wb_got_array[pend_wb_idx] = 1'b1;
      end
      pend_wbread = 1'b0;
    end else if (tp_dreq_valid_t4 && tp_dreq_op_t4 == 2'd1) begin
      fail("victim read without a dirty victim");
    end

    if (tp_dreq_valid_t4 && tp_dreq_op_t4 == 3'd4 && !dreq_used) begin
      s = int'(tp_dreq_set_t4);
      w = int'(tp_dreq_way_t4);
      dreq_used = 1'b1;
      scrub_reads++;
      if (!ref_valid[s][w]) fail($sformatf("scrub read of set %0d way %0d, which is invalid", s, w));
      if (scrub_last_set < 0) scrub_progress = s;
      else scrub_progress += (s - scrub_last_set + SETS) % SETS;
      scrub_last_set = s;
    end

    if (!tp_gnt_issue_valid_t4) begin
      if (tp_dreq_valid_t4 && !dreq_used)
        fail($sformatf("data request op %0d without a T4 grant", tp_dreq_op_t4));
      return;
    end
    t4_grants++;
    dest = int'(tp_gnt_issue_dest_t4);
    if (tp_dreq_valid_t4 && (tp_dreq_op_t4 == 2'd0 || tp_dreq_op_t4 == 2'd3)) begin
      hdr = tp_dreq_gnt_hdr_t4;
    end else if (bk_gntn_valid) begin
      hdr = bk_gntn_hdr;
    end else begin
      fail($sformatf("T4 grant to %0d without a header on either lane", dest));
      return;
    end
    line = hdr[41:0];
    if (int'(hdr[52:49]) != dest)
      fail($sformatf("T4 grant destination %0d, issue count %0d", hdr[52:49], dest));
    i = find_req(dest, line);
    if (i < 0) begin
      fail($sformatf("T4 grant to %0d line %h with no request", dest, line));
      return;
    end
    check_block(dest, 4, "request granted at T4");
    // the requester's replay is served on the line of the entry it released in its T3
    if (line_busy(line, cycle - 1, busy_idx) &&
        !(e_released[busy_idx] && e_release_cycle[busy_idx] == cycle - 1 && e_src[busy_idx] == dest &&
          e_line[busy_idx] == line))
      fail($sformatf("hit on line %h while entry %0d holds it", line, busy_idx));
    x = classify(dest, reqs[i].opc, line);
    if (x.outcome != OUT_HIT)
      fail($sformatf(
           "line %h src %0d opc %0d hit at T4, expected outcome %0d",
           line,
           dest,
           reqs[i].opc,
           x.outcome
           ));
    if (hdr[47:46] != x.gstate || (tp_dreq_valid_t4 && tp_dreq_op_t4 != 2'd2) != x.gdata || hdr[48])
      fail($sformatf(
           "line %h src %0d opc %0d granted state %0d data %0d error %0d, expected %0d %0d",
           line,
           dest,
           reqs[i].opc,
           hdr[47:46],
           tp_dreq_valid_t4 && tp_dreq_op_t4 != 2,
           hdr[48],
           x.gstate,
           x.gdata
           ));
    s = set_of(line);
    w = find_way(line);
    if (x.gdata) begin
      if (!(tp_dreq_valid_t4 && int'(tp_dreq_set_t4) == s && int'(tp_dreq_way_t4) == w))
        fail($sformatf(
             "grant read of line %h at set %0d way %0d, expected way %0d",
             line,
             tp_dreq_set_t4,
             tp_dreq_way_t4,
             w
             ));
      if (x.amo && !(tp_dreq_op_t4 == 2'd3 && tp_dreq_amo_op_t4 == reqs[i].amo_op &&
                     tp_dreq_amo_size_t4 == reqs[i].amo_size &&
                     tp_dreq_amo_offset_t4 == reqs[i].offset))
        fail($sformatf("atomic on line %h request fields differ", line));
      if (!x.amo && tp_dreq_op_t4 != 2'd0)
        fail($sformatf("grant read of line %h with op %0d", line, tp_dreq_op_t4));
      gntd_deliver(dest);
    end
    if (x.write) begin
      if (!(tp_dreq_valid_t4 && tp_dreq_op_t4 == 2'd2 && int'(tp_dreq_set_t4) == s &&
            int'(tp_dreq_way_t4) == w))
        fail($sformatf("write of line %h missing at T4", line));
      else if (tp_dreq_mask_t4 != reqs[i].mask)
        fail($sformatf("write mask of line %h %h, sent %h", line, tp_dreq_mask_t4, reqs[i].mask));
      else if ((reqs[i].mask[31:0] != 0 && tp_dreq_poison_t4[0] != reqs[i].poison[0]) ||
               (reqs[i].mask[63:32] != 0 && tp_dreq_poison_t4[1] != reqs[i].poison[1]))
        fail($sformatf(
             "write poison of line %h %b, sent %b", line, tp_dreq_poison_t4, reqs[i].poison));
      else
        for (int b = 0; b < 64; b++)
        if (reqs[i].mask[b] && tp_dreq_data_t4[b*8+:8] != reqs[i].data[b*8+:8]) begin
          fail($sformatf("write data of line %h byte %0d differs", line, b));
          break;
        end
    end else if (!x.gdata && tp_dreq_valid_t4 && !dreq_used) begin
      fail($sformatf("unexpected data request op %0d with the grant of line %h", tp_dreq_op_t4, line
           ));
    end
    if (lost_case && x.write && line == lost_line && tp_dreq_valid_t4 && tp_dreq_op_t4 == 3'd2)
      lost_writes++;
    if (w >= 0) begin
      ref_dir[s][w]  = {x.newdir[14:2], 2'b00};
      ref_rrpv[s][w] = x.newrrpv;
    end
    grant_seen(dest, line, hdr[45:42], hdr[47:46], "T4");
  endtask

  // T3 allocations and merges
  task automatic observe_t3();
    expect_t x;
    int src, i, busy_idx, s, w, idx;
    logic [41:0] line;
    string why, why2;
    int maxv, dlo, dhi;

    // release of a held entry by its requester's replay
    if (tp_release_valid_t3) begin
      logic [3:0] t3_src, t3_opc;
      idx = int'(tp_release_idx_t3);
      t3_src = u_tagpipe.t3_hdr[61:58];
      t3_opc = u_tagpipe.t3_hdr[51:48];
      if (tp_alloc_valid_t3 || tp_merge_valid_t3) fail("release beside an allocation or merge");
      if (idx >= ENTRIES || !e_valid[idx] || e_phase[idx] != PH_HELD)
        fail($sformatf("release of entry %0d, which is not held", idx));
      else if (!u_tagpipe.t3_valid || u_tagpipe.t3_service || int'(t3_src) != e_src[idx] ||
               t3_opc != e_opc[idx] || line_t3 != e_line[idx])
        fail($sformatf("entry %0d (src %0d opc %0d line %h) released by a lookup of src %0d opc %0d line %h",
                       idx, e_src[idx], e_opc[idx], e_line[idx], t3_src, t3_opc, line_t3));
      else begin
        if (find_way(e_line[idx]) < 0) begin
          absent_releases++;
          if (u_tagpipe.done_action_t3 == 2'd0)
            fail($sformatf("replay of line %h found absent leaves its slot", e_line[idx]));
        end
        e_phase[idx] = PH_RETIRE;
        e_released[idx] = 1'b1;
        e_release_cycle[idx] = cycle;
        releases_seen++;
      end
    end

    if (tp_merge_valid_t3) begin
      t3_events++;
      idx = int'(tp_merge_idx_t3);
      if (tp_alloc_valid_t3) fail("merge and allocation in one cycle");
      if (idx >= 32 || !e_valid[idx]) fail($sformatf("merge into idle entry %0d", idx));
      else if (e_line[idx] != line_t3)
        fail($sformatf("request for line %h merged into entry %0d of line %h", line_t3, idx,
                       e_line[idx]));
      else if (!(merge_ok_prev[idx] || (e_kind[idx] == 0 && e_alloc_cycle[idx] == cycle - 1)) || e_merges[idx] >= 4)
        fail($sformatf(
             "merge into entry %0d kind %0d phase %0d merges %0d",
             idx,
             e_kind[idx],
             e_phase[idx],
             e_merges[idx]
             ));
      else e_merges[idx]++;
      merges_seen++;
    end

    // flush of a dirty line that no L1 holds, dropped at T4 after a read into a writeback entry
    if (tp_wb_alloc_t3 && !tp_alloc_valid_t3) begin
      line = tp_wb_line_t3;
      s = set_of(line);
      w = find_way(line);
      if (!flush_on) fail($sformatf("writeback entry for line %h without a request or flush", line));
      else if (w < 0) fail($sformatf("flush writeback of line %h, which is absent", line));
      else if (!ref_dir[s][w][2] || ref_dir[s][w][10:3] != 0 || ref_dir[s][w][14])
        fail($sformatf("flush writeback without snoops of line %h state %h", line, ref_dir[s][w]));
      else if (!tp_wb_array_t3 || tp_wb_wait_t3 || tp_wb_poison_t3)
        fail($sformatf("flush writeback of line %h array %0d wait %0d poison %0d", line,
                       tp_wb_array_t3, tp_wb_wait_t3, tp_wb_poison_t3));
      if (!mm_wb_avail) fail("writeback entry reserved while none is free");
      if (w >= 0) begin
        flush_wb_line[line] = 1'b1;
        flush_wbs++;
        wb_busy[mm_wb_free_idx] = 1'b1;
        wb_array[mm_wb_free_idx] = 1'b1;
        wb_got_array[mm_wb_free_idx] = 1'b0;
        wb_released[mm_wb_free_idx] = 1'b1;
        wb_timer[mm_wb_free_idx] = 3 + rnd(20);
        pend_wbread = 1'b1;
        pend_wb_set = s;
        pend_wb_way = w;
        pend_wb_idx = int'(mm_wb_free_idx);
      end
      return;
    end

    if (!tp_alloc_valid_t3) return;
    t3_events++;

    // maintenance entry for a flush of a line held by L1s or for a lost state word
    if (tp_alloc_kind_t3 == 2'd3) begin
      logic [7:0] holders;
      bit lost;
      line = tp_alloc_line_t3;
      s = set_of(line);
      w = find_way(line);
      lost = lost_live && line == lost_other;
      if (!flush_on && !lost) begin
        fail($sformatf("maintenance entry allocated for line %h without a flush", line));
        return;
      end
      if (w < 0 || int'(tp_alloc_way_t3) != w) begin
        fail($sformatf("maintenance entry for line %h way %0d, line in way %0d", line,
                       tp_alloc_way_t3, w));
        return;
      end
      if (e_valid[MAINT]) fail("second maintenance entry allocated");
      if (tp_alloc_hold_t3) fail($sformatf("maintenance entry for line %h allocated with a hold", line));

      // The directory word of a lost state word cannot be trusted, so every core is snooped and
      // the array copy is written back poisoned once the snoops are answered.
      if (lost) begin
        holders = 8'hff;
        for (int k = 0; k < ENTRIES; k++)
          if (e_valid[k] && reserves_way(k) && e_set[k] == s && e_way[k] == w)
            fail($sformatf("lost state word of set %0d way %0d taken while entry %0d reserves it",
                           s, w, k));
        if (tp_alloc_gnt_t3 || tp_alloc_gnt_state_t3 != YL2_STATE_I)
          fail($sformatf("lost line %h maintenance entry grant %0d state %0d", line,
                         tp_alloc_gnt_t3, tp_alloc_gnt_state_t3));
        if (!tp_alloc_wb_t3 || !tp_wb_alloc_t3 || !tp_wb_wait_t3 || !tp_wb_array_t3 ||
            !tp_wb_poison_t3 || tp_wb_line_t3 != line)
          fail($sformatf("lost line %h writeback %0d/%0d wait %0d array %0d poison %0d", line,
                         tp_alloc_wb_t3, tp_wb_alloc_t3, tp_wb_wait_t3, tp_wb_array_t3,
                         tp_wb_poison_t3));
      end else begin
        holders = ref_dir[s][w][10:3] | (ref_dir[s][w][14] ? 8'(1 << ref_dir[s][w][13:11]) : 8'h00);
        if (holders == 0) fail($sformatf("flush entry for line %h that no L1 holds", line));
        if (!tp_alloc_wb_t3 || !tp_wb_alloc_t3 || !tp_wb_wait_t3 ||
            tp_wb_array_t3 != ref_dir[s][w][2] || tp_wb_line_t3 != line || tp_wb_poison_t3)
          fail($sformatf("flush of line %h writeback %0d/%0d wait %0d array %0d poison %0d", line,
                         tp_alloc_wb_t3, tp_wb_alloc_t3, tp_wb_wait_t3, tp_wb_array_t3,
                         tp_wb_poison_t3));
      end
      if (tp_alloc_snp_targets_t3 != holders || tp_alloc_snp_opcode_t3 != YL2_SNP_INVALIDATE)
        fail($sformatf("maintenance entry of line %h snoops %h op %0d, expected %h", line,
                       tp_alloc_snp_targets_t3, tp_alloc_snp_opcode_t3, holders));
      if (!mm_wb_avail) fail("writeback entry reserved while none is free");

      wb_busy[mm_wb_free_idx] = 1'b1;
      wb_array[mm_wb_free_idx] = tp_wb_array_t3;
      wb_got_array[mm_wb_free_idx] = 1'b0;
      wb_released[mm_wb_free_idx] = 1'b0;
      wb_timer[mm_wb_free_idx] = 3 + rnd(20);
      if (lost || ref_dir[s][w][2]) begin
        pend_wbread = 1'b1;
        pend_wb_set = s;
        pend_wb_way = w;
        pend_wb_idx = int'(mm_wb_free_idx);
      end

      e_valid[MAINT] = 1'b1;
      e_kind[MAINT] = 3;
      e_line[MAINT] = line;
      e_set[MAINT] = s;
      e_way[MAINT] = w;
      e_src[MAINT] = 0;
      e_opc[MAINT] = '0;
      e_gnt[MAINT] = 1'b0;
      e_gdata[MAINT] = 1'b0;
      e_credit[MAINT] = 1'b0;
      e_dir[MAINT] = lost ? 15'd0 : ref_dir[s][w];
      e_targets[MAINT] = holders;
      e_snp_opc[MAINT] = YL2_SNP_INVALIDATE;
      e_victim[MAINT] = 1'b0;
      e_wb[MAINT] = 1'b1;
      e_wb_idx[MAINT] = int'(mm_wb_free_idx);
      e_merges[MAINT] = 0;
      e_phase[MAINT] = PH_WAIT;
      e_timer[MAINT] = fill_min + rnd(fill_max - fill_min + 1);
      e_alloc_cycle[MAINT] = cycle;
      e_granted[MAINT] = 1'b0;
      e_gntn_sent[MAINT] = 1'b0;
      e_hold[MAINT] = 1'b0;
      e_released[MAINT] = 1'b0;
      entries_used++;

      // the way leaves service at this lookup, unless it is the last one of the set
      if (lost) begin
        if ((~ref_oos[s] & ~(16'd1 << w)) != 16'd0) ref_oos[s][w] = 1'b1;
        lost_live = 1'b0;
        lost_taken++;
      end else begin
        flush_maint++;
      end
      return;
    end

    src = int'(tp_alloc_src_t3);
    line = tp_alloc_line_t3;
    s = set_of(line);
    i = find_req(src, line);
    if (i < 0) begin
      fail($sformatf("allocation for src %0d line %h with no request", src, line));
      return;
    end
    check_block(src, 3, "request allocated at T3");
    if (tp_alloc_opcode_t3 != reqs[i].opc)
      fail($sformatf("allocation opcode %0d, request %0d", tp_alloc_opcode_t3, reqs[i].opc));
    if (int'(tp_alloc_set_t3) != s)
      fail($sformatf("allocation set %0d for line %h", tp_alloc_set_t3, line));
    if (line_busy(line, cycle, busy_idx))
      fail($sformatf("second allocation for line %h while entry %0d holds it", line, busy_idx));
    if (int'(ms_alloc_idx) >= max_entries) begin
      fail("allocation with no free entry");
      return;
    end
    x = classify(src, reqs[i].opc, line);
    if (tp_alloc_hold_t3 != (!x.gnt && (x.outcome == OUT_ALLOC || x.outcome == OUT_TXN)))
      fail($sformatf("line %h src %0d opc %0d outcome %0d allocated with hold %0d", line, src,
                     reqs[i].opc, x.outcome, tp_alloc_hold_t3));
    case (x.outcome)
      OUT_TXN:
      if (tp_alloc_kind_t3 != 2'd2)
        fail($sformatf(
             "line %h opc %0d kind %0d, expected hit transaction",
             line,
             reqs[i].opc,
             tp_alloc_kind_t3
             ));
      OUT_ALLOC:
      if (tp_alloc_kind_t3 != 2'd0)
        fail($sformatf(
             "line %h opc %0d kind %0d, expected allocating miss",
             line,
             reqs[i].opc,
             tp_alloc_kind_t3
             ));
      OUT_NONALLOC:
      if (tp_alloc_kind_t3 != 2'd1)
        fail($sformatf(
             "line %h opc %0d kind %0d, expected non-allocating miss",
             line,
             reqs[i].opc,
             tp_alloc_kind_t3
             ));
      default:
      fail($sformatf(
           "line %h src %0d opc %0d allocated kind %0d, expected a hit",
           line,
           src,
           reqs[i].opc,
           tp_alloc_kind_t3
           ));
    endcase
    if (tp_alloc_gnt_t3 != x.gnt || (x.gnt && (tp_alloc_gnt_state_t3 != x.gstate || tp_alloc_gnt_data_t3 != x.gdata)))
      fail($sformatf(
           "line %h src %0d opc %0d entry grant %0d state %0d data %0d, expected %0d %0d %0d",
           line,
           src,
           reqs[i].opc,
           tp_alloc_gnt_t3,
           tp_alloc_gnt_state_t3,
           tp_alloc_gnt_data_t3,
           x.gnt,
           x.gstate,
           x.gdata
           ));
    if (tp_alloc_hold_t3 && tp_alloc_gnt_data_t3 != (reqs[i].opc == YL2_OPC_ATOMIC))
      fail($sformatf("line %h opc %0d held entry with grant data %0d", line, reqs[i].opc,
                     tp_alloc_gnt_data_t3));
    if (tp_alloc_credit_t3 != ((x.gnt && x.outcome != OUT_ALLOC) ||
                               (tp_alloc_hold_t3 && reqs[i].opc == YL2_OPC_WRITE_UNCACHED)))
      fail($sformatf(
           "line %h opc %0d kind %0d entry credit %0d",
           line,
           reqs[i].opc,
           tp_alloc_kind_t3,
           tp_alloc_credit_t3
           ));
    if (x.outcome == OUT_TXN) begin
      w = find_way(line);
      if (tp_alloc_snp_targets_t3 != x.targets || tp_alloc_snp_opcode_t3 != x.snp_opc)
        fail($sformatf(
             "line %h opc %0d snoops %h op %0d, expected %h op %0d",
             line,
             reqs[i].opc,
             tp_alloc_snp_targets_t3,
             tp_alloc_snp_opcode_t3,
             x.targets,
             x.snp_opc
             ));
      if (int'(tp_alloc_way_t3) != w)
        fail($sformatf("hit transaction way %0d, line in way %0d", tp_alloc_way_t3, w));
      if (!dir_same(tp_alloc_dir_t3, ref_dir[s][w]))
        fail($sformatf(
             "line %h directory word %h, expected %h", line, tp_alloc_dir_t3, ref_dir[s][w]));
      if (tp_alloc_victim_t3 || tp_alloc_wb_t3 || tp_wb_alloc_t3)
        fail("hit transaction with a victim");
    end
    if (x.outcome == OUT_ALLOC) begin
      w = int'(tp_alloc_way_t3);
      if (!victim_ok(s, src, w, 1'b0, why) && !victim_ok(s, src, w, 1'b1, why2))
        fail($sformatf("line %h victim: %s", line, why));
      flush_pending[s][w] = 1'b0;
      if (tp_alloc_victim_t3 != ref_valid[s][w])
        fail($sformatf(
             "victim flag %0d for way %0d valid %0d", tp_alloc_victim_t3, w, ref_valid[s][w]));
      if (ref_valid[s][w]) begin
        if (tp_alloc_victim_line_t3 != ref_line[s][w])
          fail($sformatf(
               "victim line %h, way %0d holds %h", tp_alloc_victim_line_t3, w, ref_line[s][w]));
        if (!dir_same(tp_alloc_victim_dir_t3, ref_dir[s][w]))
          fail($sformatf("victim directory %h, expected %h", tp_alloc_victim_dir_t3, ref_dir[s][w]
               ));
      end
      begin
        bit need_wb;
        bit dirty, ownerv;
        dirty   = ref_valid[s][w] && ref_dir[s][w][2];
        ownerv  = ref_valid[s][w] && ref_dir[s][w][14];
        need_wb = dirty || ownerv;
        if (tp_alloc_wb_t3 != need_wb || tp_wb_alloc_t3 != need_wb)
          fail($sformatf(
               "victim of way %0d dirty %0d owner %0d, writeback reserved %0d/%0d",
               w,
               dirty,
               ownerv,
               tp_alloc_wb_t3,
               tp_wb_alloc_t3
               ));
        if (need_wb && tp_wb_alloc_t3) begin
          if (!mm_wb_avail) fail("writeback entry reserved while none is free");
          if (tp_alloc_wb_idx_t3 != mm_wb_free_idx)
            fail($sformatf(
                 "writeback index %0d, free one is %0d", tp_alloc_wb_idx_t3, mm_wb_free_idx));
          if (tp_wb_line_t3 != ref_line[s][w]) fail("writeback line is not the victim");
          if (tp_wb_poison_t3) fail($sformatf("victim writeback of line %h poisoned", ref_line[s][w]));
          if (tp_wb_array_t3 != dirty)
            fail($sformatf("writeback array copy %0d, dirty %0d", tp_wb_array_t3, dirty));
          if (ownerv && !tp_wb_wait_t3) fail("owned victim writeback does not wait for a release");
          if (ref_dir[s][w][10:3] == 0 && tp_wb_wait_t3)
            fail("unheld victim writeback waits for a release");
          if (!ownerv && ref_dir[s][w][10:3] != 0) begin
            if (tp_wb_wait_t3) shared_dirty_wait++;
            else shared_dirty_nowait++;
          end
          wb_busy[mm_wb_free_idx] = 1'b1;
          wb_array[mm_wb_free_idx] = tp_wb_array_t3;
          wb_got_array[mm_wb_free_idx] = 1'b0;
          wb_released[mm_wb_free_idx] = !tp_wb_wait_t3;
          wb_timer[mm_wb_free_idx] = 3 + rnd(20);
          if (dirty) begin
            pend_wbread = 1'b1;
            pend_wb_set = s;
            pend_wb_way = w;
            pend_wb_idx = int'(mm_wb_free_idx);
          end
        end
      end

      // set aging. The distance is kept as a range because the rule does not fix which
      // lines set it, nor whether an invalid victim ages the set.
      maxv = 0;
      for (int v = 0; v < 16; v++)
      if (ref_valid[s][v] && rrpv_max(ref_rrpv[s][v]) > maxv) maxv = rrpv_max(ref_rrpv[s][v]);
      dlo = ref_valid[s][w] ? 3 - maxv : 0;
      dhi = ref_valid[s][w] ? 3 - rrpv_min(ref_rrpv[s][w]) : 3;
      for (int v = 0; v < 16; v++)
      if (ref_valid[s][v]) ref_rrpv[s][v] = rrpv_shift(ref_rrpv[s][v], dlo, dhi);
      last_age_cycle[s] = cycle;
      last_age_dmax[s]  = dhi;
    end else if (x.outcome == OUT_NONALLOC) begin
      if (tp_alloc_victim_t3 || tp_alloc_wb_t3 || tp_wb_alloc_t3)
        fail("non-allocating miss with a victim");
    end

    last_alloc_cycle = cycle;
    last_alloc_victim = tp_alloc_victim_t3;
    last_alloc_vline = tp_alloc_victim_line_t3;

    // entry model
    idx = int'(ms_alloc_idx);
    e_valid[idx] = 1'b1;
    e_kind[idx] = int'(tp_alloc_kind_t3);
    e_line[idx] = line;
    e_set[idx] = s;
    e_way[idx] = int'(tp_alloc_way_t3);
    e_src[idx] = src;
    e_opc[idx] = reqs[i].opc;
    e_gnt[idx] = tp_alloc_gnt_t3;
    e_gstate[idx] = tp_alloc_gnt_state_t3;
    e_gdata[idx] = tp_alloc_gnt_data_t3;
    e_credit[idx] = tp_alloc_credit_t3;
    e_dir[idx] = tp_alloc_dir_t3;
    e_targets[idx] = tp_alloc_snp_targets_t3;
    e_snp_opc[idx] = tp_alloc_snp_opcode_t3;
    e_victim[idx] = tp_alloc_victim_t3;
    e_vline[idx] = tp_alloc_victim_line_t3;
    e_vdir[idx] = tp_alloc_victim_dir_t3;
    e_wb[idx] = tp_alloc_wb_t3;
    e_wb_idx[idx] = int'(tp_alloc_wb_idx_t3);
    e_merges[idx] = 0;
    e_phase[idx] = PH_WAIT;
    e_timer[idx] = fill_min + rnd(fill_max - fill_min + 1);
    e_alloc_cycle[idx] = cycle;
    e_granted[idx] = 1'b0;
    e_gntn_sent[idx] = 1'b0;
    e_hold[idx] = tp_alloc_hold_t3;
    e_released[idx] = 1'b0;
    entries_used++;
    allocs++;
  endtask

  // entry resolves its snoops and memory read
  task automatic entry_resolve(int i);
    bit [1:0] r;
    bit data;
    logic [7:0] kept;
    logic [14:0] d;
    int rb;
    data = 1'b0;
    kept = '0;
    for (int c = 0; c < 8; c++)
      if (e_targets[i][c]) begin
        r = l1_snoop(c, e_line[i], e_snp_opc[i]);
        data |= r[1];
        kept[c] = r[0];
      end
    if (e_victim[i])
      for (int c = 0; c < 8; c++) if (e_vdir[i][3+c]) void'(l1_snoop(c, e_vline[i], 1'b0));
    if (e_wb[i]) wb_released[e_wb_idx[i]] = 1'b1;
    rb = e_src[i];
    d  = e_dir[i];
    case (e_kind[i])
      0: begin
        if (e_gnt[i]) e_newdir[i] = dir_word(1'b0, 8'(1 << rb), 1'b1, rb, 2);
        else e_newdir[i] = dir_word(1'b0, 8'h00, 1'b0, 0, 2);
        e_cmp_tag[i] = 1'b1;
        e_cmp_valid[i] = 1'b1;
      end
      3: begin
        // the maintenance entry drops the line once the snoops are answered
        e_newdir[i] = dir_word(1'b0, 8'h00, 1'b0, 0, 0);
        e_cmp_tag[i] = 1'b1;
        e_cmp_valid[i] = 1'b0;
      end
      2: begin
        e_cmp_tag[i] = 1'b0;
        case (e_opc[i])
          YL2_OPC_READ_SHARED: e_newdir[i] = dir_word(d[2] | data, 8'(1 << rb) | kept, 1'b0, 0, 0);
          YL2_OPC_READ_UNCACHED: e_newdir[i] = dir_word(d[2] | data, kept, 1'b0, 0, 0);
          YL2_OPC_READ_UNIQUE, YL2_OPC_UPGRADE:
          e_newdir[i] = dir_word(d[2] | data, 8'(1 << rb), 1'b1, rb, 0);
          default: e_newdir[i] = dir_word(d[2] | data, 8'h00, 1'b0, 0, 0);
        endcase
      end
      default: ;
    endcase
    e_phase[i] = e_gnt[i] ? PH_GRANT : (e_kind[i] == 1 ? PH_RETIRE : PH_CMP);
  endtask

  function automatic [52:0] gnt_hdr(int i);
    return {4'(e_src[i]), 1'b0, e_gstate[i], e_opc[i], e_line[i]};
  endfunction

  // completion reached the array
  task automatic completion_done(int i);
    int s, w;
    s = e_set[i];
    w = e_way[i];
    if (e_cmp_tag[i]) begin
      ref_valid[s][w] = e_cmp_valid[i];
      ref_line[s][w]  = e_line[i];
      flush_pending[s][w] = 1'b0;
    end
    ref_dir[s][w]  = {e_newdir[i][14:2], 2'b00};
    ref_rrpv[s][w] = 4'(1 << e_newdir[i][1:0]);
    if (cycle - last_age_cycle[s] <= 1) cov_hazard++;
    if (cycle - last_age_cycle[s] <= 3)
      ref_rrpv[s][w] = ref_rrpv[s][w] | rrpv_shift(ref_rrpv[s][w], 0, last_age_dmax[s]);
  endtask

  // entry, memory and destination models, one step per cycle
  int cmp_busy_idx;
  int sync_wait[ENTRIES];

  task automatic step_models();
    int pick;

    // entry retire pulse ends
    if (ms_retire_valid) begin
      int i;
      i = int'(ms_retire_idx);
      rr_cycle[i] = cycle;
      rr_line[i] = e_line[i];
      rr_vline[i] = e_vline[i];
      rr_victim[i] = e_victim[i];
      rr_set[i] = e_set[i];
      rr_way[i] = e_way[i];
      rr_reserve[i] = reserves_way(i);
      e_valid[i] = 1'b0;
      entries_used--;
      retires++;
    end
    ms_retire_valid <= 1'b0;
    if (ms_held_valid) begin
      int i;
      i = int'(ms_held_idx);
      e_phase[i] = PH_HELD;
      holds_seen++;
      if (owner_watch && e_line[i] == owner_line) owner_held_cycle = cycle;
      // The completion write reached the array at the previous edge, so the error is injected
      // now, before the replay woken by the pulse reads the row.
      if (lost_armed && e_line[i] == lost_line) begin
        logic [16*STATE_CODE_W-1:0] srow;
        int w2;
        w2 = find_way(lost_other);
        if (w2 < 0) begin
          fail($sformatf("line %h absent at the held pulse of line %h", lost_other, lost_line));
        end else begin
          srow = u_dir.u_state_ram.mem[e_set[i]];
          srow[w2*STATE_CODE_W+1] = ~srow[w2*STATE_CODE_W+1];
          srow[w2*STATE_CODE_W+2] = ~srow[w2*STATE_CODE_W+2];
          u_dir.u_state_ram.mem[e_set[i]] = srow;
          err_injected = 1'b1;
          lost_live = 1'b1;
          lost_set = e_set[i];
          lost_way = w2;
          lost_entry = i;
          lost_cycle = cycle;
        end
        lost_armed = 1'b0;
      end
      if (absent_armed && e_line[i] == absent_line) begin
        logic [16*TAG_CODE_W-1:0] row;
        row = u_dir.u_tag_ram.mem[e_set[i]];
        row[e_way[i]*TAG_CODE_W+1] = ~row[e_way[i]*TAG_CODE_W+1];
        row[e_way[i]*TAG_CODE_W+2] = ~row[e_way[i]*TAG_CODE_W+2];
        u_dir.u_tag_ram.mem[e_set[i]] = row;
        ref_valid[e_set[i]][e_way[i]] = 1'b0;
        ref_oos[e_set[i]][e_way[i]] = 1'b1;
        err_injected = 1'b1;
        absent_armed = 1'b0;
      end
    end
    ms_held_valid <= 1'b0;

    // grant credit take
    if (ms_gntd_take && !count_take) begin
      // an entry with a hold takes the credit of its requester's replay and sends nothing
      if (e_hold[take_idx]) begin
        e_credit[take_idx] = 1'b1;
      end else begin
        e_granted[take_idx] = 1'b1;
        gntd_deliver(e_src[take_idx]);
        grant_seen(e_src[take_idx], e_line[take_idx], e_opc[take_idx], e_gstate[take_idx], "entry");
        e_phase[take_idx] = (e_kind[take_idx] == 1) ? PH_RETIRE : PH_CMP;
      end
      take_valid = 1'b0;
    end

    // dataless grant
    if (ms_gntn_valid && tp_gntn_ready) begin
      for (int k = 0; k < ENTRIES; k++)
      if (e_valid[k] && e_gntn_sent[k]) begin
        e_phase[k] = PH_CMP;
        e_granted[k] = 1'b1;
        e_gntn_sent[k] = 1'b0;
      end
      ms_gntn_valid <= 1'b0;
    end

    // completion handshake and done
    if (ms_cmp_valid && tp_cmp_ready) begin
      e_phase[cmp_busy_idx] = PH_DONE;
      ms_cmp_valid <= 1'b0;
      cmp_busy_idx = -1;
    end
    if (tp_cmp_done_valid) begin
      int i;
      i = int'(tp_cmp_done_idx);
      if (i >= ENTRIES || !e_valid[i] || e_phase[i] != PH_DONE)
        fail($sformatf("completion done for entry %0d not waiting for it", i));
      else begin
        completion_done(i);
        e_phase[i] = PH_RETIRE;
      end
    end

    // timers and grants
    for (int i = 0; i < ENTRIES; i++) begin
      if (!e_valid[i]) continue;
      if (e_phase[i] == PH_WAIT) begin
        if (e_timer[i] > 0) e_timer[i]--;
        else entry_resolve(i);
      end
    end
    for (int i = 0; i < ENTRIES; i++) begin
      if (!(e_valid[i] && e_phase[i] == PH_GRANT)) continue;
      if (e_gdata[i] && e_credit[i]) begin
        e_granted[i] = 1'b1;
        gntd_deliver(e_src[i]);
        grant_seen(e_src[i], e_line[i], e_opc[i], e_gstate[i], "entry");
        e_phase[i] = (e_kind[i] == 1) ? PH_RETIRE : PH_CMP;
      end
    end
    if (!take_valid) begin
      pick = rnd(32);
      for (int k = 0; k < 32; k++) begin
        int i;
        i = (pick + k) % 32;
        if (e_valid[i] && e_gdata[i] && !e_credit[i] &&
            (e_phase[i] == PH_GRANT || (e_phase[i] == PH_RETIRE && e_hold[i] && !e_released[i]))) begin
          take_valid = 1'b1;
          take_idx   = i;
          break;
        end
      end
    end
    if (!ms_gntn_valid || tp_gntn_ready) begin
      for (int i = 0; i < ENTRIES; i++)
      if (e_valid[i] && e_phase[i] == PH_GRANT && !e_gdata[i] && !e_gntn_sent[i]) begin
        if (!e_credit[i]) fail($sformatf("entry %0d has a dataless grant and no credit", i));
        e_gntn_sent[i] = 1'b1;
        ms_gntn_valid <= 1'b1;
        ms_gntn_hdr   <= gnt_hdr(i);
        break;
      end
    end

    // completion requests
    if (cmp_busy_idx < 0 && !(ms_cmp_valid && !tp_cmp_ready)) begin
      pick = rnd(ENTRIES);
      for (int k = 0; k < ENTRIES; k++) begin
        int i;
        i = (pick + k) % ENTRIES;
        if (!(e_valid[i] && e_phase[i] == PH_CMP)) continue;
        if (cmp_sync && sync_wait[i] < 40 && tp_cam_set_t2 != SW'(e_set[i])) begin
          sync_wait[i]++;
          continue;
        end
        sync_wait[i] = 0;
        cmp_busy_idx = i;
        ms_cmp_valid <= 1'b1;
        ms_cmp_idx <= 6'(i);
        ms_cmp_set <= SW'(e_set[i]);
        ms_cmp_way <= 4'(e_way[i]);
        ms_cmp_tag_we <= e_cmp_tag[i];
        ms_cmp_tag_valid <= e_cmp_valid[i];
        ms_cmp_line <= e_line[i];
        ms_cmp_dir <= e_newdir[i];
        break;
      end
    end

    // an entry with a hold becomes held where it would retire, one per cycle
    pick = rnd(ENTRIES);
    for (int k = 0; k < ENTRIES; k++) begin
      int i;
      i = (pick + k) % ENTRIES;
      if (e_valid[i] && e_phase[i] == PH_RETIRE && e_hold[i] && !e_released[i] &&
          (!e_gdata[i] || e_credit[i]) && !(take_valid && take_idx == i)) begin
        e_phase[i] = PH_HOLDING;
        ms_held_valid <= 1'b1;
        ms_held_idx   <= 6'(i);
        break;
      end
    end

    // retire, one per cycle
    pick = rnd(ENTRIES);
    for (int k = 0; k < ENTRIES; k++) begin
      int i;
      i = (pick + k) % ENTRIES;
      if (e_valid[i] && e_phase[i] == PH_RETIRE && (!e_hold[i] || e_released[i])) begin
        if (e_gnt[i] && !e_granted[i]) fail($sformatf("entry %0d retiring before its grant", i));
        e_phase[i] = PH_RETIRING;
        ms_retire_valid <= 1'b1;
        ms_retire_idx   <= 6'(i);
        ms_retire_set   <= SW'(e_set[i]);
        break;
      end
    end

    // writeback entries
    mm_wb_freed <= wb_kick || wb_wake_all;
    mm_wb_freed_idx <= 4'd15;
    wb_kick = 1'b0;
    for (int k = 0; k < 16; k++) begin
      if (!wb_busy[k] || !wb_released[k]) continue;
      if (wb_timer[k] > 0) begin
        wb_timer[k]--;
        continue;
      end
      if (wb_array[k] && !wb_got_array[k]) continue;
      wb_busy[k] = 1'b0;
      mm_wb_freed <= 1'b1;
      mm_wb_freed_idx <= 4'(k);
      break;
    end

    // destination buffers drain
    for (int d = 0; d < 9; d++) begin
      xb_gntd_credit[d] <= 1'b0;
      xb_gntn_credit[d] <= 1'b0;
      if (!dest_stall[d] && gd_occ[d] > 0 && chance(credit_free_percent)) begin
        gd_occ[d]--;
        xb_gntd_credit[d] <= 1'b1;
      end
      if (!dest_stall[d] && gn_occ[d] > 0 && chance(credit_free_percent)) begin
        gn_occ[d]--;
        xb_gntn_credit[d] <= 1'b1;
      end
    end
  endtask

  // dataless lane
  task automatic observe_gntn(bit t4_dataless);
    int d;
    if (ms_gntn_valid && tp_gntn_ready) ms_gntn_expect.push_back(ms_gntn_hdr);
    if (!bk_gntn_valid) return;
    d = int'(bk_gntn_hdr[52:49]);
    gn_occ[d]++;
    if (gn_occ[d] > YL2_GNTN_SLOTS)
      fail($sformatf("grant-without-data buffer of destination %0d overflows", d));
    if (t4_dataless) return;
    if (ms_gntn_expect.size() == 0 || ms_gntn_expect[0] != bk_gntn_hdr) begin
      fail($sformatf("dataless grant %h neither from T4 nor from an entry", bk_gntn_hdr));
      return;
    end
    void'(ms_gntn_expect.pop_front());
    grant_seen(d, bk_gntn_hdr[41:0], bk_gntn_hdr[45:42], bk_gntn_hdr[47:46], "entry");
  endtask

  // lanes
  task automatic drive_lanes();
    xb_req_valid   <= 1'b0;
    xb_evict_valid <= 1'b0;
    if (!dir_init_done) return;

    if (req_beat_src < 0) begin
      for (int k = 0; k < 9; k++) begin
        int s;
        s = (rr_req + k) % 9;
        if (lane_q[s].size() > 0 && req_credits[s] > 0) begin
          req_beat_src = s;
          req_beat = 0;
          req_credits[s]--;
          rr_req = s + 1;
          break;
        end
      end
    end
    if (req_beat_src >= 0) begin
      req_t r;
      int   bi;
      r  = lane_q[req_beat_src][0];
      bi = beat_index(r, req_beat);
      xb_req_valid <= 1'b1;
      xb_req_hdr <= req_hdr(r);
      xb_req_data <= r.data[bi*256+:256];
      xb_req_mask <= r.mask[bi*32+:32];
      xb_req_poison <= r.poison[bi];
      xb_req_last <= (req_beat == beats_of(r) - 1);
      req_beat++;
      if (req_beat == beats_of(r)) note_arrival(r.line);
      if (req_beat == beats_of(r)) begin
        void'(lane_q[req_beat_src].pop_front());
        req_beat_src = -1;
      end
    end

    if (evict_beat_src < 0) begin
      for (int k = 0; k < 8; k++) begin
        int s;
        s = (rr_evict + k) % 8;
        if (evict_q[s].size() > 0 && evict_credits[s] > 0) begin
          evict_beat_src = s;
          evict_beat = 0;
          evict_credits[s]--;
          rr_evict = s + 1;
          break;
        end
      end
    end
    if (evict_beat_src >= 0) begin
      req_t r;
      r = evict_q[evict_beat_src][0];
      xb_evict_valid <= 1'b1;
      xb_evict_hdr <= req_hdr(r);
      xb_evict_data <= r.data[evict_beat*256+:256];
      xb_evict_poison <= r.poison[evict_beat];
      xb_evict_last <= (evict_beat == beats_of(r) - 1);
      evict_beat++;
      if (evict_beat == beats_of(r)) note_arrival(r.line);
      if (evict_beat == beats_of(r)) begin
        void'(evict_q[evict_beat_src].pop_front());
        evict_beat_src = -1;
      end
    end
  endtask

  // injected errors
  bit err_injected;
  int err_events;
  logic [3:0] err_last_kind;
  logic [3:0] err_last_way;
  logic [47:0] err_last_addr;

  // lost state word put into another way of a held line's set at its held pulse
  bit lost_case;
  bit lost_armed;
  bit lost_live;
  logic [41:0] lost_line;
  logic [41:0] lost_other;
  int lost_set;
  int lost_way;
  int lost_entry;
  int lost_cycle;
  int lost_lookups;
  int lost_taken;
  int lost_writes;
  int state_uncorr_events;

  // first request lookup chosen at T0 after the held pulse of the watched line
  bit owner_watch;
  logic [41:0] owner_line;
  int owner_src;
  int owner_held_cycle;
  int owner_pick_cycle;
  int owner_rivals;
  int owner_rivals_min;
  int owner_first_seen;

  task automatic watch_owner_pick();
    logic [61:0] hdr;
    if (!owner_watch || owner_held_cycle < 0 || owner_pick_cycle >= 0 || !u_tagpipe.inq_valid_t0)
      return;
    hdr = u_tagpipe.inq_hdr_t0;
    owner_pick_cycle = cycle;
    owner_rivals = $countones(u_tagpipe.u_inq.ready_eligible) - 1;
    if (int'(hdr[61:58]) != owner_src || hdr[47:6] != owner_line)
      fail($sformatf("first lookup chosen after the held pulse of line %h is src %0d line %h, not its requester src %0d",
                     owner_line, hdr[61:58], hdr[47:6], owner_src));
  endtask

  // main clocked model
  always @(posedge clk) begin
    if (rst_n) begin
      bit t4_dataless;
      cycle++;
      for (int k = 7; k > 0; k--) begin
        block_hist[k] = block_hist[k-1];
        hold_hist[k]  = hold_hist[k-1];
      end
      block_hist[0] = sn_block_src;
      if (sn_block_src != 0) cov_blocked++;
      merge_ok_prev = merge_ok_now;
      for (int i = 0; i < ENTRIES; i++)
      merge_ok_now[i] = e_valid[i] && e_kind[i] == 0 && e_phase[i] == PH_WAIT && e_merges[i] < 4;
      hold_hist[0] = dt_hold;

      for (int s = 0; s < 9; s++) if (bk_req_credit[s]) req_credits[s]++;
      for (int c = 0; c < 8; c++) if (bk_evict_credit[c]) evict_credits[c]++;
      for (int s = 0; s < 9; s++)
      if (req_credits[s] > YL2_REQ_SLOTS)
        fail($sformatf("source %0d has %0d request credits", s, req_credits[s]));
      for (int c = 0; c < 8; c++)
      if (evict_credits[c] > YL2_EVICT_SLOTS)
        fail($sformatf("core %0d has %0d eviction credits", c, evict_credits[c]));
      if (tp_dir_ren_t0 && hold_hist[0] && hold_hist[1]) fail("lookup issued at T0 under dt_hold");
      if (tp_err_valid) begin
        err_events++;
        err_last_kind = tp_err_kind;
        err_last_way  = tp_err_way;
        err_last_addr = tp_err_addr;
        if (!err_injected)
          fail($sformatf("error event kind %0d without an injected error", tp_err_kind));
      end
      if (tp_event[YL2_EVT_STATE_UNCORR]) begin
        state_uncorr_events++;
        if (!err_injected) fail("uncorrectable state row counted without an injected error");
      end

      // lookups that read the lost word while no entry reserves its way, each counted once
      if (lost_live && cycle > lost_cycle && u_tagpipe.t3_valid && set_of(line_t3) == lost_set)
        lost_lookups++;

      t4_dataless = tp_gnt_issue_valid_t4 && !(tp_dreq_valid_t4 && (tp_dreq_op_t4 == 2'd0 || tp_dreq_op_t4 == 2'd3));
      observe_t4();
      if (flush_on && tp_dir_wen && !tp_cmp_done_valid) flush_drop_check();
      if (flush_done) begin
        if (!flush_on || flush_done_seen) fail("flush done without a flush");
        if (flush_quiet)
          for (int k = 0; k < 16; k++)
            if (wb_busy[k]) fail($sformatf("flush done while writeback entry %0d is still busy", k));
        flush_done_seen  = 1'b1;
        flush_done_cycle = cycle;
      end
      if (ms_cam_hit_t2 && ms_cam_victim_t2 && ms_cam_mergeable_t2) cov_victim_mergeable++;
      if (int'(u_tagpipe.u_svc.scrub_due) > scrub_due_max) scrub_due_max = int'(u_tagpipe.u_svc.scrub_due);
      // cycles the walk stays on a set, for the report
      if (!u_tagpipe.flush_walking || int'(u_tagpipe.flush_walk_set) != flush_set_seen) begin
        if (cycle - flush_set_since > flush_set_longest && flush_set_seen >= 0) begin
          flush_set_longest = cycle - flush_set_since;
          flush_set_longest_at = flush_set_seen;
        end
        flush_set_since = cycle;
        flush_set_seen = u_tagpipe.flush_walking ? int'(u_tagpipe.flush_walk_set) : -1;
      end
      if (u_tagpipe.t3_valid && !u_tagpipe.t3_service && u_tagpipe.done_action_t3 == 2'd1) begin
        if (u_tagpipe.flush_lock_t3) cov_lock_parked++;
        if (u_tagpipe.flush_wb_claim && u_tagpipe.done_wait_t3 == 2'd3) cov_claim_parked++;
        if (u_tagpipe.t3_cam_victim && u_tagpipe.t3_cam_mergeable) cov_victim_parked++;
      end

      // a walk park turned into a replay keeps its claim until the walk looks again
      if (u_tagpipe.t3_valid && !u_tagpipe.t3_service && u_tagpipe.tp_wb_alloc_t3 && claim_repeated &&
          !(u_tagpipe.tp_alloc_valid_t3 && u_tagpipe.tp_alloc_kind_t3 == 2'd3))
        fail("a request took the writeback entry of a walk lookup repeated under its claim");
      if (u_tagpipe.t3_valid && u_tagpipe.t3_service && u_tagpipe.t3_svc_kind == 2'd2) begin
        claim_repeated = u_tagpipe.flush_wb_claim && u_tagpipe.svc_applied_t3 &&
            u_tagpipe.svc_action_t3 == 2'd1 && u_tagpipe.svc_wait_t3 == 2'd3 &&
            u_tagpipe.done_action_t3 == 2'd2;
        if (claim_repeated) cov_claim_kept++;
      end
      observe_gntn(t4_dataless);
      observe_t3();
      watch_owner_pick();
      step_models();
      drive_lanes();
      line_t3 = tp_cam_line_t2;

      if (generate_on && chance(gen_percent) && open_reqs < 200) random_request();
      dt_hold <= chance(hold_percent);
      if (chance(3)) sn_block_src <= chance(block_percent) ? 8'(1 << rnd(8)) : 8'h00;

      for (int i = 0; i < MAX_OUT; i++)
      if (reqs[i].valid && cycle - reqs[i].sent > 6000 && dest_stall == 0) begin
        fail($sformatf(
             "request src %0d opc %0d line %h sent at %0d never granted",
             reqs[i].src,
             reqs[i].opc,
             reqs[i].line,
             reqs[i].sent
             ));
        reqs[i].valid = 1'b0;
        open_reqs--;
      end
    end

    e_valid_q <= e_valid;
    e_kind_q <= e_kind;
    e_line_q <= e_line;
    e_set_q <= e_set;
    e_way_q <= e_way;
    e_src_q <= e_src;
    e_victim_q <= e_victim;
    e_vline_q <= e_vline;
    e_merges_q <= e_merges;
    e_phase_q <= e_phase;
    max_entries_q <= max_entries;
    take_valid_q <= take_valid;
    take_idx_q <= take_idx;
    wb_busy_q <= wb_busy;
    wb_capacity_q <= wb_capacity;
  end

  // back door compare of the arrays with the reference
  task automatic compare_arrays();
    logic [16*TAG_CODE_W-1:0] tag_row;
    logic [16*STATE_CODE_W-1:0] state_row;
    logic [TAG_CODE_W-1:0] tcode;
    logic [STATE_CODE_W-1:0] scode;
    int bad;
    bad = 0;
    for (int s = 0; s < SETS; s++) begin
      tag_row   = u_dir.u_tag_ram.mem[s];
      state_row = u_dir.u_state_ram.mem[s];
      for (int w = 0; w < 16; w++) begin
        if (ref_oos[s][w]) continue;
        tcode = tag_row[w*TAG_CODE_W+:TAG_CODE_W];
        scode = state_row[w*STATE_CODE_W+:STATE_CODE_W];
        if (tcode[TAG_W] != ref_valid[s][w]) begin
          bad++;
          if (bad < 6)
            fail(
                $sformatf(
                "array set %0d way %0d valid %0d, expected %0d", s, w, tcode[TAG_W], ref_valid[s][w]
                ));
          continue;
        end
        if (!ref_valid[s][w]) continue;
        cov_compared++;
        if (tcode[TAG_W-1:0] != ref_line[s][w][41:SW+2]) begin
          bad++;
          if (bad < 6)
            fail($sformatf(
                 "array set %0d way %0d tag %h, expected line %h",
                 s,
                 w,
                 tcode[TAG_W-1:0],
                 ref_line[s][w]
                 ));
        end
        if (!dir_same(scode[14:0], ref_dir[s][w]) || !ref_rrpv[s][w][scode[1:0]]) begin
          bad++;
          if (bad < 6)
            fail($sformatf(
                 "array set %0d way %0d line %h state %h, expected %h rrpv in %b",
                 s,
                 w,
                 ref_line[s][w],
                 scode[14:0],
                 ref_dir[s][w],
                 ref_rrpv[s][w]
                 ));
        end
      end
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(int limit);
    int start;
    start = cycle;
    while ((open_reqs > 0 || entries_used > 0 || ms_gntn_expect.size() > 0) && cycle - start < limit)
      wait_cycles(1);
    if (open_reqs > 0 || entries_used > 0) begin
      fail($sformatf("drain timed out: %0d requests open, %0d entries busy", open_reqs, entries_used
           ));
      for (int i = 0; i < MAX_OUT; i++)
      if (reqs[i].valid) begin
        $display("  open: src %0d opc %0d line %h sent %0d", reqs[i].src, reqs[i].opc,
                 reqs[i].line, reqs[i].sent);
        break;
      end
    end
    start = cycle;
    while ((gd_occ.sum() > 0 || gn_occ.sum() > 0) && cycle - start < 500) wait_cycles(1);
    wait_cycles(30);
  endtask

  // grant-with-data credits must be back to the full count of every destination
  task automatic count_credits();
    int taken;
    for (int d = 0; d < 9; d++) begin
      if (!tp_gntd_avail[d] || !tp_gntn_avail[d])
        fail($sformatf("destination %0d credits not returned", d));
    end
    dest_stall  = '1;
    generate_on = 1'b0;
    for (int d = 0; d < 9; d++) begin
      taken = 0;
      while (tp_gntd_avail[d] && taken < 10) begin
        @(negedge clk);
        count_take = 1'b1;
        count_dest = 4'(d);
        @(negedge clk);
        count_take = 1'b0;
        taken++;
      end
      if (taken != gntd_slots(d))
        fail($sformatf("destination %0d held %0d grant-with-data credits", d, taken));
      gd_occ[d] = gd_occ[d] + taken;
    end
    dest_stall = '0;
    wait_cycles(200);
    for (int d = 0; d < 9; d++)
      if (!tp_gntd_avail[d]) fail($sformatf("destination %0d credits lost after the count", d));
  endtask

  task automatic finish_test();
    drain(20000);
    for (int s = 0; s < 9; s++)
      if (req_credits[s] != YL2_REQ_SLOTS)
        fail($sformatf("source %0d ends with %0d request credits", s, req_credits[s]));
    for (int c = 0; c < 8; c++)
      if (evict_credits[c] != YL2_EVICT_SLOTS)
        fail($sformatf("core %0d ends with %0d eviction credits", c, evict_credits[c]));
    compare_arrays();
    count_credits();
    $display(
        "%s seed %0d: %0d requests, %0d granted, %0d allocations, %0d merges, %0d T4 grants, %0d cycles",
        test, seed, total_sent, total_granted, allocs, merges_seen, t4_grants, cycle);
    $display(
        "  line gaps 1/2/3: %0d %0d %0d, set gaps 1/2/3: %0d %0d %0d, drains beside a miss: %0d, ways compared: %0d, blocked cycles: %0d",
        cov_line_gap[1], cov_line_gap[2], cov_line_gap[3], cov_set_gap[1], cov_set_gap[2],
        cov_set_gap[3], cov_hazard, cov_compared, cov_blocked);
    $display("  dirty victims held only in S: %0d wait for a release, %0d do not",
             shared_dirty_wait, shared_dirty_nowait);
    $display("  longest wait of an entry's dataless grant behind T4 grants: %0d cycles",
             gntn_blocked_max);
    $display("  entries held %0d, released %0d, released with the line absent %0d", holds_seen,
             releases_seen, absent_releases);
    if (holds_seen != releases_seen)
      fail($sformatf("%0d entries held and %0d released", holds_seen, releases_seen));
    if (test == "mix" && holds_seen == 0) fail("no entry was held");
    // each round fills each of its four lines into the one way at least once
    if (test == "one_way_writes" && holds_seen < 24)
      fail($sformatf("%0d entries held in six rounds of four lines", holds_seen));
    if (test == "held_first" && owner_first_seen != HELD_FIRST_TRIALS)
      fail($sformatf("requester chosen first and released in %0d of %0d trials", owner_first_seen,
                     HELD_FIRST_TRIALS));
    if (test == "hold_absent" && absent_releases == 0)
      fail("no replay found its line absent");
    if (cov_compared == 0) fail("no valid way to compare in the arrays");
    if (test == "same_line" && (cov_line_gap[1] == 0 || cov_line_gap[2] == 0 || cov_line_gap[3] == 0))
      fail("same-line arrivals 1, 2 and 3 cycles apart not all seen");
    if (test == "rrpv_hazard" && cov_hazard == 0)
      fail("no completion drained beside a miss of its set");
    if (total_sent == 0 || total_granted != total_sent) fail("not every request was granted");
    if (errors == 0) $display("PASS %s seed=%0d", test, seed);
    else $display("FAIL %s seed=%0d errors=%0d", test, seed, errors);
    $finish;
  endtask

  // directed pieces
  task automatic warm_line(logic [41:0] line);
    send_request(0, YL2_OPC_READ_SHARED, line);
    while (find_req(0, line) >= 0) wait_cycles(1);
    send_request(0, YL2_OPC_EVICT_CLEAN, line);
    while (find_req(0, line) >= 0) wait_cycles(1);
  endtask

  int walk_cycles;

  task automatic run_same_line();
    logic [41:0] a, b;
    int srcs[3];
    for (int trial = 0; trial < 120; trial++) begin
      int gap;
      int n;
      gap = 1 + trial % 3;
      n   = 2 + rnd(2);
      a   = line_of(3, 200 + rnd(6));
      b   = chance(50) ? a : line_of(3, 200 + rnd(24));
      for (int k = 0; k < n; k++) begin
        logic [41:0] l;
        int src;
        logic [3:0] opc;
        int st;
        l   = (k == 0) ? a : b;
        src = (trial * 3 + k) % 9;
        if (source_busy(src, l)) continue;
        if (src < 8 && l1_evicting[src].exists(int'(l[31:0])) && l1_evicting[src][int'(l[31:0])])
          continue;
        st = (src < 8) ? l1_get(src, l) : L1_I;
        case (st)
          L1_I:
          opc = (src == 8) ?
              YL2_OPC_WRITE_UNCACHED : (chance(50) ? YL2_OPC_READ_SHARED : YL2_OPC_READ_UNIQUE);
          L1_S: opc = YL2_OPC_UPGRADE;
          L1_E: opc = YL2_OPC_EVICT_CLEAN;
          default: opc = YL2_OPC_EVICT_DIRTY;
        endcase
        send_request(src, opc, l);
        wait_cycles(gap);
      end
      wait_cycles(rnd(30));
    end
  endtask

  task automatic run_credit_block();
    logic [41:0] lines[12];
    int allocs_start;
    int count_start;
    for (int k = 0; k < 12; k++) begin
      lines[k] = line_of(5 + k % 3, 300 + k);
      warm_line(lines[k]);
    end
    drain(5000);
    allocs_start  = allocs;
    count_start   = gd_count[3];
    dest_stall[3] = 1'b1;
    for (int k = 0; k < 8; k++) send_request(3, YL2_OPC_READ_SHARED, lines[k]);
    for (int k = 0; k < 16; k++) begin
      int src;
      src = (k % 2 == 0) ? 1 : 8;
      while (source_busy(src, lines[8+k%4])) wait_cycles(1);
      send_request(src, YL2_OPC_READ_UNCACHED, lines[8+k%4]);
      wait_cycles(3);
    end
    wait_cycles(400);
    if (gd_count[3] - count_start != YL2_GNTD_SLOTS)
      fail($sformatf(
           "%0d grants reached destination 3 without a credit return (expected %0d)",
           gd_count[3] - count_start, YL2_GNTD_SLOTS
           ));
    for (int k = 8; k < 12; k++)
      if (find_req(1, lines[k]) >= 0 || find_req(8, lines[k]) >= 0)
        fail("uncached reads of other destinations stalled behind a blocked one");
    if (allocs != allocs_start) fail("miss entry allocated in a bank serving hits only");
    dest_stall[3] = 1'b0;
    drain(5000);
    if (gd_count[3] - count_start != 8)
      fail($sformatf("%0d of 8 hits granted after the credit return", gd_count[3] - count_start));
  endtask

  // WriteUncached and Atomic misses of four sources to four lines of a set whose class may use
  // one way. Each fill is held for its requester, so every request is performed.
  task automatic run_one_way_writes();
    cfg_class_of_src = '0;
    cfg_way_mask = 64'h0000_0000_0000_0001;
    for (int round = 0; round < 6; round++) begin
      logic [41:0] lines[4];
      int start;
      for (int k = 0; k < 4; k++) lines[k] = line_of(14 + round % 2, 800 + round * 8 + k);
      start = total_granted;
      for (int src = 0; src < 4; src++)
        for (int k = 0; k < 4; k++) begin
          int s;
          s = (round == 5 && src == 3) ? 8 : src;
          send_request(s, (round + src + k) % 2 == 0 ? YL2_OPC_WRITE_UNCACHED : YL2_OPC_ATOMIC,
                       lines[(src + k) % 4]);
        end
      drain(6000);
      if (total_granted - start != 16)
        fail($sformatf("round %0d: %0d of 16 writes and atomics granted", round,
                       total_granted - start));
    end
    cfg_way_mask = '0;
  endtask

  // A held WriteUncached or Atomic whose way is taken out of use by an uncorrectable tag error
  // before its replay. The replay finds the line absent, releases the entry and misses again
  // once the entry has retired.
  task automatic run_hold_absent();
    for (int trial = 0; trial < 12; trial++) begin
      int src;
      logic [41:0] line;
      logic [3:0] opc;
      int absent_start;
      src = (trial * 5) % 9;
      line = line_of(10 + trial % 4, 700 + trial);
      opc = (trial % 3 == 2) ? YL2_OPC_ATOMIC : YL2_OPC_WRITE_UNCACHED;
      absent_start = absent_releases;
      absent_line = line;
      absent_armed = 1'b1;
      send_request(src, opc, line);
      drain(3000);
      if (absent_armed) fail($sformatf("request of line %h was not held", line));
      if (absent_releases != absent_start + 1)
        fail($sformatf("replay of line %h did not find it absent", line));
      absent_armed = 1'b0;
    end
  endtask

  // Misses of the eight cores to a set of dirty lines wait for a writeback entry and are woken in
  // every cycle, so older requests are ready at T0 in every cycle. A younger WriteUncached or
  // Atomic miss of another set is held meanwhile. Its requester's replay must be the first lookup
  // chosen after the held pulse and release the entry at its T3.
  localparam HELD_FIRST_TRIALS = 4;

  // A held WriteUncached's replay meets a lost state word in another way of its set while no
  // writeback entry is free. It waits for one with its entry held, the maintenance entry then
  // takes the lost line and the replay performs the write.
  task automatic run_held_lost_state();
    logic [16*TAG_CODE_W-1:0] tag_row;
    int w;
    lost_case = 1'b1;
    lost_other = line_of(12, 1300);
    lost_line = line_of(12, 1301);
    warm_line(lost_other);
    drain(3000);
    wb_capacity = 0;
    err_events = 0;
    lost_armed = 1'b1;
    send_request(8, YL2_OPC_WRITE_UNCACHED, lost_line);
    wait_cycles(300);

    // parked for a writeback entry
    if (lost_armed) fail($sformatf("request of line %h was not held", lost_line));
    else if (!lost_live) fail("lost state word acted on while no writeback entry was free");
    else if (!e_valid[lost_entry] || e_line[lost_entry] != lost_line || e_phase[lost_entry] != PH_HELD)
      fail($sformatf("entry %0d of line %h not held while its replay waits for a writeback entry",
                     lost_entry, lost_line));
    @(negedge clk);
    wb_capacity = 16;
    wb_kick = 1'b1;
    drain(3000);

    // lost line dropped and its way out of use
    if (lost_taken != 1)
      fail($sformatf("maintenance entry taken %0d times for the lost word of line %h", lost_taken,
                     lost_other));
    if (find_way(lost_other) >= 0) fail($sformatf("lost line %h still present", lost_other));
    tag_row = u_dir.u_tag_ram.mem[lost_set];
    if (tag_row[lost_way*TAG_CODE_W+TAG_W] || u_dir.u_oos_ram.mem[lost_set][lost_way] != 1'b1)
      fail($sformatf("way %0d of the lost line valid %0d in service %0d", lost_way,
                     tag_row[lost_way*TAG_CODE_W+TAG_W], !u_dir.u_oos_ram.mem[lost_set][lost_way]));

    // one fatal error with the lost line's address and way
    if (err_events != 1 || err_last_kind != 4'd3 || err_last_addr != {lost_other, 6'd0} ||
        int'(err_last_way) != lost_way)
      fail($sformatf("%0d error events, last kind %0d line %h way %0d, for the lost word of line %h way %0d",
                     err_events, err_last_kind, err_last_addr[47:6], err_last_way, lost_other,
                     lost_way));
    if (lost_lookups == 0 || state_uncorr_events != lost_lookups)
      fail($sformatf("%0d uncorrectable state rows counted in %0d lookups of the lost word",
                     state_uncorr_events, lost_lookups));

    // write performed by the requester's replay
    w = find_way(lost_line);
    if (!e_released[lost_entry])
      fail($sformatf("entry %0d of line %h never released", lost_entry, lost_line));
    if (find_req(8, lost_line) >= 0 || lost_writes != 1)
      fail($sformatf("WriteUncached of line %h granted %0d, written %0d times", lost_line,
                     find_req(8, lost_line) < 0, lost_writes));
    if (w < 0 || !dir_same(ref_dir[lost_set][w], dir_word(1'b1, 8'h00, 1'b0, 0, 0)))
      fail($sformatf("line %h in way %0d not left dirty with no L1 holder", lost_line, w));
    $display("  lost word met in %0d lookups, %0d error events, kind %0d", lost_lookups,
             err_events, err_last_kind);
    lost_case = 1'b0;
  endtask

  task automatic run_held_first();
    for (int k = 0; k < 16; k++) send_request(8, YL2_OPC_WRITE_UNCACHED, line_of(9, 400 + k));
    drain(8000);
    owner_rivals_min = 52;
    for (int trial = 0; trial < HELD_FIRST_TRIALS; trial++) begin
      int allocs_mark;
      int start;
      int idx;
      logic [3:0] opc;

      // older requests parked for a writeback entry
      wb_capacity = 0;
      allocs_mark = allocs;
      for (int core = 0; core < 8; core++)
        send_request(core, YL2_OPC_READ_SHARED, line_of(9, 600 + trial * 8 + core));
      wait_cycles(100);
      if (allocs != allocs_mark)
        fail("miss with a dirty victim allocated while no writeback entry was free");

      // younger miss held for its requester
      owner_src = (trial % 2 == 0) ? 8 : trial;
      owner_line = line_of(20 + trial, 900 + trial);
      opc = (trial < 2) ? YL2_OPC_WRITE_UNCACHED : YL2_OPC_ATOMIC;
      fill_min = 60;
      fill_max = 60;
      owner_held_cycle = -1;
      owner_pick_cycle = -1;
      owner_watch = 1'b1;
      send_request(owner_src, opc, owner_line);
      idx = -1;
      start = cycle;
      while (idx < 0 && cycle - start < 300) begin
        wait_cycles(1);
        for (int i = 0; i < 32; i++) if (e_valid[i] && e_hold[i] && e_line[i] == owner_line) idx = i;
      end

      if (idx < 0) begin
        fail($sformatf("miss of line %h not allocated with a hold", owner_line));
      end else begin
        wb_wake_all = 1'b1;
        start = cycle;
        while (!e_released[idx] && cycle - start < 600) wait_cycles(1);
        if (owner_held_cycle < 0)
          fail($sformatf("entry %0d of line %h never held", idx, owner_line));
        else if (!e_released[idx])
          fail($sformatf("entry %0d of line %h held at cycle %0d not released in 600 cycles",
                         idx, owner_line, owner_held_cycle));
        else if (owner_pick_cycle < 0 || e_release_cycle[idx] != owner_pick_cycle + 3)
          fail($sformatf("entry %0d released at cycle %0d, its requester chosen at cycle %0d",
                         idx, e_release_cycle[idx], owner_pick_cycle));
        else if (owner_rivals < 2)
          fail($sformatf("%0d other woken requests ready when the requester was chosen",
                         owner_rivals));
        else begin
          owner_first_seen++;
          if (owner_rivals < owner_rivals_min) owner_rivals_min = owner_rivals;
        end
      end

      // the parked requests allocate once writeback entries are back
      wb_wake_all = 1'b0;
      owner_watch = 1'b0;
      fill_min = 4;
      fill_max = 40;
      @(negedge clk);
      wb_capacity = 16;
      wb_kick = 1'b1;
      drain(5000);
    end
    $display("  requesters chosen first %0d of %0d, at least %0d other woken requests ready",
             owner_first_seen, HELD_FIRST_TRIALS, owner_rivals_min);
  endtask

  // a correctable tag error is corrected in the row, an uncorrectable one takes the way out of use
  task automatic run_tag_error();
    logic [41:0] a;
    logic [41:0] b;
    logic [16*TAG_CODE_W-1:0] row;
    logic [TAG_CODE_W-1:0] good;
    int s;
    int way;
    a = line_of(7, 600);
    b = line_of(8, 601);
    warm_line(a);
    warm_line(b);
    drain(3000);
    err_injected = 1'b1;

    s = set_of(a);
    way = find_way(a);
    row = u_dir.u_tag_ram.mem[s];
    good = row[way*TAG_CODE_W+:TAG_CODE_W];
    row[way*TAG_CODE_W+3] = ~row[way*TAG_CODE_W+3];
    u_dir.u_tag_ram.mem[s] = row;
    err_events = 0;
    send_request(1, YL2_OPC_READ_SHARED, a);
    drain(3000);
    if (err_events != 1) fail($sformatf("%0d error events for one correctable tag error", err_events));
    row = u_dir.u_tag_ram.mem[s];
    if (row[way*TAG_CODE_W+:TAG_CODE_W] != good) fail("corrected tag not written back");
    if (find_way(a) != way) fail("line moved by a correctable tag error");

    s = set_of(b);
    way = find_way(b);
    row = u_dir.u_tag_ram.mem[s];
    row[way*TAG_CODE_W+1] = ~row[way*TAG_CODE_W+1];
    row[way*TAG_CODE_W+2] = ~row[way*TAG_CODE_W+2];
    u_dir.u_tag_ram.mem[s] = row;
    ref_valid[s][way] = 1'b0;
    ref_oos[s][way] = 1'b1;
    err_events = 0;
    send_request(2, YL2_OPC_READ_SHARED, b);
    drain(3000);
    if (err_events != 1 || err_last_kind != 4'd3)
      fail($sformatf("%0d error events, last kind %0d, for one uncorrectable tag error", err_events,
                     err_last_kind));
    if (u_dir.u_oos_ram.mem[s][way] != 1'b1) fail("way not taken out of use");
    if (find_way(b) < 0 || find_way(b) == way) fail("line not refilled in another way");

    // every tag word of a set broken: one way stays in service and takes the next miss
    s = 9;
    for (int w = 0; w < 16; w++) warm_line(line_of(s, 700 + w));
    drain(3000);
    row = u_dir.u_tag_ram.mem[s];
    for (int w = 0; w < 16; w++) begin
      row[w*TAG_CODE_W+1] = ~row[w*TAG_CODE_W+1];
      row[w*TAG_CODE_W+2] = ~row[w*TAG_CODE_W+2];
      ref_valid[s][w] = 1'b0;
    end
    u_dir.u_tag_ram.mem[s] = row;
    for (int round = 0; round < 3; round++) begin
      logic [41:0] fresh;
      fresh = line_of(s, 800 + round);
      send_request(3, YL2_OPC_READ_SHARED, fresh);
      drain(3000);
      // which way stays in service is free, so the model takes it from the array once
      if (round == 0) ref_oos[s] = u_dir.u_oos_ram.mem[s];
      if ($countones(u_dir.u_oos_ram.mem[s]) != 15)
        fail($sformatf("ways %h out of use in a set with every tag word broken",
                       u_dir.u_oos_ram.mem[s]));
      else if (find_way(fresh) < 0 || ref_oos[s][find_way(fresh)])
        fail($sformatf("miss to a set with one way in service took way %0d", find_way(fresh)));
      send_request(3, YL2_OPC_EVICT_CLEAN, fresh);
      drain(3000);
    end
    err_injected = 1'b0;
  endtask

  task automatic run_wb_park();
    logic [41:0] l;
    int allocs_mark;
    for (int k = 0; k < 16; k++) send_request(8, YL2_OPC_WRITE_UNCACHED, line_of(9, 400 + k));
    drain(8000);
    for (int trial = 0; trial < 6; trial++) begin
      wb_capacity = 0;
      allocs_mark = allocs;
      l = line_of(9, 500 + trial);
      send_request(trial % 8, YL2_OPC_READ_SHARED, l);
      wait_cycles(150);
      if (allocs != allocs_mark)
        fail("miss with a dirty victim allocated while no writeback entry was free");
      if (find_req(trial % 8, l) < 0)
        fail("miss with a dirty victim granted without a writeback entry");
      @(negedge clk);
      wb_capacity = 16;
      wb_kick = 1'b1;
      wait_cycles(300);
      if (find_req(trial % 8, l) >= 0) fail("parked miss not woken by mm_wb_freed");
      drain(3000);
      send_request(8, YL2_OPC_WRITE_UNCACHED, l);
      drain(3000);
    end
  endtask

  // flush-all under full traffic, with one set taking most of the misses
  localparam FLUSH_ROUNDS = 3;

  task automatic run_flush_hot();
    int start;
    generate_on = 1'b1;
    for (int round = 0; round < FLUSH_ROUNDS; round++) begin
      wait_cycles(3000);
      @(negedge clk);
      for (int s = 0; s < SETS; s++)
        for (int w = 0; w < 16; w++) flush_pending[s][w] = ref_valid[s][w];
      flush_on = 1'b1;
      flush_done_seen = 1'b0;
      flush_start = 1'b1;
      @(negedge clk);
      flush_start = 1'b0;
      start = cycle;
      while (!flush_done_seen && cycle - start < 150000) wait_cycles(1);
      if (!flush_done_seen) fail("flush-all did not finish under traffic");
      for (int s = 0; s < SETS; s++)
        for (int w = 0; w < 16; w++)
          if (flush_pending[s][w])
            fail($sformatf("line %h of set %0d way %0d present at the flush survived it",
                           ref_line[s][w], s, w));
      $display("flush %0d under traffic: %0d cycles, longest set %0d cycles (set %0d)", round,
               flush_done_cycle - start, flush_set_longest, flush_set_longest_at);
      flush_set_longest = 0;
    end
    generate_on = 1'b0;
    $display("  %0d drops, %0d dirty, %0d through the maintenance entry", flush_drops, flush_wbs,
             flush_maint);
    $display("  requests held in the walk's set %0d, held for its writeback entry %0d",
             cov_lock_parked, cov_claim_parked);
    $display("  walk lookups repeated under the claim %0d", cov_claim_kept);
    if (cov_lock_parked == 0) fail("no request was held in the set of the flush walk");
    if (cov_claim_parked == 0) fail("no request was held for the walk's writeback entry");
    if (cov_claim_kept == 0) fail("no walk lookup was repeated under its claim");
    if (flush_drops == 0 || flush_maint == 0 || flush_wbs == 0)
      fail("flush did not drop clean, dirty and L1-held lines");
  endtask

  // Flush-all with no traffic. Writebacks held back by the memory model finish after the walk,
  // and bk_flush_done must wait for every one of them but for no entry that is free.
  task automatic run_flush_idle();
    int start;
    for (int round = 0; round < 2; round++) begin
      generate_on = 1'b1;
      wait_cycles(4000);
      generate_on = 1'b0;
      drain(20000);
      wait_cycles(200);
      @(negedge clk);
      for (int s = 0; s < SETS; s++)
        for (int w = 0; w < 16; w++) flush_pending[s][w] = ref_valid[s][w];
      flush_on = 1'b1;
      flush_quiet = 1'b1;
      flush_done_seen = 1'b0;
      flush_start = 1'b1;
      @(negedge clk);
      flush_start = 1'b0;
      start = cycle;
      while (!flush_done_seen && cycle - start < 60000) wait_cycles(1);
      if (!flush_done_seen) fail($sformatf("idle flush-all %0d did not finish", round));
      for (int s = 0; s < SETS; s++)
        for (int w = 0; w < 16; w++)
          if (flush_pending[s][w])
            fail($sformatf("line %h of set %0d way %0d present at the flush survived it",
                           ref_line[s][w], s, w));
      $display("idle flush %0d: %0d cycles", round, flush_done_cycle - start);
      flush_quiet = 1'b0;
      flush_on = 1'b0;
    end
    if (flush_wbs == 0) fail("idle flush wrote back no dirty line");

    // refill, so the closing array comparison has valid ways
    generate_on = 1'b1;
    wait_cycles(3000);
    generate_on = 1'b0;
  endtask

  // Patrol scrub at the minimum interval under full traffic. Every fourth set is full
  // and the data array holds T0 in three cycles of four, so a full set takes longer
  // than one interval and the ticks that arrive meanwhile must be carried.
  localparam SCRUB_TICKS = 40;
  localparam SCRUB_QUIET_SET = 7;

  task automatic run_scrub_rate();
    int ticks;
    int lag;
    for (int s = 0; s < SETS; s++)
      if (s % 4 == 0) for (int t = 0; t < 16; t++) warm_line(line_of(s, 900 + t * 64 + s));
      else warm_line(line_of(s, 900 + s));
    drain(5000);
    hold_percent = 75;
    generate_on = 1'b1;
    wait_cycles(1000);
    ticks = 0;
    repeat (SCRUB_TICKS) begin
      @(negedge clk);
      scrub_tick = 1'b1;
      @(negedge clk);
      scrub_tick = 1'b0;
      ticks++;
      wait_cycles(62);
      // one set in progress and 15 carried at most
      lag = ticks - 1 - (scrub_last_set < 0 ? -1 : scrub_progress);
      if (lag > scrub_lag_max) scrub_lag_max = lag;
      if (lag > 16) fail($sformatf("scrub %0d sets behind after %0d ticks", lag, ticks));
    end
    generate_on = 1'b0;
    hold_percent = 0;
    drain(20000);
    wait_cycles(2000);
    $display("scrub: %0d ticks, %0d reads, last set reached %0d, %0d sets behind, %0d carried",
             ticks, scrub_reads, scrub_progress, scrub_lag_max, scrub_due_max);
    if (scrub_due_max < 1) fail("no tick arrived while a set was being scrubbed");
    if (scrub_progress != SCRUB_TICKS - 1)
      fail($sformatf("%0d ticks scrubbed up to set %0d, expected %0d", SCRUB_TICKS,
                     scrub_progress, SCRUB_TICKS - 1));
  endtask

  // a request for the victim line of a miss entry that waits for memory must not merge into it
  task automatic run_victim_merge();
    int s;
    int mark;
    logic [41:0] victim;
    s = 10;
    for (int w = 0; w < 16; w++) warm_line(line_of(s, 1000 + w));
    drain(5000);
    fill_min = 150;
    fill_max = 200;
    for (int trial = 0; trial < 8; trial++) begin
      mark = cycle;
      send_request(trial % 4, YL2_OPC_READ_SHARED, line_of(s, 1100 + trial));
      while (last_alloc_cycle <= mark && cycle - mark < 500) wait_cycles(1);
      if (!last_alloc_victim) begin
        fail("miss into a full set took no victim");
        continue;
      end
      victim = last_alloc_vline;
      send_request(4 + trial % 4, YL2_OPC_READ_SHARED, victim);
      if (trial % 2 == 1) send_request(8, YL2_OPC_READ_UNCACHED, victim);
      wait_cycles(30);
    end
    drain(5000);
    fill_min = 4;
    fill_max = 40;
    $display("victim lines met while mergeable: %0d at T2, %0d parked", cov_victim_mergeable,
             cov_victim_parked);
    if (cov_victim_mergeable == 0 || cov_victim_parked == 0)
      fail("no request met the victim line of a mergeable entry");
  endtask

  // a line moved to another way through the back door is then hit and written in its new way
  task automatic run_backdoor_move();
    logic [16*TAG_CODE_W-1:0] tag_row;
    logic [16*STATE_CODE_W-1:0] state_row;
    logic [TAG_CODE_W-1:0] tag_word;
    logic [STATE_CODE_W-1:0] state_word;
    logic [41:0] l;
    int s;
    int from;
    int to;
    s = 11;
    for (int k = 0; k < 4; k++) warm_line(line_of(s, 1200 + k));
    drain(3000);
    for (int round = 0; round < 4; round++) begin
      l = line_of(s, 1200 + round);
      from = find_way(l);
      to = -1;
      for (int w = 15; w >= 0; w--)
        if (!ref_valid[s][w] && to < 0) to = w;
      if (from < 0 || to < 0) begin
        fail("no line or no free way to move");
        break;
      end
      tag_row = u_dir.u_tag_ram.mem[s];
      state_row = u_dir.u_state_ram.mem[s];
      tag_word = tag_row[to*TAG_CODE_W+:TAG_CODE_W];
      tag_row[to*TAG_CODE_W+:TAG_CODE_W] = tag_row[from*TAG_CODE_W+:TAG_CODE_W];
      tag_row[from*TAG_CODE_W+:TAG_CODE_W] = tag_word;
      state_word = state_row[to*STATE_CODE_W+:STATE_CODE_W];
      state_row[to*STATE_CODE_W+:STATE_CODE_W] = state_row[from*STATE_CODE_W+:STATE_CODE_W];
      state_row[from*STATE_CODE_W+:STATE_CODE_W] = state_word;
      u_dir.u_tag_ram.mem[s] = tag_row;
      u_dir.u_state_ram.mem[s] = state_row;
      ref_valid[s][to] = 1'b1;
      ref_line[s][to] = l;
      ref_dir[s][to] = ref_dir[s][from];
      ref_rrpv[s][to] = ref_rrpv[s][from];
      ref_valid[s][from] = 1'b0;
      ref_dir[s][from] = '0;
      send_request(1 + round, YL2_OPC_READ_SHARED, l);
      drain(3000);
      if (find_way(l) != to) fail($sformatf("moved line %h not found in way %0d", l, to));
      send_request(5, YL2_OPC_READ_UNIQUE, l);
      drain(3000);
      send_request(5, YL2_OPC_EVICT_CLEAN, l);
      drain(3000);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "mix";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9e3779b97f4a7c15 ^ longint'(seed) * 64'd2654435761;
    void'(rnd(1));

    max_entries = 32;
    wb_capacity = 16;
    hold_percent = 0;
    block_percent = 0;
    fill_min = 4;
    fill_max = 40;
    credit_free_percent = 40;
    cmp_sync = 1'b0;
    dest_stall = '0;
    generate_on = 1'b0;
    gen_percent = 30;
    cfg_class_of_src = '0;
    cfg_way_mask = '0;
    cmp_busy_idx = -1;
    req_beat_src = -1;
    evict_beat_src = -1;
    take_valid = 1'b0;
    take_idx = 0;
    count_take = 1'b0;
    count_dest = '0;
    wb_kick = 1'b0;
    wb_wake_all = 1'b0;
    owner_watch = 1'b0;
    for (int s = 0; s < 9; s++) req_credits[s] = YL2_REQ_SLOTS;
    for (int c = 0; c < 8; c++) evict_credits[c] = YL2_EVICT_SLOTS;
    for (int s = 0; s < SETS; s++) begin
      last_age_cycle[s] = -100;
      set_arrive[s] = -100;
    end
    for (int i = 0; i < ENTRIES; i++) rr_cycle[i] = -100;

    xb_req_valid = 0;
    xb_evict_valid = 0;
    xb_req_hdr = '0;
    xb_req_data = '0;
    xb_req_mask = '0;
    xb_req_poison = 0;
    xb_req_last = 0;
    xb_evict_hdr = '0;
    xb_evict_data = '0;
    xb_evict_poison = 0;
    xb_evict_last = 0;
    xb_gntd_credit = '0;
    xb_gntn_credit = '0;
    ms_retire_valid = 0;
    ms_retire_idx = '0;
    ms_held_valid = 0;
    ms_held_idx = '0;
    absent_armed = 1'b0;
    lost_case = 1'b0;
    lost_armed = 1'b0;
    lost_live = 1'b0;
    ms_retire_set = '0;
    ms_cmp_valid = 0;
    ms_cmp_idx = '0;
    ms_cmp_set = '0;
    ms_cmp_way = '0;
    ms_cmp_tag_we = 0;
    ms_cmp_tag_valid = 0;
    ms_cmp_line = '0;
    ms_cmp_dir = '0;
    ms_gntn_valid = 0;
    ms_gntn_hdr = '0;
    sn_block_src = '0;
    dt_hold = 0;
    mm_wb_freed = 0;
    mm_wb_freed_idx = '0;
    flush_start = 1'b0;
    scrub_tick = 1'b0;
    flush_on = 1'b0;
    scrub_last_set = -1;
    last_alloc_cycle = -1;
    flush_set_seen = -1;

    case (test)
      "mix": begin
        hold_percent = 10;
        block_percent = 40;
        cfg_class_of_src[17:16] = 2'd1;
        cfg_way_mask[31:16] = 16'h0ff0;
        make_pool(3, 22, 0);
      end
      "hit_drain": begin
        fill_min = 1;
        fill_max = 8;
        credit_free_percent = 70;
        gen_percent = 60;
        make_pool(1, 20, 7);
      end
      "rrpv_hazard": begin
        cmp_sync = 1'b1;
        fill_min = 2;
        fill_max = 12;
        gen_percent = 40;
        make_pool(1, 26, 12);
      end
      "few_entries": begin
        max_entries = 3;
        wb_capacity = 2;
        make_pool(2, 20, 20);
      end
      "flush_hot": begin
        wb_capacity = 4;
        gen_percent = 90;
        hold_percent = 10;
        block_percent = 20;
        pool.delete();
        for (int t = 0; t < 48; t++) pool.push_back(line_of(6, 100 + t * 7));
        for (int s = 0; s < SETS; s++)
          if (s != 6) for (int t = 0; t < 2; t++) pool.push_back(line_of(s, 300 + t * 5 + s));
      end
      "flush_idle": begin
        wb_capacity = 4;
        gen_percent = 90;
        pool.delete();
        for (int s = 0; s < SETS; s++)
          for (int t = 0; t < 3; t++) pool.push_back(line_of(s, 300 + t * 5 + s));
      end
      "scrub_rate": begin
        gen_percent = 90;
        pool.delete();
        for (int s = 0; s < SETS; s++)
          if (s % 4 == 0) for (int t = 0; t < 16; t++) pool.push_back(line_of(s, 900 + t * 64 + s));
          else if (s != SCRUB_QUIET_SET)
            for (int t = 0; t < 2; t++) pool.push_back(line_of(s, 300 + t * 5 + s));
      end
      default: ;
    endcase

    err_injected = 1'b0;
    foreach (ref_oos[s]) ref_oos[s] = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        wait_cycles(400000);
        fail("watchdog expired");
        $display("FAIL %s seed=%0d errors=%0d", test, seed, errors);
        $finish;
      end
    join_none
    while (!dir_init_done) begin
      @(negedge clk);
      walk_cycles++;
    end
    if (walk_cycles != SETS) fail($sformatf("initialization walk took %0d cycles", walk_cycles));

    case (test)
      "same_line": run_same_line();
      "credit_block": run_credit_block();
      "wb_park": run_wb_park();
      "tag_error": run_tag_error();
      "flush_hot": run_flush_hot();
      "flush_idle": run_flush_idle();
      "scrub_rate": run_scrub_rate();
      "victim_merge": run_victim_merge();
      "backdoor_move": run_backdoor_move();
      "hold_absent": run_hold_absent();
      "one_way_writes": run_one_way_writes();
      "held_first": run_held_first();
      "held_lost_state": run_held_lost_state();
      default: begin
        generate_on = 1'b1;
        wait_cycles(test == "mix" ? 12000 : 8000);
        generate_on = 1'b0;
      end
    endcase
    finish_test();
  end

endmodule
