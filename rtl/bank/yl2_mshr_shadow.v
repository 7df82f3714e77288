module yl2_mshr_shadow #(
    parameter SETS = 512
) (
    input clk,
    input rst_n,

    input                    push_valid,
    input                    push_live,
    input [             5:0] push_idx,
    input [            41:0] push_line,
    input [            41:0] push_vline,
    input                    push_vcam,
    input [$clog2(SETS)-1:0] push_set,
    input [             3:0] push_way,
    input                    pop_valid,

    input      [            41:0] cam_line_t2,
    input      [$clog2(SETS)-1:0] cam_set_t2,
    output                        cam_hit_t2,
    output                        cam_victim_t2,
    output reg [             5:0] cam_idx_t2,
    output reg [            15:0] set_ways_t2,

    output                    head_live,
    output [             5:0] head_idx,
    output [$clog2(SETS)-1:0] head_set
);

  localparam SW = $clog2(SETS);
  // one place per entry of the tagpipe's completion write queue
  localparam PLACES = 4;
  localparam PLACE_W = 2;

  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PLACES-1:0] sh_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PLACES-1:0] sh_live;
  reg [PLACES-1:0] sh_vcam;
  reg [5:0] sh_idx[0:PLACES-1];
  reg [41:0] sh_line[0:PLACES-1];
  reg [41:0] sh_vline[0:PLACES-1];
  reg [SW-1:0] sh_set[0:PLACES-1];
  reg [3:0] sh_way[0:PLACES-1];
  reg [PLACE_W-1:0] sh_head;
  reg [PLACE_W-1:0] sh_tail;

  // places in queue order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_valid <= {PLACES{1'b0}};
      sh_live  <= {PLACES{1'b0}};
      sh_head  <= {PLACE_W{1'b0}};
      sh_tail  <= {PLACE_W{1'b0}};
    end else begin
      if (pop_valid) begin
        sh_valid[sh_head] <= 1'b0;
        sh_live[sh_head]  <= 1'b0;
        sh_head           <= sh_head + 1'b1;
      end
      if (push_valid) begin
        sh_valid[sh_tail] <= 1'b1;
        sh_live[sh_tail]  <= push_live;
        sh_tail           <= sh_tail + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push_valid) begin
      sh_idx[sh_tail]   <= push_idx;
      sh_line[sh_tail]  <= push_line;
      sh_vline[sh_tail] <= push_vline;
      sh_vcam[sh_tail]  <= push_vcam;
      sh_set[sh_tail]   <= push_set;
      sh_way[sh_tail]   <= push_way;
    end
  end

  // lookup
  reg [PLACES-1:0] line_hit;
  reg [PLACES-1:0] victim_hit;

  always @(*) begin : lookup
    integer p;

    set_ways_t2 = 16'd0;
    cam_idx_t2  = 6'd0;
    for (p = 0; p < PLACES; p = p + 1) begin
      line_hit[p]   = sh_live[p] && sh_line[p] == cam_line_t2;
      victim_hit[p] = sh_live[p] && sh_vcam[p] && sh_vline[p] == cam_line_t2;
      if (line_hit[p] || victim_hit[p]) cam_idx_t2 = cam_idx_t2 | sh_idx[p];
      if (sh_live[p] && sh_set[p] == cam_set_t2) set_ways_t2[sh_way[p]] = 1'b1;
    end
  end

  assign cam_hit_t2    = |(line_hit | victim_hit);
  assign cam_victim_t2 = |victim_hit;

  assign head_live     = sh_live[sh_head];
  assign head_idx      = sh_idx[sh_head];
  assign head_set      = sh_set[sh_head];

endmodule
