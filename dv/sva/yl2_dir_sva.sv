module yl2_dir_sva #(
    parameter SETS = 512
) (
    input clk,
    input rst_n,
    input tp_dir_ren_t0,
    input tp_dir_wen,
    input dir_init_done
);

  int unsigned walk_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_cycles <= 0;
    else if (!dir_init_done) walk_cycles <= walk_cycles + 1;
  end

  a_no_read_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !dir_init_done |-> !tp_dir_ren_t0);
  a_no_write_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !dir_init_done |-> !tp_dir_wen);
  a_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) dir_init_done |=> dir_init_done);
  a_walk_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      dir_init_done
  ) |-> walk_cycles == SETS);

endmodule

bind yl2_dir yl2_dir_sva #(.SETS(SETS)) u_dir_sva (.*);
