module yl2_mem_sva #(
    parameter int ENTRIES = 32,
    parameter int SLOTS   = 16,
    parameter int SLOT_W  = 4,
    parameter int LINE_W  = 42,
    parameter int WB_W    = 5,
    parameter int ID_W    = 5,
    parameter int ADDR_W  = 48
) (
    input logic               clk,
    input logic               rst_n,
    input logic               mm_wb_avail,
    input logic               tp_wb_alloc_t3,
    input logic               ms_wb_release_valid,
    input logic [   WB_W-1:0] ms_wb_release_idx,
    input logic               dt_wb_valid,
    input logic [   WB_W-1:0] dt_wb_idx,
    input logic               sn_wb_valid,
    input logic [   WB_W-1:0] sn_wb_idx,
    input logic               ms_rd_valid,
    input logic               mm_rd_ready,
    input logic [   ID_W-1:0] ms_rd_id,
    input logic [ LINE_W-1:0] ms_rd_line,
    input logic [ ADDR_W-1:0] m_axi_awaddr,
    input logic [   ID_W-1:0] m_axi_awid,
    input logic               m_axi_awvalid,
    input logic               m_axi_awready,
    input logic [      255:0] m_axi_wdata,
    input logic               m_axi_wlast,
    input logic               m_axi_wuser,
    input logic               m_axi_wvalid,
    input logic               m_axi_wready,
    input logic [   ID_W-1:0] m_axi_bid,
    input logic               m_axi_bvalid,
    input logic               m_axi_bready,
    input logic [ ADDR_W-1:0] m_axi_araddr,
    input logic [   ID_W-1:0] m_axi_arid,
    input logic               m_axi_arvalid,
    input logic               m_axi_arready,
    input logic               m_axi_rvalid,
    input logic               m_axi_rready,
    input logic               r_valid_q,
    input logic               r_direct_q,
    input logic [   ID_W-1:0] r_id_q,
    input logic               r_beat_q,
    input logic               store_out_q,
    input logic [        2:0] credits_q,
    input logic [(1<<ID_W)-1:0] held0,
    input logic [(1<<ID_W)-1:0] held1,
    input logic [(1<<ID_W)-1:0] released,
    input logic               store_first,
    input logic               w_space,
    input logic               fwd_out_q,
    input logic               w_inflight_q,
    input logic [        2:0] w_count,
    input logic               w_order_full,
    input logic               w_order_valid,
    input logic [   WB_W-1:0] w_order_idx,
    input logic               w_read,
    input logic               w_beat_q,
    input logic [   WB_W-1:0] w_idx_now,
    input logic               ar_push,
    input logic [ LINE_W-1:0] rq_line,
    input logic               wr_start,
    input logic [   WB_W-1:0] write_grant_idx,
    input logic [ENTRIES-1:0] source,
    input logic [ENTRIES-1:0] wb_valid,
    input logic [ENTRIES-1:0] wb_array,
    input logic [ENTRIES-1:0] wb_wait,
    input logic [ENTRIES-1:0] wb_issued,
    input logic [ENTRIES-1:0] wb_done,
    input logic [ENTRIES-1:0] b_now,
    input logic [ LINE_W-1:0] wb_line            [ENTRIES],
    input logic [  SLOTS-1:0] slot_valid,
    input logic [   WB_W-1:0] slot_entry         [  SLOTS],
    input logic [ SLOT_W-1:0] free_slot
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // writes of a line still waiting for B, other than the given entry (a B of this cycle has
  // reached the memory before any read pushed now)
  function automatic logic line_write_open(logic [LINE_W-1:0] line, int except);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (entry != except && wb_valid[entry] && wb_issued[entry] && !wb_done[entry] &&
          !b_now[entry] && wb_line[entry] == line)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // inputs from the rest of the bank
  alloc_needs_free_entry :
  assert property (tp_wb_alloc_t3 |-> mm_wb_avail);
  array_beat_to_array_entry :
  assert property (dt_wb_valid |-> wb_valid[dt_wb_idx] && wb_array[dt_wb_idx] &&
                   !wb_issued[dt_wb_idx]);
  snoop_beat_to_open_entry :
  assert property (sn_wb_valid |-> wb_valid[sn_wb_idx] && !wb_issued[sn_wb_idx]);
  release_of_waiting_entry :
  assert property (ms_wb_release_valid |-> wb_valid[ms_wb_release_idx] &&
                   wb_wait[ms_wb_release_idx]);
  read_request_held :
  assert property (ms_rd_valid && !mm_rd_ready |=> ms_rd_valid && $stable(
      ms_rd_id
  ) && $stable(
      ms_rd_line
  ));

  // AXI handshakes
  aw_held :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awid
  ));
  w_held :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ) && $stable(
      m_axi_wuser
  ));
  ar_held :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arid
  ));
  write_id_range :
  assert property (m_axi_awvalid |-> int'(m_axi_awid) < SLOTS);
  b_for_open_write :
  assert property (m_axi_bvalid && m_axi_bready |-> int'(m_axi_bid) < SLOTS &&
                   slot_valid[m_axi_bid[SLOT_W-1:0]] &&
                   wb_valid[slot_entry[m_axi_bid[SLOT_W-1:0]]] &&
                   wb_issued[slot_entry[m_axi_bid[SLOT_W-1:0]]] &&
                   !wb_done[slot_entry[m_axi_bid[SLOT_W-1:0]]]);

  // write slots
  function automatic int slot_count(logic [ENTRIES-1:0] issued_open);
    int count = 0;
    for (int slot = 0; slot < SLOTS; slot++)
    if (slot_valid[slot] && issued_open[slot_entry[slot]]) count++;
    return count;
  endfunction

  slot_taken_when_free :
  assert property (wr_start |-> !slot_valid[free_slot]);
  slot_names_open_write :
  assert property (slot_count(wb_valid & wb_issued & ~wb_done) == $countones(slot_valid));
  open_write_has_slot :
  assert property ($countones(wb_valid & wb_issued & ~wb_done) == $countones(slot_valid));
  r_always_ready :
  assert property (m_axi_rvalid |-> m_axi_rready);

  // buffer rules
  fill_sources_exclusive :
  assert property ($onehot0({r_valid_q && r_direct_q, store_out_q, fwd_out_q}));

  // fill store and the line buffer credits of yl2_data
  fill_credit_range :
  assert property (credits_q <= 3'd4);
  store_place_free :
  assert property (r_valid_q && !r_direct_q |-> !(r_beat_q ? held1[r_id_q] : held0[r_id_q]));
  w_queue_space :
  assert property (w_inflight_q |-> w_count < 4);
  w_order_place :
  assert property (wr_start |-> !w_order_full);
  w_order_head_issued :
  assert property (w_order_valid |-> wb_valid[w_order_idx] && wb_issued[w_order_idx] &&
                   !wb_done[w_order_idx]);
  single_forward_source :
  assert property ($onehot0(source));
  one_write_per_line :
  assert property (wr_start |-> !line_write_open(wb_line[write_grant_idx], int'(write_grant_idx)));
  // W beats are read in AW order
  int unsigned aw_order[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_order.delete();
    end else begin
      if (w_read) begin
        if (aw_order.size() > 0) begin
          w_read_in_aw_order : assert (int'(w_idx_now) == aw_order[0]);
        end else begin
          w_read_of_new_write : assert (wr_start && w_idx_now == write_grant_idx && !w_beat_q);
        end
      end
      if (wr_start) aw_order.push_back(int'(write_grant_idx));
      if (w_read && w_beat_q) void'(aw_order.pop_front());
    end
  end

  // bounded waits under a stream of forwards
  int unsigned w_port_wait;
  int unsigned stored_first_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_port_wait <= 0;
      stored_first_wait <= 0;
    end else begin
      if ((w_order_valid || wr_start) && w_space && !w_read) w_port_wait <= w_port_wait + 1;
      else w_port_wait <= 0;
      if (!(|(held0 & ~released)) || store_first) stored_first_wait <= 0;
      else if (credits_q != 0) stored_first_wait <= stored_first_wait + 1;
    end
  end

  w_read_port_bound :
  assert property (w_port_wait <= 2);
  stored_first_credit_bound :
  assert property (stored_first_wait <= 4);

  no_read_past_write :
  assert property (ar_push |-> !line_write_open(rq_line, -1));

endmodule

bind yl2_mem yl2_mem_sva #(
    .ENTRIES(YL2_WB_ENTRIES),
    .SLOTS  (YL2_WR_SLOTS),
    .SLOT_W (YL2_WR_SLOT_W),
    .LINE_W (YL2_LINE_W),
    .WB_W   (YL2_WB_W),
    .ID_W   (YL2_MEM_ID_W),
    .ADDR_W (YL2_ADDR_W)
) u_mem_sva (
    .w_order_full(u_w_order.full_q),
    .*
);
