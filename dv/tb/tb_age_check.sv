module tb_age_check
  import tb_pkg::*;
#(
    parameter int EVICT_CROSSBAR_WAIT = 3 * (CORES - 1),
    parameter int SCRUB_TAIL = 4096
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [  CORES-1:0]   core_req_valid,
    input logic [  CORES-1:0]   core_req_ready,
    input logic [CORES*4-1:0]   core_req_opcode,
    input logic [CORES*48-1:0]  core_req_addr,
    input logic [  CORES-1:0]   core_req_last,
    input logic [  CORES-1:0]   core_snp_valid,
    input logic [CORES*42-1:0]  core_snp_line,
    input logic [  CORES-1:0]   core_srsp_valid,
    input logic [  CORES-1:0]   core_srsp_ready,
    input logic [CORES*42-1:0]  core_srsp_line,
    input logic [  CORES-1:0]   core_srsp_last,
    input logic [  CORES-1:0]   core_gnt_valid,
    input logic [  CORES-1:0]   core_gnt_ready,
    input logic [CORES*42-1:0]  core_gnt_line,
    input logic [  CORES-1:0]   core_gnt_has_data,
    input logic [  CORES-1:0]   core_gnt_error,
    input logic [  CORES-1:0]   core_gnt_last,
    input logic [  BANKS*5-1:0] m_axi_arid,
    input logic [ BANKS*48-1:0] m_axi_araddr,
    input logic [    BANKS-1:0] m_axi_arvalid,
    input logic [    BANKS-1:0] m_axi_arready,
    input logic [  BANKS*5-1:0] m_axi_rid,
    input logic [    BANKS-1:0] m_axi_rlast,
    input logic [    BANKS-1:0] m_axi_rvalid,
    input logic [    BANKS-1:0] m_axi_rready,
    input logic [    BANKS-1:0] m_axi_awvalid,
    input logic [    BANKS-1:0] m_axi_awready,
    input logic [    BANKS-1:0] m_axi_wvalid,
    input logic [    BANKS-1:0] m_axi_bvalid,
    input logic [    BANKS-1:0] m_axi_bready,
    input logic [          3:0] s_axi_arid,
    input logic                 s_axi_arvalid,
    input logic                 s_axi_arready,
    input logic [          3:0] s_axi_rid,
    input logic                 s_axi_rlast,
    input logic                 s_axi_rvalid,
    input logic                 s_axi_rready,
    input logic [          3:0] s_axi_awid,
    input logic                 s_axi_awvalid,
    input logic                 s_axi_awready,
    input logic                 s_axi_wvalid,
    input logic [          3:0] s_axi_bid,
    input logic                 s_axi_bvalid,
    input logic                 s_axi_bready,
    input logic                 apb_psel,
    input logic                 apb_penable,
    input logic                 apb_pwrite,
    input logic [         11:0] apb_paddr,
    input logic [         31:0] apb_pwdata,
    input logic [          3:0] apb_pstrb,
    input logic                 apb_pready
);

  localparam logic [11:0] SCRUB_CTRL = 12'h040;

  // knob for a run whose traffic breaks the conditions in a way the ports do not show
  bit exempt = 1'b0;
  int failures = 0;

  // requests accepted and not yet granted, by core and line
  longint core_start[logic [44:0]];
  logic [3:0] core_opcode[logic [44:0]];
  bit core_second_beat[CORES];

  // I/O transactions open, oldest first per ID
  longint reads_open[16][$];
  longint writes_open[16][$];

  // memory transfers outstanding
  int reads_out[BANKS];
  int writes_out[BANKS];

  // maintenance, flush and scrub
  bit scrub_on = 1'b0;
  longint service_seen = -1_000_000;
  int flush_running = 0;
  int maint_running = 0;

  // the one request that found the block idle, with the environment's times
  bit candidate = 1'b0;
  int cand_core;
  logic [41:0] cand_line;
  logic [3:0] cand_opcode;
  bit cand_two_beats;
  longint cand_start;
  longint ar_first;
  longint ar_taken;
  int ar_bank;
  logic [4:0] ar_id;
  longint r_done;
  longint snoop_first[CORES];
  longint snoop_done[CORES];

  // figures for the end of the run
  longint core_peak[16];
  longint io_read_peak = 0;
  longint io_write_peak = 0;
  int evict_wait_peak = 0;
  longint requests_seen = 0;
  longint io_seen = 0;
  longint idle_checked = 0;
  longint idle_dropped = 0;
  int idle_margin = 1_000_000;

  initial if ($test$plusargs("no_age_check")) exempt = 1'b1;

  function automatic void late(input int core, input logic [47:0] addr, input string text);
    failures++;
    if (failures <= 8) yl2_ref_fail(core, longint'(addr), text);
  endfunction

  function automatic void clear();
    core_start.delete();
    core_opcode.delete();
    for (int core = 0; core < CORES; core++) core_second_beat[core] = 1'b0;
    for (int id = 0; id < 16; id++) begin
      reads_open[id].delete();
      writes_open[id].delete();
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      reads_out[bank]  = 0;
      writes_out[bank] = 0;
    end
    scrub_on = 1'b0;
    flush_running = 0;
    maint_running = 0;
    candidate = 1'b0;
  endfunction

  initial clear();

  // Response time table of the interface specification. Until the grant is offered, a request
  // that has shown neither a read nor a snoop may still need either, so the largest figure of its
  // opcode holds, and an Upgrade may still be granted with data.
  function automatic int fixed_part(input logic [3:0] opcode, input bit two_beats, input bit snooped,
                                    input bit missed, input bit granted, input bit has_data);
    bit write;
    bit atomic;
    write  = opcode == OPC_WRITE_UNCACHED;
    atomic = opcode == OPC_ATOMIC;
    if (opcode == OPC_EVICT_CLEAN) return 11;
    if (opcode == OPC_EVICT_DIRTY) return 12;
    if (missed) return write ? 23 : atomic ? 25 : 15;
    if (snooped || !granted) return write ? 28 : atomic ? 30 : 21;
    if (write) return two_beats ? 12 : 11;
    if (opcode == OPC_UPGRADE && !has_data) return 11;
    return 13;
  endfunction

  // A, R and S so far, each still growing while the environment has not answered
  function automatic longint environment();
    longint a;
    longint r;
    longint s;
    a = ar_first < 0 ? 0 : ar_taken < 0 ? cycle - ar_first : ar_taken - ar_first;
    r = ar_taken < 0 ? 0 : r_done < 0 ? cycle - ar_taken : r_done - ar_taken;
    s = 0;
    for (int core = 0; core < CORES; core++)
      if (snoop_first[core] >= 0) begin
        longint time_taken;
        time_taken = snoop_done[core] < 0 ? cycle - snoop_first[core] :
            snoop_done[core] - snoop_first[core];
        if (time_taken > s) s = time_taken;
      end
    return a + r + s;
  endfunction

  function automatic bit snooped();
    for (int core = 0; core < CORES; core++) if (snoop_first[core] >= 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit block_idle();
    if (core_start.size() != 0 || core_gnt_valid != '0 || core_snp_valid != '0 ||
        core_srsp_valid != '0)
      return 1'b0;
    for (int id = 0; id < 16; id++)
      if (reads_open[id].size() != 0 || writes_open[id].size() != 0) return 1'b0;
    if (s_axi_arvalid || s_axi_awvalid || s_axi_wvalid || s_axi_rvalid || s_axi_bvalid) return 1'b0;
    for (int bank = 0; bank < BANKS; bank++)
      if (reads_out[bank] != 0 || writes_out[bank] != 0) return 1'b0;
    if (m_axi_arvalid != '0 || m_axi_awvalid != '0 || m_axi_wvalid != '0 || m_axi_rvalid != '0 ||
        m_axi_bvalid != '0)
      return 1'b0;
    if (tb_top.u_top.gen_bank[0].u_bank.bk_mshr_busy != '0 ||
        tb_top.u_top.gen_bank[1].u_bank.bk_mshr_busy != '0 ||
        tb_top.u_top.gen_bank[2].u_bank.bk_mshr_busy != '0 ||
        tb_top.u_top.gen_bank[3].u_bank.bk_mshr_busy != '0)
      return 1'b0;
    return !scrub_on && flush_running == 0 && maint_running == 0 &&
        cycle - service_seen > longint'(SCRUB_TAIL);
  endfunction

  function automatic void drop();
    if (candidate) idle_dropped++;
    candidate = 1'b0;
  endfunction

  function automatic void start_candidate(input int core, input logic [41:0] line,
                                          input logic [3:0] opcode, input bit two_beats);
    candidate = 1'b1;
    cand_core = core;
    cand_line = line;
    cand_opcode = opcode;
    cand_two_beats = two_beats;
    cand_start = cycle;
    ar_first = -1;
    ar_taken = -1;
    r_done = -1;
    for (int target = 0; target < CORES; target++) begin
      snoop_first[target] = -1;
      snoop_done[target]  = -1;
    end
  endfunction

  // the grant is offered, or the request is older than its figure allows so far
  function automatic void check_candidate();
    longint age;
    longint limit;
    bit granted;
    int core;
    core = cand_core;
    granted = core_gnt_valid[core] && core_gnt_line[core*42+:42] == cand_line;
    if (granted && core_gnt_error[core]) begin
      drop();
      return;
    end
    age = cycle - cand_start;
    limit = longint'(fixed_part(cand_opcode, cand_two_beats, snooped(), ar_first >= 0, granted,
                                core_gnt_has_data[core])) + environment();
    if (age > limit) begin
      late(core, {cand_line, 6'd0}, $sformatf(
           "age check: opcode %0d accepted at cycle %0d in an idle block, %0d cycles without its grant, the figure allows %0d (A+R+S %0d)",
           cand_opcode, cand_start, age, limit, environment()));
      candidate = 1'b0;
    end else if (granted) begin
      idle_checked++;
      if (int'(limit - age) < idle_margin) idle_margin = int'(limit - age);
      candidate = 1'b0;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      clear();
    end else begin
      bit idle;
      int accepted;
      idle = block_idle();
      accepted = 0;

      // grants close requests, and the candidate ends at its first grant beat
      if (candidate && !exempt) check_candidate();
      for (int core = 0; core < CORES; core++)
        if (core_gnt_valid[core] && core_gnt_ready[core] && core_gnt_last[core]) begin
          logic [44:0] key;
          key = {3'(core), core_gnt_line[core*42+:42]};
          if (core_start.exists(key)) begin
            longint age;
            int opcode;
            age = cycle - core_start[key];
            opcode = int'(core_opcode[key]);
            if (age > core_peak[opcode]) core_peak[opcode] = age;
            core_start.delete(key);
            core_opcode.delete(key);
          end
        end

      // requests
      for (int core = 0; core < CORES; core++)
        if (core_req_valid[core] && core_req_ready[core]) begin
          logic [44:0] key;
          key = {3'(core), core_req_addr[core*48+6+:42]};
          if (!core_second_beat[core]) begin
            core_start[key] = cycle;
            core_opcode[key] = core_req_opcode[core*4+:4];
            requests_seen++;
            accepted++;
          end
          core_second_beat[core] = !core_req_last[core];
        end
      if (accepted > 0) drop();
      if (accepted == 1 && idle)
        for (int core = 0; core < CORES; core++)
          if (core_req_valid[core] && core_req_ready[core])
            start_candidate(core, core_req_addr[core*48+6+:42], core_req_opcode[core*4+:4],
                            !core_req_last[core]);

      // I/O transactions
      if (s_axi_arvalid && s_axi_arready) begin
        reads_open[s_axi_arid].push_back(cycle);
        io_seen++;
        drop();
      end
      if (s_axi_awvalid && s_axi_awready) begin
        writes_open[s_axi_awid].push_back(cycle);
        io_seen++;
        drop();
      end
      if (s_axi_rvalid && s_axi_rready && s_axi_rlast && reads_open[s_axi_rid].size() > 0) begin
        longint start;
        start = reads_open[s_axi_rid].pop_front();
        if (cycle - start > io_read_peak) io_read_peak = cycle - start;
      end
      if (s_axi_bvalid && s_axi_bready && writes_open[s_axi_bid].size() > 0) begin
        longint start;
        start = writes_open[s_axi_bid].pop_front();
        if (cycle - start > io_write_peak) io_write_peak = cycle - start;
      end

      // memory: the candidate's own read is timed, any other transfer breaks the conditions
      for (int bank = 0; bank < BANKS; bank++) begin
        if (candidate && m_axi_arvalid[bank]) begin
          if (m_axi_araddr[bank*48+6+:42] == cand_line && ar_taken < 0) begin
            if (ar_first < 0) ar_first = cycle;
            if (m_axi_arready[bank]) begin
              ar_taken = cycle;
              ar_bank = bank;
              ar_id = m_axi_arid[bank*5+:5];
            end
          end else begin
            drop();
          end
        end
        if (m_axi_arvalid[bank] && m_axi_arready[bank]) reads_out[bank]++;
        if (m_axi_rvalid[bank] && m_axi_rready[bank] && m_axi_rlast[bank]) begin
          reads_out[bank]--;
          if (candidate && ar_taken >= 0 && bank == ar_bank && m_axi_rid[bank*5+:5] == ar_id &&
              r_done < 0)
            r_done = cycle;
        end
        if (m_axi_awvalid[bank]) drop();
        if (m_axi_awvalid[bank] && m_axi_awready[bank]) writes_out[bank]++;
        if (m_axi_bvalid[bank] && m_axi_bready[bank]) writes_out[bank]--;
      end

      // snoops of the candidate's line are timed, any other snoop breaks the conditions
      for (int core = 0; core < CORES; core++) begin
        if (candidate && core_snp_valid[core]) begin
          if (core_snp_line[core*42+:42] != cand_line) drop();
          else if (snoop_first[core] < 0) snoop_first[core] = cycle;
        end
        if (candidate && core_srsp_valid[core] && core_srsp_ready[core] && core_srsp_last[core] &&
            core_srsp_line[core*42+:42] == cand_line && snoop_first[core] >= 0 &&
            snoop_done[core] < 0)
          snoop_done[core] = cycle;
      end

      // services
      if (apb_psel && apb_penable && apb_pwrite && apb_pready && apb_paddr == SCRUB_CTRL &&
          apb_pstrb[0]) begin
        if (scrub_on && !apb_pwdata[0]) service_seen = cycle;
        scrub_on = apb_pwdata[0];
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        logic flush_start;
        logic flush_done;
        logic maint_start;
        logic maint_done;
        logic scrub_tick;
        case (bank)
          0: begin
            flush_start = tb_top.u_top.gen_bank[0].u_bank.cs_flush_start;
            flush_done = tb_top.u_top.gen_bank[0].u_bank.bk_flush_done;
            maint_start = tb_top.u_top.gen_bank[0].u_bank.cs_mnt_valid &&
                tb_top.u_top.gen_bank[0].u_bank.bk_mnt_ready;
            maint_done = tb_top.u_top.gen_bank[0].u_bank.bk_mnt_done;
            scrub_tick = tb_top.u_top.gen_bank[0].u_bank.cs_scrub_tick;
          end
          1: begin
            flush_start = tb_top.u_top.gen_bank[1].u_bank.cs_flush_start;
            flush_done = tb_top.u_top.gen_bank[1].u_bank.bk_flush_done;
            maint_start = tb_top.u_top.gen_bank[1].u_bank.cs_mnt_valid &&
                tb_top.u_top.gen_bank[1].u_bank.bk_mnt_ready;
            maint_done = tb_top.u_top.gen_bank[1].u_bank.bk_mnt_done;
            scrub_tick = tb_top.u_top.gen_bank[1].u_bank.cs_scrub_tick;
          end
          2: begin
            flush_start = tb_top.u_top.gen_bank[2].u_bank.cs_flush_start;
            flush_done = tb_top.u_top.gen_bank[2].u_bank.bk_flush_done;
            maint_start = tb_top.u_top.gen_bank[2].u_bank.cs_mnt_valid &&
                tb_top.u_top.gen_bank[2].u_bank.bk_mnt_ready;
            maint_done = tb_top.u_top.gen_bank[2].u_bank.bk_mnt_done;
            scrub_tick = tb_top.u_top.gen_bank[2].u_bank.cs_scrub_tick;
          end
          default: begin
            flush_start = tb_top.u_top.gen_bank[3].u_bank.cs_flush_start;
            flush_done = tb_top.u_top.gen_bank[3].u_bank.bk_flush_done;
            maint_start = tb_top.u_top.gen_bank[3].u_bank.cs_mnt_valid &&
                tb_top.u_top.gen_bank[3].u_bank.bk_mnt_ready;
            maint_done = tb_top.u_top.gen_bank[3].u_bank.bk_mnt_done;
            scrub_tick = tb_top.u_top.gen_bank[3].u_bank.cs_scrub_tick;
          end
        endcase
        if (flush_start) flush_running++;
        if (flush_done && flush_running > 0) flush_running--;
        if (maint_start) maint_running++;
        if (maint_done && maint_running > 0) maint_running--;
        if (flush_start || maint_start || scrub_tick) begin
          service_seen = cycle;
          drop();
        end
      end
    end
  end

  // An eviction offered to the crossbar with its bank's credit is taken within 21 cycles. These
  // signals of the core port have no top-level port, so they are read through the hierarchy.
  for (genvar c = 0; c < CORES; c++) begin : gen_evict
    wire offered = tb_top.u_top.gen_cport[c].u_cport.init_done &&
        tb_top.u_top.gen_cport[c].u_cport.core_evict_valid &&
        (!tb_top.u_top.gen_cport[c].u_cport.evict_first_q ||
         tb_top.u_top.gen_cport[c].u_cport.evict_avail[tb_top.u_top.gen_cport[c].u_cport.core_evict_addr[7:6]]);
    wire taken = tb_top.u_top.gen_cport[c].u_cport.core_evict_ready;
    wire [47:0] evict_addr = tb_top.u_top.gen_cport[c].u_cport.core_evict_addr;
    longint offered_since = -1;

    always @(posedge clk) begin
      if (!rst_n || !offered) begin
        offered_since = -1;
      end else begin
        if (offered_since < 0) offered_since = cycle;
        if (taken) begin
          if (int'(cycle - offered_since) > evict_wait_peak)
            evict_wait_peak = int'(cycle - offered_since);
          offered_since = -1;
        end else if (!exempt && cycle - offered_since >= longint'(EVICT_CROSSBAR_WAIT)) begin
          late(c, evict_addr, $sformatf(
               "age check: eviction offered with its credit at cycle %0d not taken within %0d cycles",
               offered_since, EVICT_CROSSBAR_WAIT));
          offered_since = cycle;
        end
      end
    end
  end

  final begin
    $display("AGE %s: %0d requests granted in an idle block checked against the figure (least margin %0d cycles), %0d dropped when the conditions broke, %0d late",
             exempt ? "exempt" : "checked", idle_checked,
             idle_checked > 0 ? idle_margin : 0, idle_dropped, failures);
    $display("AGE %0d core requests and %0d I/O transactions, longest to the last grant beat by opcode %0d %0d %0d %0d %0d %0d %0d %0d, I/O read %0d, I/O write %0d, eviction to crossbar %0d",
             requests_seen, io_seen, core_peak[0], core_peak[1], core_peak[2], core_peak[3],
             core_peak[4], core_peak[5], core_peak[6], core_peak[7], io_read_peak, io_write_peak,
             evict_wait_peak);
  end

endmodule
