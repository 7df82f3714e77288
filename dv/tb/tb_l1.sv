// The core number is a port, not a parameter, so that Verilator compiles one model for all eight
// cores.
module tb_l1 (
    input  int           core_id,
    input  logic         clk,
    input  logic         rst_n,
    output logic         req_valid,
    input  logic         req_ready,
    output logic [  3:0] req_opcode,
    output logic [ 47:0] req_addr,
    output logic [  3:0] req_amo_op,
    output logic         req_amo_size,
    output logic         req_two_beats,
    output logic [255:0] req_data,
    output logic [ 31:0] req_mask,
    output logic         req_poison,
    output logic         req_last,
    input  logic         snp_valid,
    output logic         snp_ready,
    input  logic         snp_opcode,
    input  logic [ 41:0] snp_line,
    output logic         srsp_valid,
    input  logic         srsp_ready,
    output logic [ 41:0] srsp_line,
    output logic         srsp_state,
    output logic         srsp_has_data,
    output logic [255:0] srsp_data,
    output logic         srsp_poison,
    output logic         srsp_last,
    input  logic         gnt_valid,
    output logic         gnt_ready,
    input  logic [ 41:0] gnt_line,
    input  logic [  3:0] gnt_opcode,
    input  logic [  1:0] gnt_state,
    input  logic         gnt_has_data,
    input  logic         gnt_error,
    input  logic [255:0] gnt_data,
    input  logic         gnt_poison,
    input  logic         gnt_last,
    output logic         ack_valid,
    input  logic         ack_ready,
    output logic [ 41:0] ack_line,
    output logic         busy
);

  import tb_pkg::*;

  tb_l1_model model = new;

  function automatic void drive_request();
    tb_l1_model::message_t message;
    if (model.send_queue.size() == 0) begin
      req_valid <= 1'b0;
      return;
    end
    message = model.send_queue[0];
    req_valid <= 1'b1;
    req_opcode <= message.opcode;
    req_addr <= message.addr;
    req_amo_op <= message.amo_op;
    req_amo_size <= message.amo_size;
    req_two_beats <= message.two_beats;
    req_last <= !message.beats || model.send_beat;
    if (message.beats) begin
      req_data   <= message.data[256*model.send_beat+:256];
      req_mask   <= message.mask[32*model.send_beat+:32];
      req_poison <= message.poison[model.send_beat];
    end else begin
      req_data   <= message.data[256*message.addr[5]+:256];
      req_mask   <= message.mask[32*message.addr[5]+:32];
      req_poison <= message.poison[message.addr[5]];
    end
  endfunction

  function automatic void drive_response();
    tb_l1_model::response_t response;
    if (model.response_queue.size() == 0) begin
      srsp_valid <= 1'b0;
      return;
    end
    response = model.response_queue[0];
    srsp_valid <= 1'b1;
    srsp_line <= response.line;
    srsp_state <= response.state;
    srsp_has_data <= response.has_data;
    srsp_data <= response.data[256*model.response_beat+:256];
    srsp_poison <= response.poison[model.response_beat];
    srsp_last <= !response.has_data || model.response_beat;
  endfunction

  // hierarchical accessors for tests
  function automatic bit line_requested(input logic [41:0] line);
    return model.pending.exists(line);
  endfunction

  function automatic void set_ack_due(input longint due);
    foreach (model.ack_queue[index]) model.ack_queue[index].due = due;
  endfunction

  function automatic void report();
    model.report();
  endfunction

  function automatic void dump();
    model.dump();
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.core_id = core_id;
      model.reset_model();
      req_valid <= 1'b0;
      req_opcode <= '0;
      req_addr <= '0;
      req_amo_op <= '0;
      req_amo_size <= 1'b0;
      req_two_beats <= 1'b0;
      req_data <= '0;
      req_mask <= '0;
      req_poison <= 1'b0;
      req_last <= 1'b0;
      snp_ready <= 1'b0;
      srsp_valid <= 1'b0;
      srsp_line <= '0;
      srsp_state <= 1'b0;
      srsp_has_data <= 1'b0;
      srsp_data <= '0;
      srsp_poison <= 1'b0;
      srsp_last <= 1'b0;
      gnt_ready <= 1'b0;
      ack_valid <= 1'b0;
      ack_line <= '0;
      busy <= 1'b0;
    end else begin
      // request beats sent
      if (req_valid && req_ready) begin
        if (req_last) begin
          void'(model.send_queue.pop_front());
          model.send_beat = 1'b0;
        end else begin
          model.send_beat = 1'b1;
        end
      end

      // grant beats
      if (gnt_valid && gnt_ready) begin
        if (!gnt_has_data) begin
          if (model.grant_beat) model.error({gnt_line, 6'd0}, "grant without data inside a two-beat grant");
          model.grant_beat = 1'b0;
          model.take_grant(gnt_line, gnt_opcode, gnt_state, gnt_has_data, gnt_error, '0, '0);
        end else if (!model.grant_beat) begin
          if (gnt_last) model.error({gnt_line, 6'd0}, "last set on beat 0 of a grant with data");
          model.grant_beat = 1'b1;
          model.grant_data0 = gnt_data;
          model.grant_poison0 = gnt_poison;
          model.grant_line0 = gnt_line;
          model.grant_opcode0 = gnt_opcode;
        end else begin
          if (!gnt_last) model.error({gnt_line, 6'd0}, "last missing on beat 1 of a grant");
          if (gnt_line != model.grant_line0 || gnt_opcode != model.grant_opcode0)
            model.error({gnt_line, 6'd0}, "grant header changed between beats");
          model.grant_beat = 1'b0;
          model.take_grant(gnt_line, gnt_opcode, gnt_state, gnt_has_data, gnt_error,
                           {gnt_data, model.grant_data0}, {gnt_poison, model.grant_poison0});
        end
      end

      // snoops after grants, so a snoop that overtakes an acknowledgement is seen
      if (snp_valid && snp_ready) model.take_snoop(snp_line, snp_opcode);

      if (srsp_valid && srsp_ready) begin
        if (srsp_last) begin
          void'(model.response_queue.pop_front());
          model.response_beat = 1'b0;
        end else begin
          model.response_beat = 1'b1;
        end
      end

      if (ack_valid && ack_ready) void'(model.ack_queue.pop_front());

      // stimulus
      if (cmd_queue[core_id].size() > 0) begin
        if (model.execute(cmd_queue[core_id][0])) void'(cmd_queue[core_id].pop_front());
      end else if (random_on[core_id] && model.chance(issue_pct[core_id])) begin
        model.random_command();
      end

      // outputs for the next cycle
      drive_request();
      drive_response();
      if (model.ack_queue.size() > 0 && model.ack_queue[0].due <= cycle) begin
        ack_valid <= 1'b1;
        ack_line  <= model.ack_queue[0].line;
      end else begin
        ack_valid <= 1'b0;
      end
      snp_ready <= model.chance(snoop_ready_pct[core_id]);
      gnt_ready <= !grant_hold[core_id] && model.chance(grant_ready_pct[core_id]);
      busy <= model.pending.size() != 0 || model.send_queue.size() != 0 ||
          model.response_queue.size() != 0 || model.ack_queue.size() != 0 ||
          cmd_queue[core_id].size() != 0 || model.grant_beat;
    end
  end

endmodule
