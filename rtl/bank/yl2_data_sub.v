module yl2_data_sub #(
    parameter SET_HI_W = 7,
    parameter AMO_EN   = 1,
    parameter RQ_DEPTH = 12,
    parameter LB_BEATS = 16
) (
    clk,
    rst_n,
    push_valid,
    push_op,
    push_line,
    push_set_hi,
    push_way,
    push_data,
    push_mask,
    push_poison,
    push_hdr,
    push_wb_idx,
    push_amo_op,
    push_amo_size,
    push_amo_offset,
    push_dep,
    rq_wptr,
    rq_live,
    rq_loc,
    rq_count,
    rq_pop,
    rq_pop_idx,
    lb_done,
    lb_req,
    lb_row,
    lb_data,
    lb_poison,
    lb_take,
    rq_urgent,
    lane_req,
    lane_grant,
    head_hdr,
    lane_data,
    lane_poison,
    wb_req,
    wb_grant,
    wb_valid,
    wb_idx,
    wb_beat,
    wb_data,
    wb_poison,
    err_valid,
    err_uncorrectable,
    err_way_beat,
    err_line,
    err_syndrome,
    err_pop,
    evt_corr,
    evt_uncorr,
    ram_en,
    ram_we,
    ram_addr,
    ram_wdata,
    ram_rdata,
    lane_beat,
    report_overflow,
    op_start,
    op_start_loc
);

  // the shared constants are included whole
  /* verilator lint_off UNUSEDPARAM */
  `include "yl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RQ_W = $clog2(RQ_DEPTH);
  localparam COUNT_W = $clog2(RQ_DEPTH + 1);
  localparam LOC_W = SET_HI_W + YL2_WAY_W;
  localparam ROW_W = LOC_W + 1;
  localparam CODE_W = YL2_WORDS_PER_BEAT * YL2_WORD_CODE_W;
  localparam BEAT_STRB_W = YL2_STRB_W;

  // request store row, data in the low bits
  localparam ST_MASK_LSB = YL2_LINE_DATA_W;
  localparam ST_POISON_LSB = ST_MASK_LSB + YL2_LINE_STRB_W;
  localparam ST_OFFSET_LSB = ST_POISON_LSB + YL2_BEATS;
  localparam ST_SIZE_BIT = ST_OFFSET_LSB + YL2_OFFSET_W;
  localparam ST_AMO_LSB = ST_SIZE_BIT + 1;
  localparam ST_WB_LSB = ST_AMO_LSB + YL2_AMO_W;
  localparam ST_HDR_LSB = ST_WB_LSB + YL2_WB_W;
  localparam ST_LINE_LSB = ST_HDR_LSB + YL2_GNT_HDR_W;
  localparam STORE_W = ST_LINE_LSB + YL2_LINE_W;

  // error report and write-back queues
  localparam REPORT_DEPTH = 4;
  localparam REPORT_COUNT_W = $clog2(REPORT_DEPTH + 1);
  localparam [REPORT_COUNT_W-1:0] REPORT_ROOM = REPORT_DEPTH - 2;
  localparam ERR_W = 1 + YL2_WORD_CHECK_W + YL2_LINE_W + YL2_WAY_W + 1;

  // operation kinds, the request ones equal the request opcode
  localparam [2:0] KIND_GRANT = 3'd0;
  localparam [2:0] KIND_VICTIM = 3'd1;
  localparam [2:0] KIND_WRITE = 3'd2;
  localparam [2:0] KIND_ATOMIC = 3'd3;
  localparam [2:0] KIND_SCRUB = 3'd4;
  localparam [2:0] KIND_FIXUP = 3'd5;

  // write data sources
  localparam [1:0] SRC_LB = 2'd0;
  localparam [1:0] SRC_STORE = 2'd1;
  localparam [1:0] SRC_MERGE = 2'd2;
  localparam [1:0] SRC_ALU = 2'd3;

  // step action fields
  localparam ACT_W = 11;
  localparam A_SCRUB = 10;
  localparam A_READ = 9;
  localparam A_WRITE = 8;
  localparam A_BEAT = 7;
  localparam A_SRC_LSB = 5;
  localparam A_LANE = 4;
  localparam A_WB = 3;
  localparam A_RMW = 2;
  localparam A_ALU = 1;
  localparam A_FIX = 0;

  input clk;
  input rst_n;

  input push_valid;
  input [2:0] push_op;
  input [YL2_LINE_W-1:0] push_line;
  input [SET_HI_W-1:0] push_set_hi;
  input [YL2_WAY_W-1:0] push_way;
  input [YL2_LINE_DATA_W-1:0] push_data;
  input [YL2_LINE_STRB_W-1:0] push_mask;
  input [YL2_BEATS-1:0] push_poison;
  input [YL2_GNT_HDR_W-1:0] push_hdr;
  input [YL2_WB_W-1:0] push_wb_idx;
  input [YL2_AMO_W-1:0] push_amo_op;
  input push_amo_size;
  input [YL2_OFFSET_W-1:0] push_amo_offset;
  input [LB_BEATS-1:0] push_dep;
  output [RQ_W-1:0] rq_wptr;
  output [RQ_DEPTH-1:0] rq_live;
  output [RQ_DEPTH*LOC_W-1:0] rq_loc;
  output [COUNT_W-1:0] rq_count;
  output rq_pop;
  output [RQ_W-1:0] rq_pop_idx;

  input [LB_BEATS-1:0] lb_done;
  input lb_req;
  input [ROW_W-1:0] lb_row;
  input [YL2_DATA_W-1:0] lb_data;
  input lb_poison;
  output lb_take;
  input rq_urgent;

  output lane_req;
  input lane_grant;
  output [YL2_GNT_HDR_W-1:0] head_hdr;
  output [YL2_DATA_W-1:0] lane_data;
  output lane_poison;

  output wb_req;
  input wb_grant;
  output wb_valid;
  output [YL2_WB_W-1:0] wb_idx;
  output wb_beat;
  output [YL2_DATA_W-1:0] wb_data;
  output wb_poison;

  output err_valid;
  output err_uncorrectable;
  output [YL2_WAY_W:0] err_way_beat;
  output [YL2_LINE_W-1:0] err_line;
  output [YL2_WORD_CHECK_W-1:0] err_syndrome;
  input err_pop;
  output evt_corr;
  output evt_uncorr;

  output ram_en;
  output ram_we;
  output [ROW_W-1:0] ram_addr;
  output [CODE_W-1:0] ram_wdata;
  input [CODE_W-1:0] ram_rdata;

  output lane_beat;
  output report_overflow;
  output op_start;
  output [LOC_W-1:0] op_start_loc;

  function automatic [ACT_W-1:0] step_action;
    input [2:0] kind;
    input [2:0] step;
    input [1:0] full;
    input [1:0] part;
    input atomic_beat;
    input fix_beat;
    input alu_write;
    input fix_write;
    reg beat;
    begin
      step_action = {ACT_W{1'b0}};
      beat = step[0];
      case (kind)
        KIND_GRANT, KIND_VICTIM: begin
          if (step < 3'd2) begin
            step_action[A_READ] = 1'b1;
            step_action[A_BEAT] = beat;
            step_action[A_LANE] = (kind == KIND_GRANT);
            step_action[A_WB]   = (kind == KIND_VICTIM);
          end
        end
        KIND_WRITE: begin
          if (step < 3'd2) begin
            step_action[A_BEAT] = beat;
            if (full[beat]) begin
              step_action[A_WRITE] = 1'b1;
              step_action[A_SRC_LSB+:2] = SRC_STORE;
            end else if (part[beat]) begin
              step_action[A_READ] = 1'b1;
              step_action[A_RMW]  = 1'b1;
            end
          end else if (step < 3'd4 && part[beat]) begin
            step_action[A_WRITE] = 1'b1;
            step_action[A_BEAT] = beat;
            step_action[A_SRC_LSB+:2] = SRC_MERGE;
          end
        end
        KIND_SCRUB: begin
          step_action[A_BEAT] = beat;
          if (step < 3'd2) begin
            step_action[A_READ]  = 1'b1;
            step_action[A_SCRUB] = 1'b1;
          end else if (step < 3'd4 && fix_write) begin
            step_action[A_WRITE] = 1'b1;
            step_action[A_SRC_LSB+:2] = SRC_MERGE;
          end
        end
        KIND_ATOMIC: begin
          if (step < 3'd2) begin
            step_action[A_READ] = 1'b1;
            step_action[A_BEAT] = beat;
            step_action[A_LANE] = 1'b1;
            step_action[A_ALU]  = (atomic_beat == beat);
          end else if (step == (atomic_beat ? 3'd4 : 3'd3) && alu_write) begin
            step_action[A_WRITE] = 1'b1;
            step_action[A_BEAT] = atomic_beat;
            step_action[A_SRC_LSB+:2] = SRC_ALU;
          end
        end
        default: begin
          step_action[A_BEAT] = fix_beat;
          if (step == 3'd0) begin
            step_action[A_READ] = 1'b1;
            step_action[A_FIX]  = 1'b1;
          end else if (step == 3'd2 && fix_write) begin
            step_action[A_WRITE] = 1'b1;
            step_action[A_SRC_LSB+:2] = SRC_MERGE;
          end
        end
      endcase
    end
  endfunction

  function automatic [2:0] last_step;
    input [2:0] kind;
    input [1:0] part;
    input atomic_beat;
    begin
      case (kind)
        KIND_WRITE: last_step = part[1] ? 3'd3 : part[0] ? 3'd2 : 3'd1;
        KIND_ATOMIC: last_step = atomic_beat ? 3'd4 : 3'd3;
        KIND_SCRUB: last_step = 3'd3;
        KIND_FIXUP: last_step = 3'd2;
        default: last_step = 3'd1;
      endcase
    end
  endfunction

  localparam [RQ_W-1:0] RQ_LAST = RQ_DEPTH - 1;
  localparam [RQ_W-1:0] RQ_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  // request queue
  reg [RQ_DEPTH-1:0] rq_valid;
  reg [2:0] rq_op[0:RQ_DEPTH-1];
  reg [LOC_W-1:0] rq_loc_q[0:RQ_DEPTH-1];
  reg [LB_BEATS-1:0] rq_dep[0:RQ_DEPTH-1];
  reg [RQ_W-1:0] rptr;
  reg [RQ_W-1:0] wptr;
  reg [COUNT_W-1:0] count_q;

  wire [RQ_W-1:0] rptr_next = (rptr == RQ_LAST) ? {RQ_W{1'b0}} : rptr + RQ_ONE;
  wire [RQ_W-1:0] wptr_next = (wptr == RQ_LAST) ? {RQ_W{1'b0}} : wptr + RQ_ONE;

  // sequencer
  reg seq_active;
  reg [2:0] seq_step;
  reg [2:0] seq_last;
  reg [2:0] seq_kind;
  reg [LOC_W-1:0] seq_loc;
  reg [1:0] seq_full;
  reg [1:0] seq_part;
  reg seq_atomic_beat;
  reg seq_fix_beat;

  // read pipeline
  reg s1_valid;
  reg s1_lane;
  reg s1_wb;
  reg s1_rmw;
  reg s1_alu;
  reg s1_fix;
  reg s1_scrub;
  reg [ROW_W-1:0] s1_row;
  reg [YL2_LINE_W-1:0] s1_line;
  reg [YL2_WB_W-1:0] s1_wb_idx;

  reg s2_valid;
  reg s2_wb;
  reg s2_rmw;
  reg s2_alu;
  reg s2_fix;
  reg s2_scrub;
  reg [ROW_W-1:0] s2_row;
  reg [YL2_LINE_W-1:0] s2_line;
  reg [YL2_WB_W-1:0] s2_wb_idx;
  reg [YL2_DATA_W-1:0] s2_data;
  reg [YL2_WORDS_PER_BEAT-1:0] s2_word_poison;
  reg s2_err;
  reg s2_corrected;
  reg s2_uncorrectable;
  reg [YL2_WORD_CHECK_W-1:0] s2_syndrome;
  reg s2_stale;

  // head of the queue and its stored fields
  wire [STORE_W-1:0] store_rdata;
  wire head_valid = rq_valid[rptr];
  wire [2:0] head_op = rq_op[rptr];
  wire [LOC_W-1:0] head_loc = rq_loc_q[rptr];
  wire head_clear = (rq_dep[rptr] == {LB_BEATS{1'b0}});
  wire [YL2_LINE_DATA_W-1:0] head_data = store_rdata[YL2_LINE_DATA_W-1:0];
  wire [YL2_LINE_STRB_W-1:0] head_mask = store_rdata[ST_MASK_LSB+:YL2_LINE_STRB_W];
  wire [YL2_BEATS-1:0] head_poison = store_rdata[ST_POISON_LSB+:YL2_BEATS];
  wire [YL2_OFFSET_W-1:0] head_offset = store_rdata[ST_OFFSET_LSB+:YL2_OFFSET_W];
  // only the atomic stage reads these, which is left out when AMO_EN is 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire head_size = store_rdata[ST_SIZE_BIT];
  wire [YL2_AMO_W-1:0] head_amo_op = store_rdata[ST_AMO_LSB+:YL2_AMO_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [YL2_WB_W-1:0] head_wb_idx = store_rdata[ST_WB_LSB+:YL2_WB_W];
  wire [YL2_LINE_W-1:0] head_line = store_rdata[ST_LINE_LSB+:YL2_LINE_W];

  assign head_hdr = store_rdata[ST_HDR_LSB+:YL2_GNT_HDR_W];

  wire [1:0] head_full;
  wire [1:0] head_part;
  assign head_full[0] = &head_mask[BEAT_STRB_W-1:0];
  assign head_full[1] = &head_mask[YL2_LINE_STRB_W-1:BEAT_STRB_W];
  assign head_part[0] = |head_mask[BEAT_STRB_W-1:0] && !head_full[0];
  assign head_part[1] = |head_mask[YL2_LINE_STRB_W-1:BEAT_STRB_W] && !head_full[1];

  // report and write-back queues
  wire fix_out_valid;
  wire [ROW_W-1:0] fix_out_row;
  wire [REPORT_COUNT_W-1:0] fix_count;
  wire [REPORT_COUNT_W-1:0] err_count;
  wire fix_in_ready;
  wire err_in_ready;

  wire [REPORT_COUNT_W-1:0] reads_in_flight =
      {{REPORT_COUNT_W - 1{1'b0}}, s1_valid && !s1_fix} +
      {{REPORT_COUNT_W - 1{1'b0}}, s2_valid && !s2_fix};
  wire report_room = (err_count + reads_in_flight <= REPORT_ROOM) &&
      (fix_count + reads_in_flight <= REPORT_ROOM);

  // continuation of the operation in progress
  wire a3_write;
  wire fix_write = s2_err && !s2_stale;
  wire [ACT_W-1:0] cont_action = step_action(
      seq_kind, seq_step, seq_full, seq_part, seq_atomic_beat, seq_fix_beat, a3_write, fix_write
  );
  wire cont = seq_active && (cont_action[A_READ] || cont_action[A_WRITE]);

  // Port priority is the continuation, then line buffer writes, write-backs and
  // queued requests. While a line buffer beat waits for a queued request, starts
  // and line buffer writes take turns, so a stream of fills cannot starve the
  // victim read it waits for and the queue cannot starve the fills.
  reg urgent_turn_q;
  wire idle = !seq_active && (!lb_req || (rq_urgent && !urgent_turn_q));
  wire fix_start = idle && fix_out_valid;
  wire rq_ready = idle && !fix_out_valid && head_valid && head_clear && report_room;
  wire head_lane = (head_op == KIND_GRANT) || (head_op == KIND_ATOMIC);
  wire head_victim = (head_op == KIND_VICTIM);
  assign lane_req = rq_ready && head_lane;
  assign wb_req   = rq_ready && head_victim;
  wire rq_start = rq_ready && ((head_lane && lane_grant) || (head_victim && wb_grant) ||
      (head_op == KIND_WRITE) || (head_op == KIND_SCRUB));
  wire start = fix_start || rq_start;
  assign lb_take = lb_req && !cont && !start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) urgent_turn_q <= 1'b0;
    else if (start && lb_req) urgent_turn_q <= 1'b1;
    else if (lb_take) urgent_turn_q <= 1'b0;
  end

  wire [2:0] start_kind = fix_start ? KIND_FIXUP : head_op;
  wire [LOC_W-1:0] start_loc = fix_start ? fix_out_row[ROW_W-1:1] : head_loc;
  wire start_fix_beat = fix_out_row[0];
  wire start_atomic_beat = head_offset[YL2_OFFSET_W-1];
  wire [ACT_W-1:0] start_action = step_action(
      start_kind, 3'd0, head_full, head_part, start_atomic_beat, start_fix_beat, 1'b0, 1'b0
  );

  wire [ACT_W-1:0] action = cont ? cont_action : start ? start_action : {ACT_W{1'b0}};
  wire [LOC_W-1:0] action_loc = cont ? seq_loc : start_loc;
  wire access_read = action[A_READ];
  wire access_write = lb_take || action[A_WRITE];
  wire [ROW_W-1:0] access_row = lb_take ? lb_row : {action_loc, action[A_BEAT]};

  assign rq_pop = seq_active && (seq_step == seq_last) && (seq_kind != KIND_FIXUP);
  assign rq_pop_idx = rptr;
  assign op_start = rq_start;
  assign op_start_loc = head_loc;

  // request queue state
  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid <= {RQ_DEPTH{1'b0}};
      rptr <= {RQ_W{1'b0}};
      wptr <= {RQ_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
      for (i = 0; i < RQ_DEPTH; i = i + 1) begin
        rq_op[i] <= KIND_GRANT;
        rq_loc_q[i] <= {LOC_W{1'b0}};
        rq_dep[i] <= {LB_BEATS{1'b0}};
      end
    end else begin
      for (i = 0; i < RQ_DEPTH; i = i + 1) rq_dep[i] <= rq_dep[i] & ~lb_done;
      if (rq_pop) begin
        rq_valid[rptr] <= 1'b0;
        rptr <= rptr_next;
      end
      if (push_valid) begin
        rq_valid[wptr] <= 1'b1;
        rq_op[wptr] <= push_op;
        rq_loc_q[wptr] <= {push_set_hi, push_way};
        rq_dep[wptr] <= push_dep & ~lb_done;
        wptr <= wptr_next;
      end
      if (push_valid && !rq_pop) count_q <= count_q + COUNT_ONE;
      else if (!push_valid && rq_pop) count_q <= count_q - COUNT_ONE;
    end
  end

  assign rq_wptr  = wptr;
  assign rq_count = count_q;

  genvar entry;
  generate
    for (entry = 0; entry < RQ_DEPTH; entry = entry + 1) begin : gen_entry
      assign rq_live[entry] = rq_valid[entry] && !(rq_pop && rptr == entry);
      assign rq_loc[entry*LOC_W+:LOC_W] = rq_loc_q[entry];
    end
  endgenerate

  // The store is read every cycle at the next head, so the head's fields are
  // in store_rdata whenever it is valid. A push into an empty queue is read
  // in the cycle it is written and relies on the write-first bypass.
  yl2_ram_1r1w #(
      .WIDTH(STORE_W),
      .DEPTH(RQ_DEPTH)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .ren(1'b1),
      .raddr(rq_pop ? rptr_next : rptr),
      .rdata(store_rdata),
      .wen(push_valid),
      .waddr(wptr),
      .wdata({
        push_line,
        push_hdr,
        push_wb_idx,
        push_amo_op,
        push_amo_size,
        push_amo_offset,
        push_poison,
        push_mask,
        push_data
      }),
      .wmask({STORE_W{1'b1}})
  );

  // sequencer state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_active <= 1'b0;
      seq_step <= 3'd0;
      seq_last <= 3'd0;
      seq_kind <= KIND_GRANT;
      seq_loc <= {LOC_W{1'b0}};
      seq_full <= 2'b00;
      seq_part <= 2'b00;
      seq_atomic_beat <= 1'b0;
      seq_fix_beat <= 1'b0;
    end else if (seq_active) begin
      if (seq_step == seq_last) seq_active <= 1'b0;
      seq_step <= seq_step + 3'd1;
    end else if (start) begin
      seq_active <= 1'b1;
      seq_step <= 3'd1;
      seq_last <= last_step(start_kind, head_part, start_atomic_beat);
      seq_kind <= start_kind;
      seq_loc <= start_loc;
      seq_full <= head_full;
      seq_part <= head_part;
      seq_atomic_beat <= start_atomic_beat;
      seq_fix_beat <= start_fix_beat;
    end
  end

  // write data
  wire write_beat = action[A_BEAT];
  wire [1:0] write_src = lb_take ? SRC_LB : action[A_SRC_LSB+:2];
  wire [YL2_DATA_W-1:0] head_beat_data = write_beat ? head_data[YL2_LINE_DATA_W-1:YL2_DATA_W] :
      head_data[YL2_DATA_W-1:0];
  wire [BEAT_STRB_W-1:0] head_beat_mask = write_beat ? head_mask[YL2_LINE_STRB_W-1:BEAT_STRB_W] :
      head_mask[BEAT_STRB_W-1:0];
  wire head_beat_poison = head_poison[write_beat];
  wire merge_request = (seq_kind == KIND_WRITE);
  wire [BEAT_STRB_W-1:0] merge_mask = merge_request ? head_beat_mask : {BEAT_STRB_W{1'b0}};

  reg [YL2_DATA_W-1:0] merged_data;
  integer byte_index;
  always @(*) begin
    for (byte_index = 0; byte_index < BEAT_STRB_W; byte_index = byte_index + 1) begin
      merged_data[byte_index*8+:8] = merge_mask[byte_index] ? head_beat_data[byte_index*8+:8] :
          s2_data[byte_index*8+:8];
    end
  end

  wire [YL2_DATA_W-1:0] a3_data;
  wire a3_poison;
  reg [YL2_DATA_W-1:0] write_data;
  reg [YL2_WORDS_PER_BEAT-1:0] write_poison;
  always @(*) begin
    case (write_src)
      SRC_LB: begin
        write_data   = lb_data;
        write_poison = {YL2_WORDS_PER_BEAT{lb_poison}};
      end
      SRC_STORE: begin
        write_data   = head_beat_data;
        write_poison = {YL2_WORDS_PER_BEAT{head_beat_poison}};
      end
      SRC_MERGE: begin
        write_data   = merged_data;
        write_poison = s2_word_poison | {YL2_WORDS_PER_BEAT{merge_request && head_beat_poison}};
      end
      default: begin
        write_data   = a3_data;
        write_poison = {YL2_WORDS_PER_BEAT{a3_poison}};
      end
    endcase
  end

  // encode, inverting the check bits of each poisoned word
  genvar word;
  generate
    for (word = 0; word < YL2_WORDS_PER_BEAT; word = word + 1) begin : gen_enc
      wire [YL2_WORD_CODE_W-1:0] code;
      yl2_secded_enc #(
          .DATA_W (YL2_WORD_W),
          .CHECK_W(YL2_WORD_CHECK_W)
      ) u_enc (
          .data_in (write_data[word*YL2_WORD_W+:YL2_WORD_W]),
          .code_out(code)
      );
      assign ram_wdata[word*YL2_WORD_CODE_W+:YL2_WORD_CODE_W] =
          code ^ {{YL2_WORD_CHECK_W{write_poison[word]}}, {YL2_WORD_W{1'b0}}};
    end
  endgenerate

  assign ram_en   = access_read || access_write;
  assign ram_we   = access_write;
  assign ram_addr = access_row;

  // correction
  wire [YL2_WORDS_PER_BEAT-1:0] word_single;
  wire [YL2_WORDS_PER_BEAT-1:0] word_double;
  wire [YL2_WORDS_PER_BEAT-1:0] word_poison;
  wire [YL2_WORDS_PER_BEAT*YL2_WORD_CHECK_W-1:0] word_syndrome;
  wire [YL2_DATA_W-1:0] corrected;

  generate
    for (word = 0; word < YL2_WORDS_PER_BEAT; word = word + 1) begin : gen_dec
      yl2_secded_dec #(
          .DATA_W (YL2_WORD_W),
          .CHECK_W(YL2_WORD_CHECK_W)
      ) u_dec (
          .code_in(ram_rdata[word*YL2_WORD_CODE_W+:YL2_WORD_CODE_W]),
          .data_out(corrected[word*YL2_WORD_W+:YL2_WORD_W]),
          .syndrome(word_syndrome[word*YL2_WORD_CHECK_W+:YL2_WORD_CHECK_W]),
          .err_single(word_single[word]),
          .err_double(word_double[word]),
          .poison(word_poison[word])
      );
    end
  endgenerate

  wire beat_poison = |(word_poison | word_double);
  wire beat_err = |(word_single | word_double);
  wire beat_corrected = |word_single;
  wire beat_uncorrectable = |word_double;

  // report the syndrome of the first uncorrectable word, else the first corrected one
  reg [YL2_WORD_CHECK_W-1:0] beat_syndrome;
  reg syndrome_found;
  integer w;
  always @(*) begin
    beat_syndrome  = {YL2_WORD_CHECK_W{1'b0}};
    syndrome_found = 1'b0;
    for (w = 0; w < YL2_WORDS_PER_BEAT; w = w + 1) begin
      if (!syndrome_found && word_double[w]) begin
        beat_syndrome  = word_syndrome[w*YL2_WORD_CHECK_W+:YL2_WORD_CHECK_W];
        syndrome_found = 1'b1;
      end
    end
    for (w = 0; w < YL2_WORDS_PER_BEAT; w = w + 1) begin
      if (!syndrome_found && word_single[w]) begin
        beat_syndrome  = word_syndrome[w*YL2_WORD_CHECK_W+:YL2_WORD_CHECK_W];
        syndrome_found = 1'b1;
      end
    end
  end

  assign lane_beat   = s1_valid && s1_lane;
  assign lane_data   = corrected;
  assign lane_poison = beat_poison;

  // pipeline control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_lane <= 1'b0;
      s1_wb <= 1'b0;
      s1_rmw <= 1'b0;
      s1_alu <= 1'b0;
      s1_fix <= 1'b0;
      s1_scrub <= 1'b0;
      s2_valid <= 1'b0;
      s2_wb <= 1'b0;
      s2_rmw <= 1'b0;
      s2_alu <= 1'b0;
      s2_fix <= 1'b0;
      s2_scrub <= 1'b0;
      s2_word_poison <= {YL2_WORDS_PER_BEAT{1'b0}};
      s2_err <= 1'b0;
      s2_corrected <= 1'b0;
      s2_uncorrectable <= 1'b0;
      s2_stale <= 1'b0;
    end else begin
      s1_valid <= access_read;
      s1_lane <= access_read && action[A_LANE];
      s1_wb <= access_read && action[A_WB];
      s1_rmw <= access_read && action[A_RMW];
      s1_alu <= access_read && action[A_ALU];
      s1_fix <= access_read && action[A_FIX];
      s1_scrub <= access_read && action[A_SCRUB];
      s2_valid <= s1_valid;
      s2_wb <= s1_wb;
      s2_rmw <= s1_rmw;
      s2_alu <= s1_alu;
      s2_fix <= s1_fix;
      s2_scrub <= s1_scrub;
      s2_word_poison <= (word_poison | word_double) & {YL2_WORDS_PER_BEAT{s1_valid}};
      s2_err <= s1_valid && beat_err;
      s2_corrected <= s1_valid && beat_corrected;
      s2_uncorrectable <= s1_valid && beat_uncorrectable;
      s2_stale <= s1_valid && access_write && (access_row == s1_row);
    end
  end

  // pipeline data
  always @(posedge clk) begin
    if (access_read) begin
      s1_row <= access_row;
      s1_wb_idx <= head_wb_idx;
      s1_line <= head_line;
    end
    if (s1_valid) begin
      s2_row <= s1_row;
      s2_line <= s1_line;
      s2_wb_idx <= s1_wb_idx;
      s2_data <= corrected;
      s2_syndrome <= beat_syndrome;
    end
  end

  wire s2_poison = |s2_word_poison;

  assign wb_valid = s2_valid && s2_wb;
  assign wb_idx = s2_wb_idx;
  assign wb_beat = s2_row[0];
  assign wb_data = s2_data;
  assign wb_poison = s2_poison;

  // atomic stage
  generate
    if (AMO_EN != 0) begin : gen_alu
      wire atomic_beat = s2_row[0];
      wire [YL2_DATA_W-1:0] operand = atomic_beat ? head_data[YL2_LINE_DATA_W-1:YL2_DATA_W] :
          head_data[YL2_DATA_W-1:0];
      wire [YL2_DATA_W-1:0] alu_beat;

      yl2_data_alu u_alu (
          .old_beat(s2_data),
          .operand_beat(operand),
          .amo_op(head_amo_op),
          .amo_size(head_size),
          .amo_offset(head_offset[YL2_OFFSET_W-2:0]),
          .new_beat(alu_beat)
      );

      reg a3_write_q;
      reg a3_poison_q;
      reg [YL2_DATA_W-1:0] a3_data_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          a3_write_q  <= 1'b0;
          a3_poison_q <= 1'b0;
        end else if (s2_valid && s2_alu) begin
          a3_write_q  <= !s2_poison;
          a3_poison_q <= head_poison[atomic_beat];
        end
      end

      always @(posedge clk) begin
        if (s2_valid && s2_alu) a3_data_q <= alu_beat;
      end

      assign a3_write  = a3_write_q;
      assign a3_poison = a3_poison_q;
      assign a3_data   = a3_data_q;
    end else begin : gen_no_alu
      assign a3_write  = 1'b0;
      assign a3_poison = 1'b0;
      assign a3_data   = {YL2_DATA_W{1'b0}};
    end
  endgenerate

  // error reports and write-backs
  wire err_push = s2_valid && s2_err && !s2_fix;
  wire fix_push = err_push && !s2_rmw && !s2_scrub && !(s2_alu && !s2_poison);

  // fixup re-reads are not counted again
  assign evt_corr = s2_valid && !s2_fix && s2_corrected;
  assign evt_uncorr = s2_valid && !s2_fix && s2_uncorrectable;

  yl2_fifo #(
      .WIDTH(ERR_W),
      .DEPTH(REPORT_DEPTH)
  ) u_err_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(err_push),
      .in_ready(err_in_ready),
      .in_data({s2_uncorrectable, s2_syndrome, s2_line, s2_row[YL2_WAY_W:0]}),
      .out_valid(err_valid),
      .out_ready(err_pop),
      .out_data({err_uncorrectable, err_syndrome, err_line, err_way_beat}),
      .count(err_count)
  );

  yl2_fifo #(
      .WIDTH(ROW_W),
      .DEPTH(REPORT_DEPTH)
  ) u_fix_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fix_push),
      .in_ready(fix_in_ready),
      .in_data(s2_row),
      .out_valid(fix_out_valid),
      .out_ready(fix_start),
      .out_data(fix_out_row),
      .count(fix_count)
  );

  assign report_overflow = (err_push && !err_in_ready) || (fix_push && !fix_in_ready);

endmodule
