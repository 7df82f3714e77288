// stands in for yl2_bank, so it must never be compiled together with rtl/bank
module yl2_bank #(
    parameter SETS    = 512,
    parameter BANK    = 0,
    parameter PART_EN = 1,
    parameter AMO_EN  = 1
) (
    input                clk,
    input                rst_n,
    input                xb_req_valid,
    input        [ 61:0] xb_req_hdr,
    input        [255:0] xb_req_data,
    input        [ 31:0] xb_req_mask,
    input                xb_req_poison,
    input                xb_req_last,
    input                xb_evict_valid,
    input        [ 61:0] xb_evict_hdr,
    input        [255:0] xb_evict_data,
    input                xb_evict_poison,
    input                xb_evict_last,
    input                xb_srsp_valid,
    input        [ 46:0] xb_srsp_hdr,
    input        [255:0] xb_srsp_data,
    input                xb_srsp_poison,
    input                xb_srsp_last,
    input        [  7:0] xb_snp_credit,
    input        [  8:0] xb_gntd_credit,
    input        [  8:0] xb_gntn_credit,
    output logic [  8:0] bk_req_credit,
    output logic [  7:0] bk_evict_credit,
    output logic         bk_snp_valid,
    output logic [  7:0] bk_snp_targets,
    output logic [ 42:0] bk_snp_hdr,
    output logic         bk_gntd_valid,
    output logic [ 52:0] bk_gntd_hdr,
    output logic [255:0] bk_gntd_data,
    output logic         bk_gntd_poison,
    output logic         bk_gntd_last,
    output logic         bk_gntn_valid,
    output logic [ 52:0] bk_gntn_hdr,
    output logic         bk_init_done,
    output logic [  5:0] bk_mshr_busy,
    input        [ 17:0] cfg_class_of_src,
    input        [ 63:0] cfg_way_mask,
    output logic         bk_err_valid,
    output logic         bk_err_lost,
    output logic [ 47:0] bk_err_lost_addr,
    output logic [  3:0] bk_err_kind,
    output logic [ 47:0] bk_err_addr,
    output logic [  3:0] bk_err_way,
    output logic [  7:0] bk_err_syndrome,
    output logic         bk_err_beat,
    input                cs_mnt_valid,
    output logic         bk_mnt_ready,
    input        [  2:0] cs_mnt_op,
    input                cs_mnt_by_way,
    input        [ 47:0] cs_mnt_addr,
    input        [$clog2(SETS)-1:0] cs_mnt_set,
    input        [  3:0] cs_mnt_way,
    output logic         bk_mnt_done,
    input                cs_flush_start,
    output logic         bk_flush_done,
    input                cs_scrub_tick,
    output logic [ 44:0] bk_event,
    output logic [  4:0] m_axi_awid,
    output logic [ 47:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic         m_axi_awvalid,
    input                m_axi_awready,
    output logic [255:0] m_axi_wdata,
    output logic [ 31:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wuser,
    output logic         m_axi_wvalid,
    input                m_axi_wready,
    input        [  4:0] m_axi_bid,
    input        [  1:0] m_axi_bresp,
    input                m_axi_bvalid,
    output logic         m_axi_bready,
    output logic [  4:0] m_axi_arid,
    output logic [ 47:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic [  3:0] m_axi_arcache,
    output logic [  2:0] m_axi_arprot,
    output logic         m_axi_arvalid,
    input                m_axi_arready,
    input        [  4:0] m_axi_rid,
    input        [255:0] m_axi_rdata,
    input        [  1:0] m_axi_rresp,
    input                m_axi_rlast,
    input                m_axi_ruser,
    input                m_axi_rvalid,
    output logic         m_axi_rready
);

  import tb_fabric_pkg::*;

  localparam int LINE_POOL = 6;

  int id;
  int init_left;
  int req_slots[SRCS];
  int evict_slots[CORES];
  longint req_release[SRCS][$];
  longint evict_release[CORES][$];
  int snp_credit[CORES];
  int gntd_credit[SRCS];
  int gntn_credit[SRCS];
  int req_owner;
  int evict_owner;
  int srsp_owner;
  bit gntd_mid;
  int gntd_dest;
  gnt_t gntd_current;
  bit cmd_gntd;
  bit gntd_busy;

  initial begin
    string path;
    path = $sformatf("%m");
    id   = 0;
    for (int i = 0; i + 9 < path.len(); i++) begin
      if (path.substr(i, i + 8) == "gen_bank[") id = int'(path[i+9]) - int'("0");
    end
  end

  assign bk_mshr_busy = mshr_busy[id];
  assign bk_err_valid = 1'b0;
  assign bk_err_lost = 1'b0;
  assign bk_err_lost_addr = '0;
  assign bk_err_kind = '0;
  assign bk_err_addr = '0;
  assign bk_err_way = '0;
  assign bk_err_syndrome = '0;
  assign {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
          m_axi_awprot, m_axi_awvalid, m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_wuser,
          m_axi_wvalid, m_axi_bready, m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize,
          m_axi_arburst, m_axi_arcache, m_axi_arprot, m_axi_arvalid, m_axi_rready} = '0;

  function automatic logic [41:0] pick_line();
    return (42'($urandom_range(LINE_POOL - 1)) << 2) | 42'(id);
  endfunction

  function automatic logic [52:0] gnt_hdr(gnt_t g, int dest);
    logic [52:0] h;
    h = '0;
    h[41:0] = g.line;
    h[45:42] = g.opcode;
    h[47:46] = g.state;
    h[48] = g.error;
    h[52:49] = 4'(dest);
    return h;
  endfunction

  function automatic gnt_t random_gnt(logic [41:0] line, logic [3:0] opcode, logic [1:0] state);
    gnt_t g;
    g.line   = line;
    g.opcode = opcode;
    g.state  = state;
    g.error  = ($urandom_range(15) == 0);
    for (int beat = 0; beat < 2; beat++) begin
      for (int w = 0; w < 8; w++) g.data[beat][32*w+:32] = $urandom;
      g.poison[beat] = ($urandom_range(7) == 0);
    end
    return g;
  endfunction

  // a grant of S or E is owed an acknowledgement
  function automatic void note_pending(gnt_t g, int dest);
    pending_t p;
    if (dest < CORES && (g.state == 2'd1 || g.state == 2'd2)) begin
      p.line = g.line;
      p.sent = cycle;
      p.delivered = 1'b0;
      pending[dest].push_back(p);
    end
  endfunction

  task automatic send_gntd_first(gnt_t g, int dest);
    bk_gntd_valid  <= 1'b1;
    bk_gntd_hdr    <= gnt_hdr(g, dest);
    bk_gntd_data   <= g.data[0];
    bk_gntd_poison <= g.poison[0];
    bk_gntd_last   <= 1'b0;
    gntd_credit[dest]--;
    exp_gntd[id][dest].push_back(g);
    note_pending(g, dest);
    gntd_mid = 1;
    gntd_dest = dest;
    gntd_current = g;
  endtask

  task automatic send_gntn(gnt_t g, int dest);
    bk_gntn_valid <= 1'b1;
    bk_gntn_hdr   <= gnt_hdr(g, dest);
    gntn_credit[dest]--;
    exp_gntn[id][dest].push_back(g);
    note_pending(g, dest);
  endtask

  task automatic send_snp(logic [7:0] targets, logic [41:0] line, logic opcode);
    snp_t s;
    bk_snp_valid   <= 1'b1;
    bk_snp_targets <= targets;
    bk_snp_hdr     <= {opcode, line};
    s.line   = line;
    s.opcode = opcode;
    s.sent   = cycle;
    for (int c = 0; c < CORES; c++) begin
      if (targets[c]) begin
        snp_credit[c]--;
        exp_snp[id][c].push_back(s);
      end
    end
  endtask

  function automatic logic [7:0] snoop_ready_targets();
    logic [7:0] ready;
    for (int c = 0; c < CORES; c++) ready[c] = (snp_credit[c] > 0) && !(gntd_mid && gntd_dest == c);
    return ready;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_req_credit   <= '0;
      bk_evict_credit <= '0;
      bk_snp_valid    <= 1'b0;
      bk_gntd_valid   <= 1'b0;
      bk_gntn_valid   <= 1'b0;
      bk_init_done    <= 1'b0;
      init_left = 1 + $urandom_range(init_cycles_max);
      for (int s = 0; s < SRCS; s++) begin
        req_slots[s] = 0;
        req_release[s].delete();
        gntd_credit[s] = GNTD_SLOTS;
        gntn_credit[s] = GNTN_SLOTS;
      end
      for (int c = 0; c < CORES; c++) begin
        evict_slots[c] = 0;
        evict_release[c].delete();
        snp_credit[c] = SNP_SLOTS;
      end
      req_owner = -1;
      evict_owner = -1;
      srsp_owner = -1;
      gntd_mid = 0;
      cmd_gntd = 0;
    end else begin
      bk_req_credit   <= '0;
      bk_evict_credit <= '0;
      bk_snp_valid    <= 1'b0;
      bk_gntd_valid   <= 1'b0;
      bk_gntn_valid   <= 1'b0;

      if (!bk_init_done) begin
        init_left--;
        if (init_left == 0) bk_init_done <= 1'b1;
        if (xb_req_valid || xb_evict_valid || xb_srsp_valid)
          fail($sformatf("bank %0d got a beat before init", id));
      end

      // request lane
      if (xb_req_valid) begin
        int src;
        req_beat_t e;
        src = int'(xb_req_hdr[61:58]);
        count_req_beats++;
        if (xb_req_hdr[7:6] != 2'(id))
          fail($sformatf("bank %0d got request for bank %0d", id, xb_req_hdr[7:6]));
        if (src >= SRCS) begin
          fail($sformatf("bank %0d request with source %0d", id, src));
        end else begin
          if (req_owner >= 0 && src != req_owner)
            fail($sformatf(
                 "bank %0d request beat of %0d inside a message of %0d", id, src, req_owner));
          if (req_owner < 0) begin
            req_slots[src]++;
            if (req_slots[src] > REQ_SLOTS)
              fail($sformatf("bank %0d request slots of %0d overflow", id, src));
            req_release[src].push_back(cycle + 1 + longint'($urandom_range(slot_hold_max)));
          end
          req_owner = xb_req_last ? -1 : src;
          if (xb_req_hdr[51:48] == 4'd8) begin
            logic [41:0] line;
            int found;
            line = xb_req_hdr[47:6];
            found = -1;
            count_pf_beats++;
            foreach (exp_pf[src][i]) if (found < 0 && exp_pf[src][i].hdr[47:6] == line) found = i;
            if (pf_forbidden[src].exists(line))
              fail($sformatf("bank %0d got a prefetch of %0d for %h that was withdrawn and dropped",
                             id, src, line));
            else if (found < 0)
              fail($sformatf("bank %0d unexpected prefetch of %0d for %h", id, src, line));
            else if (exp_pf[src][found] != {xb_req_hdr, xb_req_data, xb_req_mask, xb_req_poison, xb_req_last})
              fail($sformatf("bank %0d prefetch of %0d: expected hdr %h, got hdr %h data or mask %0d",
                             id, src, exp_pf[src][found].hdr, xb_req_hdr,
                             xb_req_data != 0 || xb_req_mask != 0));
            if (found >= 0) exp_pf[src].delete(found);
            pf_seen_at[src][line] = cycle;
          end else if (exp_req[src][id].size() == 0) begin
            fail($sformatf("bank %0d unexpected request beat from %0d", id, src));
          end else begin
            e = exp_req[src][id].pop_front();
            if (!req_seen_at[src].exists(xb_req_hdr[47:0])) req_seen_at[src][xb_req_hdr[47:0]] = cycle;
            if (e != {xb_req_hdr, xb_req_data, xb_req_mask, xb_req_poison, xb_req_last})
              fail($sformatf(
                   "bank %0d request beat from %0d: expected hdr %h last %b, got hdr %h last %b",
                   id,
                   src,
                   e.hdr,
                   e.last,
                   xb_req_hdr,
                   xb_req_last
                   ));
          end
        end
      end

      // eviction lane
      if (xb_evict_valid) begin
        int src;
        req_beat_t e;
        src = int'(xb_evict_hdr[61:58]);
        count_evict_beats++;
        if (xb_evict_hdr[7:6] != 2'(id))
          fail($sformatf("bank %0d got eviction for bank %0d", id, xb_evict_hdr[7:6]));
        if (src >= CORES) begin
          fail($sformatf("bank %0d eviction with source %0d", id, src));
        end else begin
          if (evict_owner >= 0 && src != evict_owner)
            fail($sformatf(
                 "bank %0d eviction beat of %0d inside a message of %0d", id, src, evict_owner));
          if (evict_owner < 0) begin
            evict_slots[src]++;
            if (evict_slots[src] > EVICT_SLOTS)
              fail($sformatf("bank %0d eviction slots of %0d overflow", id, src));
            evict_release[src].push_back(cycle + 1 + longint'($urandom_range(slot_hold_max)));
          end
          evict_owner = xb_evict_last ? -1 : src;
          if (exp_evict[src][id].size() == 0) begin
            fail($sformatf("bank %0d unexpected eviction beat from %0d", id, src));
          end else begin
            e = exp_evict[src][id].pop_front();
            if ({e.hdr, e.data, e.poison, e.last} != {xb_evict_hdr, xb_evict_data, xb_evict_poison, xb_evict_last})
              fail($sformatf(
                   "bank %0d eviction beat from %0d: expected hdr %h, got %h",
                   id,
                   src,
                   e.hdr,
                   xb_evict_hdr
                   ));
          end
        end
      end

      // snoop response lane
      if (xb_srsp_valid) begin
        int src;
        srsp_beat_t e;
        src = int'(xb_srsp_hdr[46:44]);
        count_srsp_beats++;
        if (xb_srsp_hdr[1:0] != 2'(id))
          fail($sformatf("bank %0d got snoop response for bank %0d", id, xb_srsp_hdr[1:0]));
        if (srsp_owner >= 0 && src != srsp_owner)
          fail($sformatf(
               "bank %0d snoop response beat of %0d inside a message of %0d", id, src, srsp_owner));
        srsp_owner = xb_srsp_last ? -1 : src;
        if (exp_srsp[src][id].size() == 0) begin
          fail($sformatf("bank %0d unexpected snoop response from %0d", id, src));
        end else begin
          e = exp_srsp[src][id].pop_front();
          if (e != {xb_srsp_hdr, xb_srsp_data, xb_srsp_poison, xb_srsp_last})
            fail($sformatf(
                 "bank %0d snoop response from %0d: expected hdr %h, got %h",
                 id,
                 src,
                 e.hdr,
                 xb_srsp_hdr
                 ));
        end
      end

      // credits coming back
      for (int c = 0; c < CORES; c++) begin
        if (xb_snp_credit[c]) begin
          snp_credit[c]++;
          if (snp_credit[c] > SNP_SLOTS)
            fail($sformatf("bank %0d snoop credit of core %0d over the limit", id, c));
        end
      end
      for (int d = 0; d < SRCS; d++) begin
        if (xb_gntd_credit[d]) begin
          gntd_credit[d]++;
          if (gntd_credit[d] > GNTD_SLOTS)
            fail($sformatf("bank %0d grant data credit of %0d over the limit", id, d));
        end
        if (xb_gntn_credit[d]) begin
          gntn_credit[d]++;
          if (gntn_credit[d] > GNTN_SLOTS)
            fail($sformatf("bank %0d grant credit of %0d over the limit", id, d));
        end
      end

      // input slots freed
      for (int s = 0; s < SRCS; s++) begin
        if (req_release[s].size() != 0 && req_release[s][0] <= cycle) begin
          void'(req_release[s].pop_front());
          req_slots[s]--;
          bk_req_credit[s] <= 1'b1;
        end
      end
      for (int c = 0; c < CORES; c++) begin
        if (evict_release[c].size() != 0 && evict_release[c][0] <= cycle) begin
          void'(evict_release[c].pop_front());
          evict_slots[c]--;
          bk_evict_credit[c] <= 1'b1;
        end
      end

      // second beat of a grant with data, sometimes after a gap
      gntd_busy = gntd_mid;
      if (gntd_mid && $urandom_range(4) != 0) begin
        bk_gntd_valid  <= 1'b1;
        bk_gntd_hdr    <= gnt_hdr(gntd_current, gntd_dest);
        bk_gntd_data   <= gntd_current.data[1];
        bk_gntd_poison <= gntd_current.poison[1];
        bk_gntd_last   <= 1'b1;
        gntd_mid = 0;
        cmd_gntd = 0;
      end

      // directed responses in order, random ones otherwise
      if (bk_init_done && cmds[id].size() != 0) begin
        cmd_t cmd;
        cmd = cmds[id][0];
        if (!cmd_gntd) begin
          case (cmd.kind)
            CMD_GNTD: begin
              if (!gntd_busy && gntd_credit[cmd.dest] > 0) begin
                send_gntd_first(random_gnt(cmd.line, cmd.opcode, cmd.state), int'(cmd.dest));
                cmd_gntd = 1;
                void'(cmds[id].pop_front());
              end
            end
            CMD_GNTN: begin
              if (gntn_credit[cmd.dest] > 0) begin
                send_gntn(random_gnt(cmd.line, cmd.opcode, cmd.state), int'(cmd.dest));
                void'(cmds[id].pop_front());
              end
            end
            default: begin
              if ((snoop_ready_targets() & cmd.targets) == cmd.targets) begin
                send_snp(cmd.targets, cmd.line, cmd.snp_opcode);
                void'(cmds[id].pop_front());
              end
            end
          endcase
        end
      end else if (bk_init_done && bank_random) begin
        int dest;
        logic [7:0] targets;
        if (!gntd_busy && $urandom_range(99) < bank_send_pct) begin
          dest = $urandom_range(CORES - 1);
          if (gntd_credit[dest] > 0)
            send_gntd_first(random_gnt(pick_line(), 4'($urandom_range(7)), 2'($urandom_range(2))),
                            dest);
        end
        if ($urandom_range(99) < bank_send_pct) begin
          dest = $urandom_range(CORES - 1);
          if (gntn_credit[dest] > 0)
            send_gntn(random_gnt(pick_line(), 4'($urandom_range(7)), 2'($urandom_range(2))), dest);
        end
        if ($urandom_range(99) < bank_send_pct) begin
          targets = 8'($urandom) & snoop_ready_targets();
          if (targets != 0) send_snp(targets, pick_line(), 1'($urandom_range(1)));
        end
      end

      // idle status for the end of a run
      bank_quiet[id] = !gntd_mid;
      for (int s = 0; s < SRCS; s++) begin
        if (req_slots[s] != 0 || gntd_credit[s] != GNTD_SLOTS || gntn_credit[s] != GNTN_SLOTS)
          bank_quiet[id] = 0;
      end
      for (int c = 0; c < CORES; c++) begin
        if (evict_slots[c] != 0 || snp_credit[c] != SNP_SLOTS) bank_quiet[id] = 0;
      end
    end
  end

  // register side idle
  assign bk_err_beat   = 1'b0;
  assign bk_mnt_ready  = 1'b0;
  assign bk_mnt_done   = 1'b0;
  assign bk_flush_done = 1'b0;
  assign bk_event      = '0;

endmodule
