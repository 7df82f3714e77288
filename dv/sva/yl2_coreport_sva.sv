module yl2_coreport_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         req_valid,
    input logic         req_ready,
    input logic [  3:0] req_opcode,
    input logic [ 47:0] req_addr,
    input logic [  3:0] req_amo_op,
    input logic         req_amo_size,
    input logic         req_two_beats,
    input logic [255:0] req_data,
    input logic [ 31:0] req_mask,
    input logic         req_poison,
    input logic         req_last,
    input logic         snp_valid,
    input logic         snp_ready,
    input logic         snp_opcode,
    input logic [ 41:0] snp_line,
    input logic         srsp_valid,
    input logic         srsp_ready,
    input logic [ 41:0] srsp_line,
    input logic         srsp_state,
    input logic         srsp_has_data,
    input logic [255:0] srsp_data,
    input logic         srsp_poison,
    input logic         srsp_last,
    input logic         gnt_valid,
    input logic         gnt_ready,
    input logic [ 41:0] gnt_line,
    input logic [  3:0] gnt_opcode,
    input logic [  1:0] gnt_state,
    input logic         gnt_has_data,
    input logic         gnt_error,
    input logic [255:0] gnt_data,
    input logic         gnt_poison,
    input logic         gnt_last,
    input logic         ack_valid,
    input logic         ack_ready,
    input logic [ 41:0] ack_line
);

  localparam logic [3:0] OPC_EVICT_DIRTY = 4'd4;
  localparam logic [3:0] OPC_WRITE_UNCACHED = 4'd6;
  localparam logic [3:0] OPC_ATOMIC = 4'd7;

  logic req_second;
  logic srsp_second;
  logic gnt_second;
  logic [41:0] gnt_line_first;
  logic [3:0] gnt_opcode_first;
  logic [1:0] gnt_state_first;

  // beat trackers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_second <= 1'b0;
      srsp_second <= 1'b0;
      gnt_second <= 1'b0;
      gnt_line_first <= '0;
      gnt_opcode_first <= '0;
      gnt_state_first <= '0;
    end else begin
      if (req_valid && req_ready) req_second <= !req_last;
      if (srsp_valid && srsp_ready) srsp_second <= !srsp_last;
      if (gnt_valid && gnt_ready) begin
        gnt_second <= !gnt_last;
        gnt_line_first <= gnt_line;
        gnt_opcode_first <= gnt_opcode;
        gnt_state_first <= gnt_state;
      end
    end
  end

  function automatic bit two_beat_request(input logic [3:0] opcode, input logic two_beats);
    return opcode == OPC_EVICT_DIRTY || (opcode == OPC_WRITE_UNCACHED && two_beats);
  endfunction

  // request channel
  req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid &&
      $stable(
      req_opcode
  ) && $stable(
      req_addr
  ) && $stable(
      req_amo_op
  ) && $stable(
      req_amo_size
  ) && $stable(
      req_two_beats
  ) && $stable(
      req_data
  ) && $stable(
      req_mask
  ) && $stable(
      req_poison
  ) && $stable(
      req_last
  ));

  req_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_ready && !req_last |=>
      req_valid && req_last && $stable(
      req_opcode
  ) && $stable(
      req_addr
  ) && $stable(
      req_amo_op
  ) && $stable(
      req_two_beats
  ));

  req_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_second |->
      req_last == !two_beat_request(
      req_opcode, req_two_beats
  ));

  req_opcode_known :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_opcode <= OPC_ATOMIC);

  // snoop channel
  snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) snp_valid && !snp_ready |=> snp_valid &&
      $stable(
      snp_opcode
  ) && $stable(
      snp_line
  ));

  // snoop response channel
  srsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) srsp_valid && !srsp_ready |=> srsp_valid &&
      $stable(
      srsp_line
  ) && $stable(
      srsp_state
  ) && $stable(
      srsp_has_data
  ) && $stable(
      srsp_data
  ) && $stable(
      srsp_poison
  ) && $stable(
      srsp_last
  ));

  srsp_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n) srsp_valid && srsp_ready && !srsp_last |=>
      srsp_valid && srsp_last && $stable(
      srsp_line
  ) && $stable(
      srsp_has_data
  ));

  srsp_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n) srsp_valid && !srsp_second |->
      srsp_last == !srsp_has_data);

  // grant channel
  gnt_hold :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid && !gnt_ready |=> gnt_valid &&
      $stable(
      gnt_line
  ) && $stable(
      gnt_opcode
  ) && $stable(
      gnt_state
  ) && $stable(
      gnt_has_data
  ) && $stable(
      gnt_error
  ) && $stable(
      gnt_data
  ) && $stable(
      gnt_poison
  ) && $stable(
      gnt_last
  ));

  gnt_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid && !gnt_second |->
      gnt_last == !gnt_has_data);

  gnt_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid && gnt_second |-> gnt_has_data &&
      gnt_last && gnt_line == gnt_line_first && gnt_opcode == gnt_opcode_first &&
      gnt_state == gnt_state_first);

  gnt_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid |-> gnt_state != 2'd3);

  gnt_error_dataless :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid && gnt_error |->
      !gnt_has_data && gnt_state == 2'd0 && gnt_opcode == OPC_ATOMIC);

  // acknowledge channel
  ack_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid && !ack_ready |=> ack_valid &&
      $stable(
      ack_line
  ));

  // A reset that is already low when simulation starts gives the block's
  // synchronized reset no falling edge, so its flops only take their reset
  // values at the first clock edge. The reset checks start after that edge.
  logic reset_edge_seen = 1'b0;
  always_ff @(posedge clk) reset_edge_seen <= !rst_n;

  // nothing is offered to the core in reset
  reset_no_snoop :
  assert property (@(posedge clk) !rst_n && reset_edge_seen |-> !snp_valid);

  reset_no_grant :
  assert property (@(posedge clk) !rst_n && reset_edge_seen |-> !gnt_valid);

  reset_no_request_ready :
  assert property (@(posedge clk) !rst_n && reset_edge_seen |-> !req_ready);

  reset_no_response_ready :
  assert property (@(posedge clk) !rst_n && reset_edge_seen |-> !srsp_ready);

  reset_no_ack_ready :
  assert property (@(posedge clk) !rst_n && reset_edge_seen |-> !ack_ready);

endmodule

bind tb_l1 yl2_coreport_sva u_coreport_sva (.*);
