module tb_fabric #(
    parameter PREF_EN = 1
);

  import tb_fabric_pkg::*;

  `include "yl2_defs.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // core ports
  logic [7:0] core_req_valid;
  logic [7:0] core_req_ready;
  logic [31:0] core_req_opcode;
  logic [383:0] core_req_addr;
  logic [31:0] core_req_amo_op;
  logic [7:0] core_req_amo_size;
  logic [7:0] core_req_two_beats;
  logic [2047:0] core_req_data;
  logic [255:0] core_req_mask;
  logic [7:0] core_req_poison;
  logic [7:0] core_req_last;
  logic [7:0] core_snp_valid;
  logic [7:0] core_snp_ready;
  logic [7:0] core_snp_opcode;
  logic [335:0] core_snp_line;
  logic [7:0] core_srsp_valid;
  logic [7:0] core_srsp_ready;
  logic [335:0] core_srsp_line;
  logic [7:0] core_srsp_state;
  logic [7:0] core_srsp_has_data;
  logic [2047:0] core_srsp_data;
  logic [7:0] core_srsp_poison;
  logic [7:0] core_srsp_last;
  logic [7:0] core_gnt_valid;
  logic [7:0] core_gnt_ready;
  logic [335:0] core_gnt_line;
  logic [31:0] core_gnt_opcode;
  logic [15:0] core_gnt_state;
  logic [7:0] core_gnt_has_data;
  logic [7:0] core_gnt_error;
  logic [2047:0] core_gnt_data;
  logic [7:0] core_gnt_poison;
  logic [7:0] core_gnt_last;
  logic [7:0] core_ack_valid;
  logic [7:0] core_ack_ready;
  logic [335:0] core_ack_line;

  // memory masters, left idle by the bank model
  logic [19:0] m_axi_awid;
  logic [191:0] m_axi_awaddr;
  logic [31:0] m_axi_awlen;
  logic [11:0] m_axi_awsize;
  logic [7:0] m_axi_awburst;
  logic [15:0] m_axi_awcache;
  logic [11:0] m_axi_awprot;
  logic [3:0] m_axi_awvalid;
  logic [1023:0] m_axi_wdata;
  logic [127:0] m_axi_wstrb;
  logic [3:0] m_axi_wlast;
  logic [3:0] m_axi_wuser;
  logic [3:0] m_axi_wvalid;
  logic [3:0] m_axi_bready;
  logic [19:0] m_axi_arid;
  logic [191:0] m_axi_araddr;
  logic [31:0] m_axi_arlen;
  logic [11:0] m_axi_arsize;
  logic [7:0] m_axi_arburst;
  logic [15:0] m_axi_arcache;
  logic [11:0] m_axi_arprot;
  logic [3:0] m_axi_arvalid;
  logic [3:0] m_axi_rready;
  logic [3:0] m_axi_awready = '0;
  logic [3:0] m_axi_wready = '0;
  logic [19:0] m_axi_bid = '0;
  logic [7:0] m_axi_bresp = '0;
  logic [3:0] m_axi_bvalid = '0;
  logic [3:0] m_axi_arready = '0;
  logic [19:0] m_axi_rid = '0;
  logic [1023:0] m_axi_rdata = '0;
  logic [7:0] m_axi_rresp = '0;
  logic [3:0] m_axi_rlast = '0;
  logic [3:0] m_axi_ruser = '0;
  logic [3:0] m_axi_rvalid = '0;

  // I/O slave
  logic [3:0] s_axi_awid = '0;
  logic [47:0] s_axi_awaddr = '0;
  logic [7:0] s_axi_awlen = '0;
  logic [2:0] s_axi_awsize = 3'd5;
  logic [1:0] s_axi_awburst = 2'd1;
  logic s_axi_awvalid = 1'b0;
  logic s_axi_awready;
  logic [255:0] s_axi_wdata = '0;
  logic [31:0] s_axi_wstrb = '1;
  logic s_axi_wlast = 1'b0;
  logic s_axi_wvalid = 1'b0;
  logic s_axi_wready;
  logic [3:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_bready = 1'b0;
  logic [3:0] s_axi_arid = '0;
  logic [47:0] s_axi_araddr = '0;
  logic [7:0] s_axi_arlen = '0;
  logic [2:0] s_axi_arsize = 3'd5;
  logic [1:0] s_axi_arburst = 2'd1;
  logic s_axi_arvalid = 1'b0;
  logic s_axi_arready;
  logic [3:0] s_axi_rid;
  logic [255:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;
  logic s_axi_rready = 1'b0;

  // register port
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [11:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  yl2_top #(
      .PREF_EN(PREF_EN),
      .IOP_EN (0)
  ) u_top (
      .*
  );

  // stimulus knobs
  int req_pct = 40;
  int srsp_pct = 20;
  int gnt_ready_pct[CORES];
  int snp_ready_pct[CORES];
  logic [3:0] bank_mask = 4'hf;
  bit cores_on = 0;
  bit core_random[CORES] = '{default: 1'b1};
  longint se_delivered[CORES];

  // core model state
  typedef struct {
    logic valid;
    logic [3:0] opcode;
    logic [47:0] addr;
    logic [3:0] amo_op;
    logic amo_size;
    logic two_beats;
    logic [255:0] data;
    logic [31:0] mask;
    logic poison;
    logic last;
  } req_shadow_t;

  typedef struct {
    logic valid;
    logic [41:0] line;
    logic state;
    logic has_data;
    logic [255:0] data;
    logic poison;
    logic last;
  } srsp_shadow_t;

  typedef struct packed {
    logic [41:0] line;
    longint due;
  } ack_t;

  // directed requests, each sent once the one before it has gone and its gap has passed
  typedef struct {
    req_shadow_t req;
    int gap;
  } scripted_t;

  scripted_t script[CORES][$];
  int script_wait[CORES] = '{default: 0};

  // the gaps of core 0 count from the cycle in which its port holds no request, because
  // the request buffer ahead of the port can hold a request through a long wait
  wire core0_port_busy = u_top.gen_cport[0].u_cport.core_req_valid;

  req_shadow_t req_now[CORES];
  srsp_shadow_t srsp_now[CORES];
  logic ack_valid_now[CORES];
  logic [41:0] ack_line_now[CORES];
  ack_t ack_queue[CORES][$];
  bit gnt_mid[CORES];
  int gnt_bank[CORES];

  function automatic logic [255:0] random_beat();
    logic [255:0] d;
    for (int w = 0; w < 8; w++) d[32*w+:32] = $urandom;
    return d;
  endfunction

  function automatic logic [47:0] random_addr();
    logic [47:0] a;
    int bank;
    a = {16'($urandom), 32'($urandom)};
    do bank = $urandom_range(3); while (!bank_mask[bank]);
    a[7:6] = 2'(bank);
    return a;
  endfunction

  // request header as the request lane carries it
  function automatic logic [61:0] req_hdr(int c, req_shadow_t r);
    logic [61:0] h;
    h = '0;
    h[YL2_REQ_ADDR_LSB+:48] = r.addr;
    h[YL2_REQ_OPC_LSB+:4] = r.opcode;
    h[YL2_REQ_AMO_LSB+:4] = r.amo_op;
    h[YL2_REQ_SIZE64_BIT] = r.amo_size;
    h[YL2_REQ_TWO_BEATS_BIT] = r.two_beats;
    h[YL2_REQ_SRC_LSB+:4] = 4'(c);
    return h;
  endfunction

  function automatic logic [46:0] srsp_hdr(int c, srsp_shadow_t r);
    logic [46:0] h;
    h = '0;
    h[YL2_RSP_LINE_LSB+:42] = r.line;
    h[YL2_RSP_STATE_BIT] = r.state;
    h[YL2_RSP_DATA_BIT] = r.has_data;
    h[YL2_RSP_SRC_LSB+:3] = 3'(c);
    return h;
  endfunction

  function automatic void note_delivered(int c, logic [41:0] line);
    bit   found = 0;
    ack_t a;
    foreach (pending[c][i]) begin
      if (!found && pending[c][i].line == line && !pending[c][i].delivered) begin
        pending[c][i].delivered = 1'b1;
        found = 1;
      end
    end
    if (!found) fail($sformatf("core %0d got an S or E grant for %h that no bank sent", c, line));
    a.line = line;
    a.due  = cycle + longint'($urandom_range(ack_delay_max));
    ack_queue[c].push_back(a);
    se_delivered[c]++;
  endfunction

  function automatic void check_grant_beat(int c);
    logic [41:0] line;
    gnt_t e;
    int bank;
    line = core_gnt_line[c*42+:42];
    count_gnt_beats++;
    if (core_gnt_has_data[c]) begin
      bank = gnt_mid[c] ? gnt_bank[c] : int'(line[1:0]);
      if (exp_gntd[bank][c].size() == 0) begin
        fail($sformatf("core %0d unexpected data grant for %h", c, line));
        return;
      end
      e = exp_gntd[bank][c][0];
      if (line != e.line || core_gnt_opcode[c*4+:4] != e.opcode || core_gnt_state[c*2+:2] != e.state ||
          core_gnt_error[c] != e.error || core_gnt_last[c] != gnt_mid[c] ||
          core_gnt_data[c*256+:256] != e.data[gnt_mid[c]] || core_gnt_poison[c] != e.poison[gnt_mid[c]])
        fail($sformatf(
             "core %0d data grant beat %0d: expected line %h state %0d, got line %h state %0d last %b",
             c,
             gnt_mid[c],
             e.line,
             e.state,
             line,
             core_gnt_state[c*2+:2],
             core_gnt_last[c]
             ));
      if (!gnt_mid[c]) begin
        gnt_mid[c] = 1;
        gnt_bank[c] = bank;
        gnt_seen_at[c][line] = cycle;
        if (e.state == 2'd1 || e.state == 2'd2) note_delivered(c, line);
      end else begin
        gnt_mid[c] = 0;
        void'(exp_gntd[bank][c].pop_front());
      end
    end else begin
      bank = int'(line[1:0]);
      if (gnt_mid[c]) fail($sformatf("core %0d dataless grant inside a data grant", c));
      if (exp_gntn[bank][c].size() == 0) begin
        fail($sformatf("core %0d unexpected dataless grant for %h", c, line));
        return;
      end
      e = exp_gntn[bank][c].pop_front();
      if (line != e.line || core_gnt_opcode[c*4+:4] != e.opcode || core_gnt_state[c*2+:2] != e.state ||
          core_gnt_error[c] != e.error || !core_gnt_last[c])
        fail($sformatf(
             "core %0d dataless grant: expected line %h state %0d, got line %h state %0d",
             c,
             e.line,
             e.state,
             line,
             core_gnt_state[c*2+:2]
             ));
      gnt_seen_at[c][line] = cycle;
      if (e.state == 2'd1 || e.state == 2'd2) note_delivered(c, line);
    end
  endfunction

  // a snoop may not pass a grant of S or E that its bank sent earlier and that is not acknowledged
  function automatic void check_snoop(int c);
    logic [41:0] line;
    snp_t e;
    int bank;
    line = core_snp_line[c*42+:42];
    bank = int'(line[1:0]);
    count_snoops++;
    if (exp_snp[bank][c].size() == 0) begin
      fail($sformatf("core %0d unexpected snoop for %h", c, line));
      return;
    end
    e = exp_snp[bank][c].pop_front();
    if (e.line != line || e.opcode != core_snp_opcode[c])
      fail($sformatf(
           "core %0d snoop: expected %h op %0d, got %h op %0d",
           c,
           e.line,
           e.opcode,
           line,
           core_snp_opcode[c]
           ));
    foreach (pending[c][i]) begin
      if (pending[c][i].line == line && pending[c][i].sent <= e.sent) begin
        fail($sformatf(
             "core %0d snoop for %h delivered before the acknowledgement of its grant", c, line));
      end
    end
    snp_seen_at[c][line] = cycle;
  endfunction

  function automatic void note_ack(int c, logic [41:0] line);
    int found = -1;
    foreach (pending[c][i])
    if (found < 0 && pending[c][i].line == line && pending[c][i].delivered) found = i;
    if (found < 0) fail($sformatf("core %0d acknowledged %h with no grant pending", c, line));
    else pending[c].delete(found);
    ack_sent_at[c][line] = cycle;
    count_acks++;
  endfunction

  function automatic void new_request(int c);
    req_shadow_t r;
    r.valid = 1'b1;
    r.opcode = 4'($urandom_range(7));
    r.addr = random_addr();
    r.amo_op = 4'($urandom_range(8));
    r.amo_size = 1'($urandom_range(1));
    r.two_beats = (r.opcode == YL2_OPC_WRITE_UNCACHED) ? 1'($urandom_range(1)) : 1'b0;
    r.data = random_beat();
    r.mask = $urandom;
    r.poison = ($urandom_range(7) == 0);
    r.last = !(r.opcode == YL2_OPC_EVICT_DIRTY || r.two_beats);
    req_now[c] = r;
  endfunction

  function automatic void new_srsp(int c);
    srsp_shadow_t r;
    r.valid = 1'b1;
    r.line = {$urandom, 10'($urandom)};
    r.state = 1'($urandom_range(1));
    r.has_data = 1'($urandom_range(1));
    r.data = random_beat();
    r.poison = ($urandom_range(7) == 0);
    r.last = !r.has_data;
    srsp_now[c] = r;
  endfunction

  // cores
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CORES; c++) begin
        req_now[c].valid  = 1'b0;
        srsp_now[c].valid = 1'b0;
        ack_valid_now[c]  = 1'b0;
        ack_queue[c].delete();
        gnt_mid[c] = 0;
      end
    end else begin
      for (int c = 0; c < CORES; c++) begin
        // request channel
        if (core_req_valid[c] && core_req_ready[c]) begin
          req_beat_t beat;
          int bank;
          bank = int'(req_now[c].addr[7:6]);
          beat.hdr = req_hdr(c, req_now[c]);
          beat.data = req_now[c].data;
          beat.mask = req_now[c].mask;
          beat.poison = req_now[c].poison;
          beat.last = req_now[c].last;
          if (req_now[c].opcode == YL2_OPC_EVICT_CLEAN || req_now[c].opcode == YL2_OPC_EVICT_DIRTY)
            exp_evict[c][bank].push_back(beat);
          else exp_req[c][bank].push_back(beat);
          if (req_now[c].last) begin
            req_now[c].valid = 1'b0;
          end else begin
            req_now[c].data   = random_beat();
            req_now[c].mask   = $urandom;
            req_now[c].poison = ($urandom_range(7) == 0);
            req_now[c].last   = 1'b1;
          end
        end
        if (!req_now[c].valid && script[c].size() != 0) begin
          if (script_wait[c] < script[c][0].gap) begin
            if (c != 0 || !core0_port_busy) script_wait[c]++;
          end else begin
            req_now[c] = script[c].pop_front().req;
            script_wait[c] = 0;
          end
        end else if (!req_now[c].valid && cores_on && core_random[c] && $urandom_range(99) < req_pct) begin
          new_request(c);
        end

        // snoop response channel
        if (core_srsp_valid[c] && core_srsp_ready[c]) begin
          srsp_beat_t beat;
          beat.hdr = srsp_hdr(c, srsp_now[c]);
          beat.data = srsp_now[c].data;
          beat.poison = srsp_now[c].poison;
          beat.last = srsp_now[c].last;
          exp_srsp[c][int'(srsp_now[c].line[1:0])].push_back(beat);
          if (srsp_now[c].last) begin
            srsp_now[c].valid = 1'b0;
          end else begin
            srsp_now[c].data   = random_beat();
            srsp_now[c].poison = ($urandom_range(7) == 0);
            srsp_now[c].last   = 1'b1;
          end
        end
        if (!srsp_now[c].valid && cores_on && $urandom_range(99) < srsp_pct) new_srsp(c);

        // grants, snoops and acknowledgements
        if (core_gnt_valid[c] && core_gnt_ready[c]) check_grant_beat(c);
        if (core_snp_valid[c] && core_snp_ready[c]) check_snoop(c);
        if (ack_valid_now[c] && core_ack_ready[c]) begin
          note_ack(c, ack_line_now[c]);
          ack_valid_now[c] = 1'b0;
        end
        if (!ack_valid_now[c] && !ack_hold[c] && ack_queue[c].size() != 0 && ack_queue[c][0].due <= cycle) begin
          ack_t a;
          a = ack_queue[c].pop_front();
          ack_valid_now[c] = 1'b1;
          ack_line_now[c] = a.line;
        end
      end
    end

    for (int c = 0; c < CORES; c++) begin
      core_req_valid[c] <= req_now[c].valid;
      core_req_opcode[c*4+:4] <= req_now[c].opcode;
      core_req_addr[c*48+:48] <= req_now[c].addr;
      core_req_amo_op[c*4+:4] <= req_now[c].amo_op;
      core_req_amo_size[c] <= req_now[c].amo_size;
      core_req_two_beats[c] <= req_now[c].two_beats;
      core_req_data[c*256+:256] <= req_now[c].data;
      core_req_mask[c*32+:32] <= req_now[c].mask;
      core_req_poison[c] <= req_now[c].poison;
      core_req_last[c] <= req_now[c].last;
      core_srsp_valid[c] <= srsp_now[c].valid;
      core_srsp_line[c*42+:42] <= srsp_now[c].line;
      core_srsp_state[c] <= srsp_now[c].state;
      core_srsp_has_data[c] <= srsp_now[c].has_data;
      core_srsp_data[c*256+:256] <= srsp_now[c].data;
      core_srsp_poison[c] <= srsp_now[c].poison;
      core_srsp_last[c] <= srsp_now[c].last;
      core_gnt_ready[c] <= ($urandom_range(99) < gnt_ready_pct[c]);
      core_snp_ready[c] <= ($urandom_range(99) < snp_ready_pct[c]);
      core_ack_valid[c] <= ack_valid_now[c];
      core_ack_line[c*42+:42] <= ack_line_now[c];
    end
    cycle <= cycle + 1;
  end

  // round robin: a waiting source sees at most one message of every other source first
  int req_passed[BANKS][SRCS];
  int evict_passed[BANKS][CORES];
  bit req_lane_mid[BANKS];
  bit evict_lane_mid[BANKS];
  int max_passed = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        req_lane_mid[b]   = 0;
        evict_lane_mid[b] = 0;
        for (int s = 0; s < SRCS; s++) req_passed[b][s] = 0;
        for (int s = 0; s < CORES; s++) evict_passed[b][s] = 0;
      end
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        int winner;
        winner = -1;
        for (int s = 0; s < SRCS; s++) begin
          if (u_top.u_xbar.src_req_valid[s] && u_top.u_xbar.src_req_ready[s] &&
              u_top.u_xbar.src_req_bank[2*s+:2] == 2'(b)) begin
            winner = s;
          end
        end
        if (winner >= 0) begin
          if (!req_lane_mid[b]) begin
            for (int s = 0; s < SRCS; s++) begin
              if (s != winner && u_top.u_xbar.src_req_valid[s] && u_top.u_xbar.src_req_bank[2*s+:2] == 2'(b)) begin
                req_passed[b][s]++;
                if (req_passed[b][s] > max_passed) max_passed = req_passed[b][s];
                if (req_passed[b][s] > CORES - 1)
                  fail($sformatf(
                       "source %0d passed over %0d times at bank %0d", s, req_passed[b][s], b));
              end
            end
          end
          req_passed[b][winner] = 0;
          req_lane_mid[b] = !u_top.u_xbar.src_req_last[winner];
        end

        winner = -1;
        for (int s = 0; s < CORES; s++) begin
          if (u_top.u_xbar.src_evict_valid[s] && u_top.u_xbar.src_evict_ready[s] &&
              u_top.u_xbar.src_evict_bank[2*s+:2] == 2'(b)) begin
            winner = s;
          end
        end
        if (winner >= 0) begin
          if (!evict_lane_mid[b]) begin
            for (int s = 0; s < CORES; s++) begin
              if (s != winner && u_top.u_xbar.src_evict_valid[s] && u_top.u_xbar.src_evict_bank[2*s+:2] == 2'(b)) begin
                evict_passed[b][s]++;
                if (evict_passed[b][s] > CORES - 1)
                  fail($sformatf(
                       "core %0d eviction passed over %0d times at bank %0d",
                       s,
                       evict_passed[b][s],
                       b
                       ));
              end
            end
          end
          evict_passed[b][winner] = 0;
          evict_lane_mid[b] = !u_top.u_xbar.src_evict_last[winner];
        end
      end
    end
  end

  // A prefetch of core 0 left waiting on the request lane, with a demand request of core 0 on
  // the lane in the next cycle while the prefetcher still offers that line, has been withdrawn.
  bit pf_waiting = 0;
  logic [41:0] pf_waiting_line;
  int withdrawals = 0;
  int pf_wait_cycles = 0;
  bit throttle_on_withdraw = 0;
  bit throttle_clear = 0;
  int throttle_bank = 0;
  bit withdrawn_new = 0;
  logic [41:0] withdrawn_line;
  logic [47:0] withdrawn_for;

  always @(posedge clk) begin
    if (!rst_n) begin
      pf_waiting = 0;
    end else begin
      if (throttle_clear) mshr_busy[throttle_bank] <= 6'd0;
      throttle_clear = 0;

      if (pf_waiting && u_top.gen_cport[0].u_cport.cp_req_valid &&
          u_top.gen_cport[0].u_cport.cp_req_hdr[51:48] != YL2_OPC_PREFETCH &&
          u_top.gen_cport[0].u_cport.pf_req_valid &&
          u_top.gen_cport[0].u_cport.pf_req_addr[47:6] == pf_waiting_line) begin
        withdrawals++;
        withdrawn_new  = 1;
        withdrawn_line = pf_waiting_line;
        withdrawn_for  = u_top.gen_cport[0].u_cport.cp_req_hdr[47:0];

        // a bank at the occupancy threshold makes the prefetcher drop the line
        if (throttle_on_withdraw) mshr_busy[throttle_bank] <= 6'd32;
      end
      pf_waiting = u_top.gen_cport[0].u_cport.cp_req_valid &&
          u_top.gen_cport[0].u_cport.cp_req_hdr[51:48] == YL2_OPC_PREFETCH &&
          !u_top.gen_cport[0].u_cport.cp_pf_ready;
      pf_waiting_line = u_top.gen_cport[0].u_cport.cp_req_hdr[47:6];
      if (pf_waiting) pf_wait_cycles++;
    end
  end

  // no port takes anything before every bank has finished its walk
  always @(posedge clk) begin
    if (rst_n && !(&{u_top.gen_bank[0].u_bank.bk_init_done, u_top.gen_bank[1].u_bank.bk_init_done,
                      u_top.gen_bank[2].u_bank.bk_init_done, u_top.gen_bank[3].u_bank.bk_init_done})) begin
      if (core_req_ready != 0 || core_srsp_ready != 0 || core_ack_ready != 0 || s_axi_awready || s_axi_arready ||
          apb_pready)
        fail("a port was ready before initialization ended");
    end
  end

  task automatic step(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle(int limit);
    int waited = 0;
    while (waited < limit) begin
      @(posedge clk);
      waited++;
      if (all_idle() && bank_quiet[0] && bank_quiet[1] && bank_quiet[2] && bank_quiet[3] &&
          core_req_valid == 0 && core_srsp_valid == 0 && core_ack_valid == 0 && !u_top.gen_cport[0].u_cport.core_gnt_valid)
        break;
    end
    if (waited >= limit) fail("traffic did not drain");
    step(20);
  endtask

  // credits of every source and every window back to rest
  task automatic check_rest();
    if (u_top.gen_cport[0].u_cport.gen_bank[0].u_req_credit.count != 3'(REQ_SLOTS))
      fail("core 0 bank 0 request credits not full");
    if (u_top.gen_cport[0].u_cport.window_valid_q != 0) fail("core 0 acknowledge window not empty");
    if (u_top.gen_cport[1].u_cport.gen_bank[0].u_req_credit.count != 3'(REQ_SLOTS))
      fail("core 1 bank 0 request credits not full");
    if (u_top.gen_cport[1].u_cport.window_valid_q != 0) fail("core 1 acknowledge window not empty");
    if (u_top.gen_cport[2].u_cport.gen_bank[1].u_req_credit.count != 3'(REQ_SLOTS))
      fail("core 2 bank 1 request credits not full");
    if (u_top.gen_cport[3].u_cport.gen_bank[2].u_evict_credit.count != 2'(EVICT_SLOTS))
      fail("core 3 bank 2 eviction credits not full");
    if (u_top.gen_cport[4].u_cport.gen_bank[3].u_req_credit.count != 3'(REQ_SLOTS))
      fail("core 4 bank 3 request credits not full");
    if (u_top.gen_cport[5].u_cport.gen_bank[0].u_evict_credit.count != 2'(EVICT_SLOTS))
      fail("core 5 bank 0 eviction credits not full");
    if (u_top.gen_cport[6].u_cport.window_valid_q != 0) fail("core 6 acknowledge window not empty");
    if (u_top.gen_cport[7].u_cport.gen_bank[3].u_evict_credit.count != 2'(EVICT_SLOTS))
      fail("core 7 bank 3 eviction credits not full");
    for (int b = 0; b < BANKS; b++)
      if (!bank_quiet[b]) fail($sformatf("bank %0d credits or slots not back", b));
  endtask

  function automatic cmd_t gnt_cmd(int kind, int dest, logic [41:0] line, logic [1:0] state);
    cmd_t cmd;
    cmd.kind = kind;
    cmd.dest = 4'(dest);
    cmd.targets = '0;
    cmd.line = line;
    cmd.opcode = (kind == CMD_GNTN) ? YL2_OPC_UPGRADE : YL2_OPC_READ_UNIQUE;
    cmd.state = state;
    cmd.snp_opcode = 1'b0;
    return cmd;
  endfunction

  function automatic cmd_t snp_cmd(logic [7:0] targets, logic [41:0] line);
    cmd_t cmd;
    cmd.kind = CMD_SNP;
    cmd.dest = '0;
    cmd.targets = targets;
    cmd.line = line;
    cmd.opcode = '0;
    cmd.state = '0;
    cmd.snp_opcode = 1'b0;
    return cmd;
  endfunction

  function automatic logic [41:0] line_in(int bank, int index);
    return (42'(index) << 2) | 42'(bank);
  endfunction

  // the snoop to a granted line waits for the acknowledgement, others pass
  task automatic test_window();
    logic [41:0] x = line_in(1, 100);
    logic [41:0] w = line_in(3, 101);
    logic [41:0] y = line_in(0, 102);
    logic [41:0] z = line_in(2, 103);
    logic [41:0] v = line_in(0, 104);
    ack_hold[0] = 1;
    gnt_ready_pct[1] = 0;
    cmds[1].push_back(gnt_cmd(CMD_GNTD, 0, x, 2'd2));
    cmds[1].push_back(snp_cmd(8'h01, x));
    cmds[3].push_back(gnt_cmd(CMD_GNTN, 0, w, 2'd2));
    cmds[3].push_back(snp_cmd(8'h01, w));
    cmds[2].push_back(gnt_cmd(CMD_GNTD, 0, line_in(2, 105), 2'd0));
    cmds[2].push_back(snp_cmd(8'h01, z));
    cmds[0].push_back(gnt_cmd(CMD_GNTD, 1, y, 2'd1));
    cmds[0].push_back(snp_cmd(8'h02, y));
    cmds[0].push_back(snp_cmd(8'h02, v));
    step(300);
    if (!snp_seen_at[0].exists(z)) fail("snoop to an ungranted line was held");
    if (snp_seen_at[0].exists(x)) fail("snoop passed an unacknowledged data grant");
    if (snp_seen_at[0].exists(w)) fail("snoop passed an unacknowledged dataless grant");
    if (!gnt_seen_at[0].exists(x) || !gnt_seen_at[0].exists(w))
      fail("grants to core 0 not delivered");
    if (snp_seen_at[1].size() != 0) fail("snoop passed a grant still in the grant buffer");
    ack_hold[0] = 0;
    gnt_ready_pct[1] = 100;
    wait_idle(2000);
    if (!snp_seen_at[0].exists(x) || snp_seen_at[0][x] <= ack_sent_at[0][x])
      fail("snoop to x not delivered after its acknowledgement");
    if (!snp_seen_at[0].exists(w) || snp_seen_at[0][w] <= ack_sent_at[0][w])
      fail("snoop to w not delivered after its acknowledgement");
    if (!snp_seen_at[1].exists(y) || snp_seen_at[1][y] <= ack_sent_at[1][y])
      fail("snoop behind a buffered grant not delivered after its acknowledgement");
    if (!snp_seen_at[1].exists(v)) fail("snoop behind the held one not delivered");
  endtask

  // a ninth S or E grant waits for an acknowledgement, a grant of I does not
  task automatic test_window_full();
    ack_hold[0] = 1;
    for (int i = 0; i < 9; i++) begin
      int bank = i % 4;
      cmds[bank].push_back(
          gnt_cmd((i % 2 == 1) ? CMD_GNTN : CMD_GNTD, 0, line_in(bank, 200 + i), 2'(1 + (i % 2))));
    end
    step(200);
    cmds[2].push_back(gnt_cmd(CMD_GNTN, 0, line_in(2, 300), 2'd0));
    step(100);
    if (se_delivered[0] != longint'(ACK_WINDOW))
      fail($sformatf("%0d S or E grants delivered with acknowledgements held", se_delivered[0]));
    if (!gnt_seen_at[0].exists(line_in(2, 300))) fail("grant of I held behind a full window");
    ack_hold[0] = 0;
    wait_idle(2000);
    if (se_delivered[0] != 9)
      fail($sformatf("%0d of 9 S or E grants delivered after the acknowledgements", se_delivered[0]
           ));
  endtask

  function automatic req_shadow_t scripted_req(logic [3:0] opcode, logic [47:0] addr);
    req_shadow_t r;
    r.valid = 1'b1;
    r.opcode = opcode;
    r.addr = addr;
    r.amo_op = 4'($urandom_range(8));
    r.amo_size = 1'($urandom_range(1));
    r.two_beats = 1'b0;
    r.data = random_beat();
    r.mask = $urandom;
    r.poison = 1'b0;
    r.last = 1'b1;
    return r;
  endfunction

  function automatic void add_script(int c, req_shadow_t r, int gap);
    scripted_t item;
    item.req = r;
    item.gap = gap;
    script[c].push_back(item);
  endfunction

  // A prefetch withdrawn for a demand request of its core. Core 0 trains its prefetcher at a
  // stride of four lines in a fresh region, so two prefetches (degree 2 at reset) follow in one
  // bank, while cores 1 to 7 keep that bank's request lane busy. A burst of demand reads from
  // core 0 then meets a waiting prefetch. In one round the bank reaches the occupancy threshold
  // at the withdrawal, so the prefetch is dropped and must never reach a bank. In another it
  // must reach the bank once, after the demand request that took its place.
  task automatic test_pf_withdraw();
    int bank = 2;
    bit seen_dropped = 0;
    bit seen_reoffered = 0;
    int rounds = 0;
    bank_mask = 4'(1 << bank);
    req_pct = 100;
    srsp_pct = 0;
    slot_hold_max = 2;
    core_random[0] = 0;
    throttle_bank = bank;
    cores_on = 1;
    while (!(seen_dropped && seen_reoffered && rounds >= 6) && rounds < 60) begin
      logic [47:0] region;
      logic [41:0] lines[2];
      int waited;
      bit throttled;
      rounds++;
      throttled = !seen_dropped;
      throttle_on_withdraw = throttled;
      withdrawn_new = 0;
      region = {16'($urandom), 20'($urandom), 12'h000};
      for (int k = 0; k < 3; k++) begin
        int offset = bank + 4 * k;
        add_script(0, scripted_req(YL2_OPC_READ_SHARED, region + 48'(offset * 64)), 0);
      end
      for (int k = 0; k < 2; k++) begin
        req_shadow_t p;
        req_beat_t beat;
        int offset = bank + 12 + 4 * k;
        lines[k] = region[47:6] + 42'(offset);
        p = '{valid: 1'b1, opcode: YL2_OPC_PREFETCH, addr: {lines[k], 6'd0}, default: '0};
        beat.hdr = req_hdr(0, p);
        beat.data = '0;
        beat.mask = '0;
        beat.poison = 1'b0;
        beat.last = 1'b1;
        exp_pf[0].push_back(beat);
      end
      for (int k = 0; k < 8; k++)
        add_script(0, scripted_req(YL2_OPC_READ_UNCACHED, random_addr()),
                   k == 0 ? $urandom_range(3, 14) : 0);

      // until the burst has gone and every beat of core 0 has reached the bank
      waited = 0;
      while ((script[0].size() != 0 || req_now[0].valid || exp_req[0][bank].size() != 0) &&
             waited < 2000) begin
        step(1);
        waited++;
      end
      step(40);
      if (throttled && withdrawn_new) begin
        foreach (lines[k]) begin
          if (!pf_seen_at[0].exists(lines[k])) begin
            int found = -1;
            pf_forbidden[0][lines[k]] = 1'b1;
            foreach (exp_pf[0][i]) if (found < 0 && exp_pf[0][i].hdr[47:6] == lines[k]) found = i;
            if (found >= 0) exp_pf[0].delete(found);
          end
        end
        throttle_clear = 1;
        step(2);
      end
      if (withdrawn_new) begin
        if (!req_seen_at[0].exists(withdrawn_for))
          fail($sformatf("demand request %h that withdrew a prefetch never reached a bank", withdrawn_for));
        if (throttled) begin
          if (pf_seen_at[0].exists(withdrawn_line))
            fail($sformatf("prefetch of %h reached a bank after it was withdrawn and dropped",
                           withdrawn_line));
          seen_dropped = 1;
        end else begin
          wait_pf_drain(500);
          if (!pf_seen_at[0].exists(withdrawn_line))
            fail($sformatf("withdrawn prefetch of %h never offered again", withdrawn_line));
          else if (req_seen_at[0].exists(withdrawn_for) &&
                   pf_seen_at[0][withdrawn_line] <= req_seen_at[0][withdrawn_for])
            fail($sformatf("withdrawn prefetch of %h reached the bank ahead of its demand request",
                           withdrawn_line));
          seen_reoffered = 1;
        end
      end
      wait_pf_drain(500);
    end
    cores_on = 0;
    throttle_on_withdraw = 0;
    wait_idle(5000);
    check_rest();
    if (!seen_dropped || !seen_reoffered)
      fail($sformatf("in %0d rounds no withdrawal seen with%s the bank at its threshold", rounds,
                     seen_dropped ? "out" : ""));
    if (exp_pf[0].size() != 0) fail($sformatf("%0d prefetches never reached a bank", exp_pf[0].size()));
    $display("pf_withdraw: %0d rounds, %0d withdrawals, %0d cycles with a prefetch waiting, %0d prefetch beats at the banks",
             rounds, withdrawals, pf_wait_cycles, count_pf_beats);
  endtask

  task automatic wait_pf_drain(int limit);
    int waited = 0;
    while (exp_pf[0].size() != 0 && waited < limit) begin
      step(1);
      waited++;
    end
  endtask

  // I/O slave left out and an unmapped register answer with errors, driven and sampled on the falling edge
  task automatic test_io();
    @(negedge clk);
    s_axi_awvalid = 1'b1;
    s_axi_awid    = 4'd5;
    s_axi_awlen   = 8'd2;
    while (!s_axi_awready) @(negedge clk);
    @(negedge clk);
    s_axi_awvalid = 1'b0;
    for (int beat = 0; beat < 3; beat++) begin
      s_axi_wvalid = 1'b1;
      s_axi_wlast  = (beat == 2);
      s_axi_wdata  = random_beat();
      while (!s_axi_wready) @(negedge clk);
      @(negedge clk);
    end
    s_axi_wvalid = 1'b0;
    s_axi_bready = 1'b1;
    while (!s_axi_bvalid) @(negedge clk);
    if (s_axi_bid != 4'd5 || s_axi_bresp != 2'b11)
      fail($sformatf("write response id %0d resp %0d", s_axi_bid, s_axi_bresp));
    @(negedge clk);
    s_axi_bready = 1'b0;
    if (s_axi_bvalid) fail("write response repeated");

    s_axi_arvalid = 1'b1;
    s_axi_arid    = 4'd9;
    s_axi_arlen   = 8'd3;
    while (!s_axi_arready) @(negedge clk);
    @(negedge clk);
    s_axi_arvalid = 1'b0;
    s_axi_rready  = 1'b1;
    for (int beat = 0; beat < 4; beat++) begin
      while (!s_axi_rvalid) @(negedge clk);
      if (s_axi_rid != 4'd9 || s_axi_rresp != 2'b11 || s_axi_rdata != 0 || s_axi_rlast != (beat == 3))
        fail($sformatf(
             "read beat %0d id %0d resp %0d last %b", beat, s_axi_rid, s_axi_rresp, s_axi_rlast));
      @(negedge clk);
    end
    s_axi_rready = 1'b0;
    repeat (2) @(negedge clk);
    if (s_axi_rvalid || s_axi_bvalid) fail("extra I/O response");

    apb_psel  = 1'b1;
    apb_paddr = 12'hffc;
    @(negedge clk);
    apb_penable = 1'b1;
    if (!apb_pready || !apb_pslverr || apb_prdata != 0)
      fail("register port access to an unmapped offset did not end with an error");
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    step(2);
  endtask

  // register port, driven on the rising edge and sampled on the falling one
  task automatic apb_access(bit write, logic [11:0] addr, logic [31:0] data, output logic [31:0] rdata,
                            output logic error);
    int waited = 0;
    @(posedge clk);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= addr;
    apb_pwdata  <= write ? data : 32'h0;
    apb_pstrb   <= write ? 4'hf : 4'h0;
    @(posedge clk);
    apb_penable <= 1'b1;
    do begin
      @(negedge clk);
      waited++;
    end while (!apb_pready && waited < 1000);
    if (!apb_pready) fail($sformatf("register access to %h never ended", addr));
    rdata = apb_prdata;
    error = apb_pslverr;
    @(posedge clk);
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused;
    logic error;
    apb_access(1'b1, addr, data, unused, error);
    if (error) fail($sformatf("register write to %h ended with an error", addr));
  endtask

  task automatic apb_expect(logic [11:0] addr, logic [31:0] expected, string name);
    logic [31:0] value;
    logic error;
    apb_access(1'b0, addr, 32'h0, value, error);
    if (error) fail($sformatf("register read of %s ended with an error", name));
    else if (value !== expected) fail($sformatf("%s reads %h, expected %h", name, value, expected));
  endtask

  // The register map of the interface specification. Read-write registers keep exactly their listed
  // fields, and every event counter stays at zero because the bank models raise no events.
  typedef struct {
    logic [11:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
    string name;
  } csr_reg_t;

  task automatic check_counters(string when);
    for (int b = 0; b < BANKS; b++) begin
      for (int e = 0; e < 15; e++) begin
        logic [11:0] addr = 12'(32'h200 + 32'h80 * b + 8 * e);
        apb_expect(addr, 32'h0, $sformatf("CNT_LO bank %0d event %0d %s", b, e, when));
        apb_expect(addr + 12'h4, 32'h0, $sformatf("CNT_HI bank %0d event %0d %s", b, e, when));
      end
    end
  endtask

  task automatic test_csr();
    csr_reg_t regs[$];
    logic [31:0] model[$];
    logic [31:0] build;
    regs.push_back('{12'h010, 32'h0003_ffff, 32'h0, "CLASS_MAP"});
    regs.push_back('{12'h014, 32'h0000_ffff, 32'h0, "WAY_MASK0"});
    regs.push_back('{12'h018, 32'h0000_ffff, 32'h0, "WAY_MASK1"});
    regs.push_back('{12'h01c, 32'h0000_ffff, 32'h0, "WAY_MASK2"});
    regs.push_back('{12'h020, 32'h0000_ffff, 32'h0, "WAY_MASK3"});
    regs.push_back('{12'h030, PREF_EN != 0 ? 32'h0000_3ff1 : 32'h0, PREF_EN != 0 ? 32'h1821 : 32'h0,
                     "PREF_CTRL"});
    regs.push_back('{12'h040, 32'h0000_0001, 32'h0, "SCRUB_CTRL"});
    regs.push_back('{12'h044, 32'h00ff_ffff, 32'h0001_0000, "SCRUB_INTERVAL"});
    regs.push_back('{12'h050, 32'hffff_ffc0, 32'h0, "MNT_ADDR_LO"});
    regs.push_back('{12'h054, 32'h0000_ffff, 32'h0, "MNT_ADDR_HI"});
    regs.push_back('{12'h058, 32'h000f_1ff3, 32'h0, "MNT_SETWAY"});
    regs.push_back('{12'h084, 32'h0000_007f, 32'h0, "IRQ_ENABLE"});

    // identity, build options and reset values
    build = 32'd9 | (32'(PREF_EN != 0) << 8) | (32'd1 << 9) | (32'd1 << 10);
    apb_expect(12'h000, 32'h594c_3201, "IDENT");
    apb_expect(12'h004, build, "BUILD");
    foreach (regs[i]) begin
      apb_expect(regs[i].addr, regs[i].reset, regs[i].name);
      model.push_back(regs[i].reset);
    end
    check_counters("after reset");

    // random writes in random order, each followed by a read of every register
    for (int round = 0; round < 40; round++) begin
      int pick = $urandom_range(regs.size() - 1);
      logic [31:0] value = $urandom();
      // degree above 8 and intervals below 64 change meaning, so they are not written
      if (regs[pick].name == "PREF_CTRL" && value[7:4] > 4'd8) value[7:4] = 4'd8;
      if (regs[pick].name == "SCRUB_INTERVAL" && value[23:6] == 0) value[6] = 1'b1;
      apb_write(regs[pick].addr, value);
      model[pick] = value & regs[pick].mask;
      foreach (regs[i]) apb_expect(regs[i].addr, model[i], regs[i].name);
    end
    if (irq) fail("irq raised with no status bit set");

    // a clear leaves every counter at zero
    apb_write(12'h090, 32'h1);
    step(4);
    check_counters("after a clear");
    apb_write(12'h090, 32'h1);
    apb_write(12'h090, 32'h1);
    check_counters("after two clears");
    foreach (regs[i]) apb_expect(regs[i].addr, model[i], regs[i].name);
  endtask

  initial begin
    string test;
    int seed;
    int cycles;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    for (int c = 0; c < CORES; c++) begin
      gnt_ready_pct[c] = 100;
      snp_ready_pct[c] = 100;
      ack_hold[c] = 0;
      se_delivered[c] = 0;
    end
    if (test == "random") begin
      for (int c = 0; c < CORES; c++) begin
        gnt_ready_pct[c] = 30 + 10 * c;
        snp_ready_pct[c] = 90 - 10 * c;
      end
    end
    if (test == "rr") begin
      bank_mask = 4'b0001;
      req_pct = 100;
      srsp_pct = 100;
      slot_hold_max = 2;
    end

    // requests are presented during the initialization walk and must wait for its end
    cores_on = (test == "random" || test == "rr");
    step(5);
    rst_n <= 1'b1;
    do @(posedge clk); while (!u_top.init_done_q);
    step(2);

    case (test)
      "random", "rr": begin
        cores_on = 1;
        bank_random = (test == "random");
        step(cycles);
        cores_on = 0;
        bank_random = 0;
        for (int c = 0; c < CORES; c++) begin
          gnt_ready_pct[c] = 100;
          snp_ready_pct[c] = 100;
        end
        wait_idle(5000);
        check_rest();
        if (count_req_beats == 0 || count_evict_beats == 0 || count_srsp_beats == 0)
          fail("no request side traffic");
        if (test == "random" && (count_gnt_beats == 0 || count_snoops == 0 || count_acks == 0))
          fail("no response side traffic");
        if (test == "rr" && max_passed == 0) fail("no contention seen");
      end
      "window": test_window();
      "window_full": test_window_full();
      "io": test_io();
      "csr": test_csr();
      "pf_withdraw": test_pf_withdraw();
      default: fail($sformatf("unknown test %s", test));
    endcase

    $display(
        "%s seed %0d: %0d request, %0d eviction, %0d snoop response beats; %0d grant beats, %0d snoops, %0d acks",
        test, seed, count_req_beats, count_evict_beats, count_srsp_beats, count_gnt_beats,
        count_snoops, count_acks);
    if (errors == 0) $display("PASS %s seed %0d", test, seed);
    else $display("FAIL %s seed %0d: %0d errors", test, seed, errors);
    $finish;
  end

  initial begin
    int limit;
    if (!$value$plusargs("timeout=%d", limit)) limit = 200000;
    step(limit);
    $display("FAIL watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
