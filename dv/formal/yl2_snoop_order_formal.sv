module yl2_snoop_order_formal (
    input clk,
    input rst_n,

    // miss entry snoops
    input ms_snp_valid,
    input [5:0] ms_snp_idx,
    input [41:0] ms_snp_line,
    input [7:0] ms_snp_targets,
    input ms_snp_opcode,
    input ms_snp_data,
    input ms_snp_to_wb,
    input ms_snp_forward,
    input [52:0] ms_snp_gnt_hdr,

    // snoop responses and data buffers
    input xb_srsp_valid,
    input [46:0] xb_srsp_hdr,
    input xb_srsp_last,
    input dt_sdata_free,

    // grants issued
    input tp_gnt_issue_valid_t4,
    input [3:0] tp_gnt_issue_dest_t4,
    input ms_fill_valid,
    input ms_fill_beat,
    input ms_fill_forward,
    input [3:0] ms_fill_dest,
    input ms_dreq_valid,
    input dt_ms_ready,
    input [3:0] ms_dreq_dest,
    input ms_gntn_valid,
    input tp_gntn_ready,
    input [3:0] ms_gntn_dest,

    // grants leaving the bank
    input gntd_go,
    input [3:0] gntd_dest,
    input gntn_go,
    input [3:0] gntn_dest,

    // destination snoop buffers
    input [7:0] snp_free
);

  `include "yl2_defs.vh"

  reg first_cycle = 1'b1;
  always @(posedge clk) first_cycle <= 1'b0;
  always @(*) begin
    if (first_cycle) assume (!rst_n);
    else assume (rst_n);
  end

  // a snoop request is held until taken
  wire sn_snp_ready;
  reg snp_wait_q;
  reg [41:0] snp_line_q;
  reg [7:0] snp_targets_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) snp_wait_q <= 1'b0;
    else snp_wait_q <= ms_snp_valid && !sn_snp_ready;
  end
  always @(posedge clk) begin
    snp_line_q    <= ms_snp_line;
    snp_targets_q <= ms_snp_targets;
  end
  always @(*) begin
    if (!first_cycle && snp_wait_q) begin
      assume (ms_snp_valid && ms_snp_line == snp_line_q && ms_snp_targets == snp_targets_q);
    end
    if (ms_snp_valid) assume (ms_snp_targets != 8'd0);
  end

  // grant lanes of the bank, two beats per data grant
  reg gntd_second_q;
  reg [3:0] gntd_dest_q;
  wire bk_gntd_valid = gntd_go;
  wire bk_gntd_last = gntd_second_q;
  wire [3:0] gntd_lane_dest = gntd_second_q ? gntd_dest_q : gntd_dest;
  wire bk_gntn_valid = gntn_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gntd_second_q <= 1'b0;
    else if (gntd_go) gntd_second_q <= !gntd_second_q;
  end
  always @(posedge clk) begin
    if (gntd_go && !gntd_second_q) gntd_dest_q <= gntd_dest;
  end

  wire sn_sdata_valid;
  wire sn_sdata_beat;
  wire sn_sdata_forward;
  wire [52:0] sn_sdata_gnt_hdr;
  wire bk_snp_valid;
  wire [7:0] bk_snp_targets;
  wire [42:0] bk_snp_hdr;
  wire [7:0] sn_block_src;
  wire [31:0] xb_snp_credit;
  wire [31:0] dst_snp_valid;
  wire [35:0] dst_gntd_valid;
  wire [3:0] dst_gntd_last;
  wire [35:0] dst_gntn_valid;
  wire [31:0] dst_snp_credit;

  yl2_snoop #(
      .SETS(32)
  ) u_snoop (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ms_snp_valid         (ms_snp_valid),
      .sn_snp_ready         (sn_snp_ready),
      .ms_snp_idx           (ms_snp_idx),
      .ms_snp_line          (ms_snp_line),
      .ms_snp_targets       (ms_snp_targets),
      .ms_snp_opcode        (ms_snp_opcode),
      .ms_snp_data          (ms_snp_data),
      .ms_snp_to_wb         (ms_snp_to_wb),
      .ms_snp_wb_idx        (4'd0),
      .ms_snp_set           (5'd0),
      .ms_snp_way           (4'd0),
      .ms_snp_forward       (ms_snp_forward),
      .ms_snp_gnt_hdr       (ms_snp_gnt_hdr),
      .sn_done_valid        (),
      .sn_done_idx          (),
      .sn_done_kept         (),
      .sn_done_data         (),
      .bk_snp_valid         (bk_snp_valid),
      .bk_snp_targets       (bk_snp_targets),
      .bk_snp_hdr           (bk_snp_hdr),
      .xb_snp_credit        (xb_snp_credit[7:0]),
      .xb_srsp_valid        (xb_srsp_valid),
      .xb_srsp_hdr          (xb_srsp_hdr),
      .xb_srsp_data         (256'd0),
      .xb_srsp_poison       (1'b0),
      .xb_srsp_last         (xb_srsp_last),
      .sn_sdata_valid       (sn_sdata_valid),
      .sn_sdata_set         (),
      .sn_sdata_way         (),
      .sn_sdata_beat        (sn_sdata_beat),
      .sn_sdata_data        (),
      .sn_sdata_poison      (),
      .sn_sdata_forward     (sn_sdata_forward),
      .sn_sdata_gnt_hdr     (sn_sdata_gnt_hdr),
      .dt_sdata_free        (dt_sdata_free),
      .sn_wb_valid          (),
      .sn_wb_idx            (),
      .sn_wb_beat           (),
      .sn_wb_data           (),
      .sn_wb_poison         (),
      .tp_gnt_issue_valid_t4(tp_gnt_issue_valid_t4),
      .tp_gnt_issue_dest_t4 (tp_gnt_issue_dest_t4),
      .ms_fill_valid        (ms_fill_valid),
      .ms_fill_beat         (ms_fill_beat),
      .ms_fill_forward      (ms_fill_forward),
      .ms_fill_gnt_hdr      ({ms_fill_dest, 49'd0}),
      .ms_dreq_valid        (ms_dreq_valid),
      .dt_ms_ready          (dt_ms_ready),
      .ms_dreq_gnt_hdr      ({ms_dreq_dest, 49'd0}),
      .ms_gntn_valid        (ms_gntn_valid),
      .tp_gntn_ready        (tp_gntn_ready),
      .ms_gntn_hdr          ({ms_gntn_dest, 49'd0}),
      .dt_gntd_valid        (bk_gntd_valid),
      .dt_gntd_last         (bk_gntd_last),
      .dt_gntd_hdr          ({gntd_lane_dest, 49'd0}),
      .bk_gntn_valid        (bk_gntn_valid),
      .bk_gntn_hdr          ({gntn_dest, 49'd0}),
      .sn_block_src         (sn_block_src)
  );

  // the bank drives lanes of bank 0 only
  yl2_xbar u_xbar (
      .clk             (clk),
      .rst_n           (rst_n),
      .src_req_valid   (9'd0),
      .src_req_ready   (),
      .src_req_bank    (18'd0),
      .src_req_hdr     ({9 * 62{1'b0}}),
      .src_req_data    ({9 * 256{1'b0}}),
      .src_req_mask    ({9 * 32{1'b0}}),
      .src_req_poison  (9'd0),
      .src_req_last    (9'd0),
      .src_req_credit  (),
      .src_evict_valid (8'd0),
      .src_evict_ready (),
      .src_evict_bank  (16'd0),
      .src_evict_hdr   ({8 * 62{1'b0}}),
      .src_evict_data  ({8 * 256{1'b0}}),
      .src_evict_poison(8'd0),
      .src_evict_last  (8'd0),
      .src_evict_credit(),
      .src_srsp_valid  (8'd0),
      .src_srsp_ready  (),
      .src_srsp_bank   (16'd0),
      .src_srsp_hdr    ({8 * 47{1'b0}}),
      .src_srsp_data   ({8 * 256{1'b0}}),
      .src_srsp_poison (8'd0),
      .src_srsp_last   (8'd0),
      .dst_snp_credit  (dst_snp_credit),
      .dst_gntd_credit (36'd0),
      .dst_gntn_credit (36'd0),
      .dst_snp_valid   (dst_snp_valid),
      .dst_snp_hdr     (),
      .dst_gntd_valid  (dst_gntd_valid),
      .dst_gntd_hdr    (),
      .dst_gntd_data   (),
      .dst_gntd_poison (),
      .dst_gntd_last   (dst_gntd_last),
      .dst_gntn_valid  (dst_gntn_valid),
      .dst_gntn_hdr    (),
      .xb_req_valid    (),
      .xb_req_hdr      (),
      .xb_req_data     (),
      .xb_req_mask     (),
      .xb_req_poison   (),
      .xb_req_last     (),
      .xb_evict_valid  (),
      .xb_evict_hdr    (),
      .xb_evict_data   (),
      .xb_evict_poison (),
      .xb_evict_last   (),
      .xb_srsp_valid   (),
      .xb_srsp_hdr     (),
      .xb_srsp_data    (),
      .xb_srsp_poison  (),
      .xb_srsp_last    (),
      .xb_snp_credit   (xb_snp_credit),
      .xb_gntd_credit  (),
      .xb_gntn_credit  (),
      .bk_req_credit   (36'd0),
      .bk_evict_credit (32'd0),
      .bk_snp_valid    ({3'd0, bk_snp_valid}),
      .bk_snp_targets  ({24'd0, bk_snp_targets}),
      .bk_snp_hdr      ({129'd0, bk_snp_hdr}),
      .bk_gntd_valid   ({3'd0, bk_gntd_valid}),
      .bk_gntd_hdr     ({159'd0, gntd_lane_dest, 49'd0}),
      .bk_gntd_data    ({4 * 256{1'b0}}),
      .bk_gntd_poison  (4'd0),
      .bk_gntd_last    ({3'd0, bk_gntd_last}),
      .bk_gntn_valid   ({3'd0, bk_gntn_valid}),
      .bk_gntn_hdr     ({159'd0, gntn_dest, 49'd0})
  );

  // snoop buffers at the destinations return a credit per snoop taken
  reg [1:0] snp_buffered_q[0:7];

  genvar c;
  generate
    for (c = 0; c < YL2_CORES; c = c + 1) begin : gen_core
      localparam [3:0] CORE_ID = c;

      wire issue_t4 = tp_gnt_issue_valid_t4 && tp_gnt_issue_dest_t4 == CORE_ID;
      wire issue_fill = ms_fill_valid && ms_fill_forward && !ms_fill_beat && ms_fill_dest == CORE_ID;
      wire issue_dreq = ms_dreq_valid && dt_ms_ready && ms_dreq_dest == CORE_ID;
      wire issue_gntn = ms_gntn_valid && tp_gntn_ready && ms_gntn_dest == CORE_ID;
      wire issue_sdata = sn_sdata_valid && sn_sdata_forward && !sn_sdata_beat &&
          sn_sdata_gnt_hdr[52:49] == CORE_ID;
      wire [2:0] issued = {2'd0, issue_t4} + {2'd0, issue_fill} + {2'd0, issue_dreq} +
          {2'd0, issue_gntn} + {2'd0, issue_sdata};
      wire depart_gntd = bk_gntd_valid && bk_gntd_last && gntd_lane_dest == CORE_ID;
      wire depart_gntn = bk_gntn_valid && gntn_dest == CORE_ID;
      wire [1:0] departed = {1'b0, depart_gntd} + {1'b0, depart_gntn};
      wire arrive_gntd = dst_gntd_valid[c*4] && dst_gntd_last[0];
      wire arrive_gntn = dst_gntn_valid[c*4];
      wire [1:0] arrived = {1'b0, arrive_gntd} + {1'b0, arrive_gntn};

      // grants issued and not yet left the bank, and not yet at the destination
      reg [5:0] in_bank_q;
      reg [5:0] on_way_q;
      reg [2:0] issued_q;
      wire [5:0] in_bank_next = in_bank_q + {3'd0, issued} - {4'd0, departed};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          in_bank_q <= 6'd0;
          on_way_q  <= 6'd0;
          issued_q  <= 3'd0;
        end else begin
          in_bank_q <= in_bank_next;
          on_way_q  <= on_way_q + {3'd0, issued} - {4'd0, arrived};
          issued_q  <= issued;
        end
      end

      // a grant leaves only once issued, at the earliest in the cycle of its issue, and at most
      // eight are out per destination
      always @(*) begin
        if (!first_cycle) begin
          assume ({4'd0, departed} <= in_bank_q + {3'd0, issued});
          assume (in_bank_next <= 6'd8);
        end
      end

      // snoop buffer of this destination
      wire snp_arrive = dst_snp_valid[c*4];
      wire snp_leave = snp_free[c] && snp_buffered_q[c] != 2'd0;
      assign dst_snp_credit[c*4+:4] = {3'd0, snp_leave};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) snp_buffered_q[c] <= 2'd0;
        else snp_buffered_q[c] <= snp_buffered_q[c] + {1'b0, snp_arrive} - {1'b0, snp_leave};
      end

      // A snoop reaches the destination after every grant issued to it up to the cycle the
      // snoop left, which is two cycles before it arrives.
      wire [5:0] earlier_on_way = on_way_q - {3'd0, issued_q};
      wire [1:0] crossbar_stage = {
        1'b0, u_xbar.gen_bank[0].gntd_valid_q[c] && u_xbar.gen_bank[0].gntd_q[0]
      } + {1'b0, u_xbar.gen_bank[0].gntn_valid_q[c]};

      always @(posedge clk) begin
        if (rst_n && !first_cycle) begin
          snoop_after_grants : assert (!snp_arrive || earlier_on_way == 6'd0);
          grant_count_matches : assert (u_snoop.gnt_out_q[c] == in_bank_q[3:0]);
          grants_on_crossbar : assert (on_way_q == in_bank_q + {4'd0, crossbar_stage});
          snoop_leaves_after_grants : assert (!(bk_snp_valid && bk_snp_targets[c]) || in_bank_q == 6'd0);
        end
      end
    end
  endgenerate

endmodule
