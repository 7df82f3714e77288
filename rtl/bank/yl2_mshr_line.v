module yl2_mshr_line #(
    parameter WIDTH = 21
) (
    clk,
    tp_cam_line_t2,
    line_eq,
    vline_eq,
    tp_alloc_valid_t3,
    ms_alloc_idx,
    tp_alloc_line_t3,
    tp_alloc_victim_line_t3,
    f1_idx,
    snp_load,
    snp_gidx,
    snp_alloc,
    rd_direct,
    rd_load,
    rd_gidx,
    dreq_load,
    dreq_gidx,
    gntn_load,
    gntn_gidx,
    cmp_load,
    cmp_gidx,
    fill_hdr_line,
    ms_rd_line,
    ms_snp_line,
    snp_hdr_line,
    dreq_hdr_line,
    gntn_hdr_line,
    ms_cmp_line
);

  // the shared constants are included whole, so most of them are unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "yl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = YL2_MSHR_ENTRIES;

  input clk;

  // cam
  input [WIDTH-1:0] tp_cam_line_t2;
  output reg [N-1:0] line_eq;
  output reg [N-1:0] vline_eq;

  // allocation
  input tp_alloc_valid_t3;
  input [YL2_MSHR_W-1:0] ms_alloc_idx;
  input [WIDTH-1:0] tp_alloc_line_t3;
  input [WIDTH-1:0] tp_alloc_victim_line_t3;

  // entry chosen for each field read
  input [YL2_MSHR_W-1:0] f1_idx;
  input snp_load;
  input [YL2_MSHR_W-1:0] snp_gidx;
  input snp_alloc;
  input rd_direct;
  input rd_load;
  input [YL2_MSHR_W-1:0] rd_gidx;
  input dreq_load;
  input [YL2_MSHR_W-1:0] dreq_gidx;
  input gntn_load;
  input [YL2_MSHR_W-1:0] gntn_gidx;
  input cmp_load;
  input [YL2_MSHR_W-1:0] cmp_gidx;

  // line bits of the chosen entries
  output [WIDTH-1:0] fill_hdr_line;
  output [WIDTH-1:0] ms_rd_line;
  output [WIDTH-1:0] ms_snp_line;
  output [WIDTH-1:0] snp_hdr_line;
  output [WIDTH-1:0] dreq_hdr_line;
  output [WIDTH-1:0] gntn_hdr_line;
  output [WIDTH-1:0] ms_cmp_line;

  // entry fields
  reg [WIDTH-1:0] ent_line [0:N-1];
  reg [WIDTH-1:0] ent_vline[0:N-1];

  always @(posedge clk) begin : entry_fields
    integer e;

    for (e = 0; e < N; e = e + 1) begin
      if (tp_alloc_valid_t3 && ms_alloc_idx == e[YL2_MSHR_W-1:0]) begin
        ent_line[e]  <= tp_alloc_line_t3;
        ent_vline[e] <= tp_alloc_victim_line_t3;
      end
    end
  end

  // cam compare of this slice
  always @(*) begin : cam_compare
    integer e;

    for (e = 0; e < N; e = e + 1) begin
      line_eq[e]  = ent_line[e] == tp_cam_line_t2;
      vline_eq[e] = ent_vline[e] == tp_cam_line_t2;
    end
  end

  assign fill_hdr_line = ent_line[f1_idx];

  // output registers
  reg [WIDTH-1:0] snp_line_q;
  reg [WIDTH-1:0] snp_hdr_line_q;
  reg [WIDTH-1:0] rd_line_q;
  reg [WIDTH-1:0] dreq_hdr_line_q;
  reg [WIDTH-1:0] gntn_hdr_line_q;
  reg [WIDTH-1:0] cmp_line_q;

  always @(posedge clk) begin
    if (snp_load) begin
      snp_line_q <= snp_alloc ? ent_vline[snp_gidx] : ent_line[snp_gidx];
      snp_hdr_line_q <= ent_line[snp_gidx];
    end
    if (rd_direct) rd_line_q <= tp_alloc_line_t3;
    else if (rd_load) rd_line_q <= ent_line[rd_gidx];
    if (dreq_load) dreq_hdr_line_q <= ent_line[dreq_gidx];
    if (gntn_load) gntn_hdr_line_q <= ent_line[gntn_gidx];
    if (cmp_load) cmp_line_q <= ent_line[cmp_gidx];
  end

  assign ms_snp_line = snp_line_q;
  assign snp_hdr_line = snp_hdr_line_q;
  assign ms_rd_line = rd_line_q;
  assign dreq_hdr_line = dreq_hdr_line_q;
  assign gntn_hdr_line = gntn_hdr_line_q;
  assign ms_cmp_line = cmp_line_q;

endmodule
