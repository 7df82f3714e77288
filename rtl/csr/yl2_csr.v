module yl2_csr #(
    parameter SETS    = 512,
    parameter PREF_EN = 1,
    parameter PART_EN = 1,
    parameter AMO_EN  = 1,
    parameter IOP_EN  = 1
) (
    input clk,
    input rst_n,
    input init_done,

    // register port
    input         apb_psel,
    input         apb_penable,
    input         apb_pwrite,
    input  [11:0] apb_paddr,
    input  [31:0] apb_pwdata,
    input  [ 3:0] apb_pstrb,
    output [31:0] apb_prdata,
    output        apb_pready,
    output        apb_pslverr,
    output        irq,

    // configuration
    output [17:0] cfg_class_of_src,
    output [63:0] cfg_way_mask,
    output        cfg_pref_en,
    output [ 3:0] cfg_pref_degree,
    output [ 5:0] cfg_pref_threshold,

    // maintenance, flush and scrub
    output [             3:0] cs_mnt_valid,
    input  [             3:0] bk_mnt_ready,
    output [             2:0] cs_mnt_op,
    output                    cs_mnt_by_way,
    output [            47:0] cs_mnt_addr,
    output [$clog2(SETS)-1:0] cs_mnt_set,
    output [             3:0] cs_mnt_way,
    input  [             3:0] bk_mnt_done,
    output [             3:0] cs_flush_start,
    input  [             3:0] bk_flush_done,
    output [             3:0] cs_scrub_tick,

    // errors and events
    input [  3:0] bk_err_valid,
    input [  3:0] bk_err_lost,
    input [191:0] bk_err_lost_addr,
    input [ 15:0] bk_err_kind,
    input [191:0] bk_err_addr,
    input [ 15:0] bk_err_way,
    input [ 31:0] bk_err_syndrome,
    input [  3:0] bk_err_beat,
    input [179:0] bk_event,
    input [  7:0] pf_drop_valid,
    input [ 15:0] pf_drop_bank
);

  `include "yl2_defs.vh"

  localparam SW = $clog2(SETS);
  localparam DATA_W = 32;
  localparam ADDR_W = 12;

  // register offsets
  localparam [ADDR_W-1:0] ADDR_IDENT = 12'h000;
  localparam [ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam [ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam [ADDR_W-1:0] ADDR_CLASS_MAP = 12'h010;
  localparam [ADDR_W-1:0] ADDR_WAY_MASK0 = 12'h014;
  localparam [ADDR_W-1:0] ADDR_WAY_MASK1 = 12'h018;
  localparam [ADDR_W-1:0] ADDR_WAY_MASK2 = 12'h01C;
  localparam [ADDR_W-1:0] ADDR_WAY_MASK3 = 12'h020;
  localparam [ADDR_W-1:0] ADDR_PREF_CTRL = 12'h030;
  localparam [ADDR_W-1:0] ADDR_SCRUB_CTRL = 12'h040;
  localparam [ADDR_W-1:0] ADDR_SCRUB_INTERVAL = 12'h044;
  localparam [ADDR_W-1:0] ADDR_MNT_ADDR_LO = 12'h050;
  localparam [ADDR_W-1:0] ADDR_MNT_ADDR_HI = 12'h054;
  localparam [ADDR_W-1:0] ADDR_MNT_SETWAY = 12'h058;
  localparam [ADDR_W-1:0] ADDR_MNT_CMD = 12'h05C;
  localparam [ADDR_W-1:0] ADDR_FLUSH_CMD = 12'h070;
  localparam [ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h080;
  localparam [ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h084;
  localparam [ADDR_W-1:0] ADDR_COUNTER_CLEAR = 12'h090;
  localparam [ADDR_W-1:0] ADDR_ERR_LOG = 12'h100;
  localparam [ADDR_W-1:0] ADDR_ERR_ADDR_LO = 12'h104;
  localparam [ADDR_W-1:0] ADDR_ERR_ADDR_HI = 12'h108;
  localparam [ADDR_W-1:0] ADDR_ERR_SET = 12'h10C;
  localparam [ADDR_W-1:0] ADDR_ERR_LOST_LO = 12'h110;
  localparam [ADDR_W-1:0] ADDR_ERR_LOST_HI = 12'h114;
  localparam [2:0] COUNTER_PAGE = 3'b001;
  localparam [3:0] COUNTER_HOLE = 4'hF;

  // reset values and writable bits
  localparam [DATA_W-1:0] IDENT_VALUE = 32'h594C_3201;
  localparam [DATA_W-1:0] CLASS_MAP_BITS = 32'h0003_FFFF;
  localparam [DATA_W-1:0] WAY_MASK_BITS = 32'h0000_FFFF;
  localparam [DATA_W-1:0] PREF_CTRL_BITS = 32'h0000_3FF1;
  localparam [DATA_W-1:0] PREF_CTRL_RESET = 32'h0000_1821;
  localparam [DATA_W-1:0] SCRUB_CTRL_BITS = 32'h0000_0001;
  localparam [DATA_W-1:0] SCRUB_INTERVAL_BITS = 32'h00FF_FFFF;
  localparam [DATA_W-1:0] SCRUB_INTERVAL_RESET = 32'h0001_0000;
  localparam [DATA_W-1:0] MNT_ADDR_LO_BITS = 32'hFFFF_FFC0;
  localparam [DATA_W-1:0] MNT_ADDR_HI_BITS = 32'h0000_FFFF;
  localparam [DATA_W-1:0] MNT_SETWAY_BITS = 32'h000F_1FF3;

  // interrupt status bits
  localparam IRQ_W = 7;
  localparam IRQ_DATA = 0;
  localparam IRQ_FATAL = 1;
  localparam IRQ_READ_RESPONSE = 2;
  localparam IRQ_WRITE_RESPONSE = 3;
  localparam IRQ_OVERFLOW = 4;
  localparam IRQ_MNT_DONE = 5;
  localparam IRQ_FLUSH_DONE = 6;

  // scrub interval floor
  localparam SCRUB_COUNT_W = 24;
  localparam [SCRUB_COUNT_W-1:0] SCRUB_MIN = 24'd64;
  localparam [SCRUB_COUNT_W-1:0] SCRUB_LAST = 24'd1;

  // prefetch degree ceiling
  localparam [YL2_PF_DEGREE_W-1:0] PF_DEGREE_MAX = 4'd8;

  // maintenance states
  localparam MNT_STATE_W = 2;
  localparam [MNT_STATE_W-1:0] MNT_IDLE = 2'd0;
  localparam [MNT_STATE_W-1:0] MNT_SEND = 2'd1;
  localparam [MNT_STATE_W-1:0] MNT_WAIT = 2'd2;

  localparam integer SW_VALUE = SW;
  localparam [4:0] SETS_LOG2 = SW_VALUE[4:0];
  localparam BUILD_PREF = (PREF_EN != 0);
  localparam BUILD_PART = (PART_EN != 0);
  localparam BUILD_AMO = (AMO_EN != 0);
  localparam BUILD_IOP = (IOP_EN != 0);
  localparam [DATA_W-1:0] BUILD_VALUE = {
    20'd0, BUILD_IOP[0], BUILD_AMO[0], BUILD_PART[0], BUILD_PREF[0], 3'd0, SETS_LOG2
  };

  // APB response
  reg pready_q;
  reg pslverr_q;
  reg [DATA_W-1:0] prdata_q;

  // registers
  reg [DATA_W-1:0] class_map_q;
  reg [DATA_W-1:0] way_mask_q[0:3];
  reg [DATA_W-1:0] pref_ctrl_q;
  reg [DATA_W-1:0] scrub_ctrl_q;
  reg [DATA_W-1:0] scrub_interval_q;
  reg [DATA_W-1:0] mnt_addr_lo_q;
  reg [DATA_W-1:0] mnt_addr_hi_q;
  reg [DATA_W-1:0] mnt_setway_q;
  reg [IRQ_W-1:0] irq_status_q;
  reg [IRQ_W-1:0] irq_enable_q;
  reg irq_q;

  // maintenance command in flight
  reg [MNT_STATE_W-1:0] mnt_state_q;
  reg [3:0] mnt_valid_q;
  reg [YL2_BANK_W-1:0] mnt_bank_q;
  reg [YL2_MOP_W-1:0] mnt_op_q;
  reg mnt_by_way_q;
  reg [YL2_ADDR_W-1:0] mnt_addr_q;
  reg [SW-1:0] mnt_set_q;
  reg [YL2_WAY_W-1:0] mnt_way_q;

  // flush-all and scrub
  reg flush_busy_q;
  reg [3:0] flush_start_q;
  reg [3:0] flush_seen_q;
  reg [SCRUB_COUNT_W-1:0] scrub_count_q;
  reg [3:0] scrub_tick_q;

  // error log
  wire log_valid;
  wire log_overflow;
  wire [3:0] log_kind;
  wire [YL2_BANK_W-1:0] log_bank;
  wire [YL2_WAY_W-1:0] log_way;
  wire log_beat;
  wire [7:0] log_syndrome;
  wire [YL2_ADDR_W-1:0] log_addr;
  wire [8:0] log_set;
  wire lost_valid;
  wire [YL2_ADDR_W-1:0] lost_addr;
  wire hit_data;
  wire hit_fatal;
  wire hit_read_response;
  wire hit_write_response;
  wire hit_overflow;

  // counters
  wire [31:0] counter_low;
  wire [15:0] counter_high;

  wire mnt_busy = mnt_state_q != MNT_IDLE;
  wire command_busy = mnt_busy || flush_busy_q;

  // access decode
  wire respond = init_done && apb_psel && !(apb_penable && pready_q);
  wire transfer = pready_q && apb_psel && apb_penable;
  wire write_ok = transfer && apb_pwrite && !pslverr_q;
  wire read_ok = transfer && !apb_pwrite && !pslverr_q;
  wire [DATA_W-1:0] strobe_bits = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };
  wire [IRQ_W-1:0] command_bits = apb_pwdata[IRQ_W-1:0] & strobe_bits[IRQ_W-1:0];

  wire counter_window = apb_paddr[11:9] == COUNTER_PAGE && apb_paddr[1:0] == 2'b00 &&
      apb_paddr[6:3] != COUNTER_HOLE;
  wire counter_high_half = apb_paddr[2];

  function [DATA_W-1:0] merged;
    input [DATA_W-1:0] old_value;
    input [DATA_W-1:0] new_bits;
    input [DATA_W-1:0] strobes;
    input [DATA_W-1:0] field_bits;
    begin
      merged = ((old_value & ~strobes) | (new_bits & strobes)) & field_bits;
    end
  endfunction

  // read view
  wire [DATA_W-1:0] pref_ctrl_view = BUILD_PREF ? pref_ctrl_q : {DATA_W{1'b0}};
  wire [DATA_W-1:0] status_view = {29'd0, flush_busy_q, mnt_busy, init_done};
  wire [DATA_W-1:0] err_log_view = {
    8'd0, log_syndrome, 1'b0, log_beat, log_way, log_bank, log_kind, 2'd0, log_overflow, log_valid
  };

  reg [DATA_W-1:0] read_value;
  reg mapped;
  reg read_only;
  reg command;

  always @(*) begin
    read_value = {DATA_W{1'b0}};
    mapped     = 1'b1;
    read_only  = 1'b0;
    command    = 1'b0;
    case (apb_paddr)
      ADDR_IDENT: begin
        read_value = IDENT_VALUE;
        read_only  = 1'b1;
      end
      ADDR_BUILD: begin
        read_value = BUILD_VALUE;
        read_only  = 1'b1;
      end
      ADDR_STATUS: begin
        read_value = status_view;
        read_only  = 1'b1;
      end
      ADDR_CLASS_MAP: read_value = class_map_q;
      ADDR_WAY_MASK0: read_value = way_mask_q[0];
      ADDR_WAY_MASK1: read_value = way_mask_q[1];
      ADDR_WAY_MASK2: read_value = way_mask_q[2];
      ADDR_WAY_MASK3: read_value = way_mask_q[3];
      ADDR_PREF_CTRL: read_value = pref_ctrl_view;
      ADDR_SCRUB_CTRL: read_value = scrub_ctrl_q;
      ADDR_SCRUB_INTERVAL: read_value = scrub_interval_q;
      ADDR_MNT_ADDR_LO: read_value = mnt_addr_lo_q;
      ADDR_MNT_ADDR_HI: read_value = mnt_addr_hi_q;
      ADDR_MNT_SETWAY: read_value = mnt_setway_q;
      ADDR_MNT_CMD: command = 1'b1;
      ADDR_FLUSH_CMD: command = 1'b1;
      ADDR_IRQ_STATUS: read_value = {{(DATA_W - IRQ_W) {1'b0}}, irq_status_q};
      ADDR_IRQ_ENABLE: read_value = {{(DATA_W - IRQ_W) {1'b0}}, irq_enable_q};
      ADDR_COUNTER_CLEAR: read_value = {DATA_W{1'b0}};
      ADDR_ERR_LOG: read_value = err_log_view;
      ADDR_ERR_ADDR_LO: begin
        read_value = log_addr[31:0];
        read_only  = 1'b1;
      end
      ADDR_ERR_ADDR_HI: begin
        read_value = {16'd0, log_addr[47:32]};
        read_only  = 1'b1;
      end
      ADDR_ERR_SET: begin
        read_value = {23'd0, log_set};
        read_only  = 1'b1;
      end
      ADDR_ERR_LOST_LO: begin
        read_value = lost_addr[31:0];
        read_only  = 1'b1;
      end
      ADDR_ERR_LOST_HI: begin
        read_value = {lost_valid, 15'd0, lost_addr[47:32]};
        read_only  = 1'b1;
      end
      default: begin
        mapped    = counter_window;
        read_only = 1'b1;
        if (counter_window) begin
          read_value = counter_high_half ? {16'd0, counter_high} : counter_low;
        end
      end
    endcase
  end

  // response, one cycle after setup
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= {DATA_W{1'b0}};
    end else begin
      pready_q <= respond;
      pslverr_q <= respond &&
          (!mapped || (apb_pwrite && read_only) || (apb_pwrite && command && command_busy));
      prdata_q <= (respond && !apb_pwrite && mapped) ? read_value : {DATA_W{1'b0}};
    end
  end

  assign apb_pready  = pready_q;
  assign apb_pslverr = pslverr_q;
  assign apb_prdata  = prdata_q;

  // write strobes
  wire write_class_map = write_ok && apb_paddr == ADDR_CLASS_MAP && BUILD_PART;
  wire write_pref_ctrl = write_ok && apb_paddr == ADDR_PREF_CTRL && BUILD_PREF;
  wire write_scrub_ctrl = write_ok && apb_paddr == ADDR_SCRUB_CTRL;
  wire write_scrub_interval = write_ok && apb_paddr == ADDR_SCRUB_INTERVAL;
  wire write_mnt_addr_lo = write_ok && apb_paddr == ADDR_MNT_ADDR_LO;
  wire write_mnt_addr_hi = write_ok && apb_paddr == ADDR_MNT_ADDR_HI;
  wire write_mnt_setway = write_ok && apb_paddr == ADDR_MNT_SETWAY;
  wire write_irq_status = write_ok && apb_paddr == ADDR_IRQ_STATUS;
  wire write_irq_enable = write_ok && apb_paddr == ADDR_IRQ_ENABLE;
  wire [3:0] write_way_mask;
  assign write_way_mask[0] = write_ok && apb_paddr == ADDR_WAY_MASK0 && BUILD_PART;
  assign write_way_mask[1] = write_ok && apb_paddr == ADDR_WAY_MASK1 && BUILD_PART;
  assign write_way_mask[2] = write_ok && apb_paddr == ADDR_WAY_MASK2 && BUILD_PART;
  assign write_way_mask[3] = write_ok && apb_paddr == ADDR_WAY_MASK3 && BUILD_PART;

  wire [1:0] command_op = command_bits[1:0];
  wire mnt_start = write_ok && apb_paddr == ADDR_MNT_CMD && command_op != 2'b00;
  wire flush_start = write_ok && apb_paddr == ADDR_FLUSH_CMD && command_bits[0];
  wire counter_clear = write_ok && apb_paddr == ADDR_COUNTER_CLEAR && command_bits[0];
  wire log_clear = write_ok && apb_paddr == ADDR_ERR_LOG && command_bits[0];
  wire counter_low_read = read_ok && counter_window && !counter_high_half;

  // written values
  wire [DATA_W-1:0] class_map_next = merged(class_map_q, apb_pwdata, strobe_bits, CLASS_MAP_BITS);
  wire [DATA_W-1:0] pref_ctrl_next = merged(pref_ctrl_q, apb_pwdata, strobe_bits, PREF_CTRL_BITS);
  wire [DATA_W-1:0] scrub_ctrl_next = merged(
      scrub_ctrl_q, apb_pwdata, strobe_bits, SCRUB_CTRL_BITS
  );
  wire [DATA_W-1:0] scrub_interval_next = merged(
      scrub_interval_q, apb_pwdata, strobe_bits, SCRUB_INTERVAL_BITS
  );
  wire [DATA_W-1:0] mnt_addr_lo_next = merged(
      mnt_addr_lo_q, apb_pwdata, strobe_bits, MNT_ADDR_LO_BITS
  );
  wire [DATA_W-1:0] mnt_addr_hi_next = merged(
      mnt_addr_hi_q, apb_pwdata, strobe_bits, MNT_ADDR_HI_BITS
  );
  wire [DATA_W-1:0] mnt_setway_next = merged(
      mnt_setway_q, apb_pwdata, strobe_bits, MNT_SETWAY_BITS
  );
  wire [DATA_W-1:0] way_mask_next[0:3];
  assign way_mask_next[0] = merged(way_mask_q[0], apb_pwdata, strobe_bits, WAY_MASK_BITS);
  assign way_mask_next[1] = merged(way_mask_q[1], apb_pwdata, strobe_bits, WAY_MASK_BITS);
  assign way_mask_next[2] = merged(way_mask_q[2], apb_pwdata, strobe_bits, WAY_MASK_BITS);
  assign way_mask_next[3] = merged(way_mask_q[3], apb_pwdata, strobe_bits, WAY_MASK_BITS);

  // configuration registers
  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_map_q      <= {DATA_W{1'b0}};
      pref_ctrl_q      <= PREF_CTRL_RESET;
      scrub_ctrl_q     <= {DATA_W{1'b0}};
      scrub_interval_q <= SCRUB_INTERVAL_RESET;
      mnt_addr_lo_q    <= {DATA_W{1'b0}};
      mnt_addr_hi_q    <= {DATA_W{1'b0}};
      mnt_setway_q     <= {DATA_W{1'b0}};
      irq_enable_q     <= {IRQ_W{1'b0}};
      for (k = 0; k < 4; k = k + 1) way_mask_q[k] <= {DATA_W{1'b0}};
    end else begin
      if (write_class_map) begin
        class_map_q <= class_map_next;
      end
      for (k = 0; k < 4; k = k + 1) begin
        if (write_way_mask[k]) begin
          way_mask_q[k] <= way_mask_next[k];
        end
      end
      if (write_pref_ctrl) begin
        pref_ctrl_q <= pref_ctrl_next;
      end
      if (write_scrub_ctrl) begin
        scrub_ctrl_q <= scrub_ctrl_next;
      end
      if (write_scrub_interval) begin
        scrub_interval_q <= scrub_interval_next;
      end
      if (write_mnt_addr_lo) begin
        mnt_addr_lo_q <= mnt_addr_lo_next;
      end
      if (write_mnt_addr_hi) begin
        mnt_addr_hi_q <= mnt_addr_hi_next;
      end
      if (write_mnt_setway) begin
        mnt_setway_q <= mnt_setway_next;
      end
      if (write_irq_enable) begin
        irq_enable_q <= (irq_enable_q & ~strobe_bits[IRQ_W-1:0]) |
            (apb_pwdata[IRQ_W-1:0] & strobe_bits[IRQ_W-1:0]);
      end
    end
  end

  assign cfg_class_of_src = class_map_q[17:0];
  assign cfg_way_mask = {
    way_mask_q[3][15:0], way_mask_q[2][15:0], way_mask_q[1][15:0], way_mask_q[0][15:0]
  };
  assign cfg_pref_en = pref_ctrl_view[0];
  assign cfg_pref_degree = (pref_ctrl_view[7:4] > PF_DEGREE_MAX) ? PF_DEGREE_MAX :
      pref_ctrl_view[7:4];
  assign cfg_pref_threshold = pref_ctrl_view[13:8];

  // maintenance
  wire mnt_by_way = command_bits[4];
  wire [YL2_BANK_W-1:0] mnt_bank = mnt_by_way ? mnt_setway_q[1:0] : mnt_addr_lo_q[7:6];
  wire mnt_accepted = bk_mnt_ready[mnt_bank_q] && mnt_valid_q[mnt_bank_q];
  wire mnt_finished = bk_mnt_done[mnt_bank_q];
  wire mnt_end = (mnt_state_q == MNT_SEND && mnt_accepted && mnt_finished) ||
      (mnt_state_q == MNT_WAIT && mnt_finished);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_state_q  <= MNT_IDLE;
      mnt_valid_q  <= 4'd0;
      mnt_bank_q   <= {YL2_BANK_W{1'b0}};
      mnt_op_q     <= {YL2_MOP_W{1'b0}};
      mnt_by_way_q <= 1'b0;
      mnt_addr_q   <= {YL2_ADDR_W{1'b0}};
      mnt_set_q    <= {SW{1'b0}};
      mnt_way_q    <= {YL2_WAY_W{1'b0}};
    end else begin
      case (mnt_state_q)
        MNT_IDLE: begin
          if (mnt_start) begin
            mnt_state_q           <= MNT_SEND;
            mnt_valid_q[mnt_bank] <= 1'b1;
            mnt_bank_q            <= mnt_bank;
            mnt_op_q              <= {1'b0, command_op};
            mnt_by_way_q          <= mnt_by_way;
            mnt_addr_q            <= {mnt_addr_hi_q[15:0], mnt_addr_lo_q[31:6], 6'd0};
            mnt_set_q             <= mnt_setway_q[4+:SW];
            mnt_way_q             <= mnt_setway_q[19:16];
          end
        end
        MNT_SEND: begin
          if (mnt_accepted) begin
            mnt_valid_q <= 4'd0;
            mnt_state_q <= mnt_finished ? MNT_IDLE : MNT_WAIT;
          end
        end
        MNT_WAIT: begin
          if (mnt_finished) mnt_state_q <= MNT_IDLE;
        end
        default: mnt_state_q <= MNT_IDLE;
      endcase
    end
  end

  assign cs_mnt_valid  = mnt_valid_q;
  assign cs_mnt_op     = mnt_op_q;
  assign cs_mnt_by_way = mnt_by_way_q;
  assign cs_mnt_addr   = mnt_addr_q;
  assign cs_mnt_set    = mnt_set_q;
  assign cs_mnt_way    = mnt_way_q;

  // flush-all
  wire [3:0] flush_seen = flush_seen_q | bk_flush_done;
  wire flush_end = flush_busy_q && (&flush_seen);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_busy_q  <= 1'b0;
      flush_start_q <= 4'd0;
      flush_seen_q  <= 4'd0;
    end else begin
      flush_start_q <= {4{flush_start}};
      if (flush_start) begin
        flush_busy_q <= 1'b1;
        flush_seen_q <= 4'd0;
      end else if (flush_end) begin
        flush_busy_q <= 1'b0;
        flush_seen_q <= 4'd0;
      end else if (flush_busy_q) begin
        flush_seen_q <= flush_seen;
      end
    end
  end

  assign cs_flush_start = flush_start_q;

  // patrol scrub
  wire scrub_enable = scrub_ctrl_q[0];
  wire [SCRUB_COUNT_W-1:0] scrub_period = (scrub_interval_q[23:6] == 18'd0) ? SCRUB_MIN :
      scrub_interval_q[23:0];
  wire scrub_due = scrub_enable && scrub_count_q == SCRUB_LAST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_count_q <= SCRUB_MIN;
      scrub_tick_q  <= 4'd0;
    end else begin
      scrub_tick_q <= {4{scrub_due}};
      if (!scrub_enable || scrub_due) begin
        scrub_count_q <= scrub_period;
      end else begin
        scrub_count_q <= scrub_count_q - SCRUB_LAST;
      end
    end
  end

  assign cs_scrub_tick = scrub_tick_q;

  // interrupt status
  wire [IRQ_W-1:0] irq_set;
  assign irq_set[IRQ_DATA]           = hit_data;
  assign irq_set[IRQ_FATAL]          = hit_fatal;
  assign irq_set[IRQ_READ_RESPONSE]  = hit_read_response;
  assign irq_set[IRQ_WRITE_RESPONSE] = hit_write_response;
  assign irq_set[IRQ_OVERFLOW]       = hit_overflow;
  assign irq_set[IRQ_MNT_DONE]       = mnt_end;
  assign irq_set[IRQ_FLUSH_DONE]     = flush_end;
  wire [IRQ_W-1:0] irq_clear = write_irq_status ? command_bits[IRQ_W-1:0] : {IRQ_W{1'b0}};

  // an event in the cycle of its clear keeps the bit set
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_W{1'b0}};
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  yl2_csr_errlog #(
      .SETS(SETS)
  ) u_errlog (
      .clk               (clk),
      .rst_n             (rst_n),
      .bk_err_valid      (bk_err_valid),
      .bk_err_lost       (bk_err_lost),
      .bk_err_lost_addr  (bk_err_lost_addr),
      .bk_err_kind       (bk_err_kind),
      .bk_err_addr       (bk_err_addr),
      .bk_err_way        (bk_err_way),
      .bk_err_syndrome   (bk_err_syndrome),
      .bk_err_beat       (bk_err_beat),
      .clear             (log_clear),
      .log_valid         (log_valid),
      .log_overflow      (log_overflow),
      .log_kind          (log_kind),
      .log_bank          (log_bank),
      .log_way           (log_way),
      .log_beat          (log_beat),
      .log_syndrome      (log_syndrome),
      .log_addr          (log_addr),
      .log_set           (log_set),
      .lost_valid        (lost_valid),
      .lost_addr         (lost_addr),
      .hit_data          (hit_data),
      .hit_fatal         (hit_fatal),
      .hit_read_response (hit_read_response),
      .hit_write_response(hit_write_response),
      .hit_overflow      (hit_overflow)
  );

  yl2_csr_count u_count (
      .clk          (clk),
      .rst_n        (rst_n),
      .bk_event     (bk_event),
      .pf_drop_valid(pf_drop_valid),
      .pf_drop_bank (pf_drop_bank),
      .clear        (counter_clear),
      .select_bank  (apb_paddr[8:7]),
      .select_event (apb_paddr[6:3]),
      .sample       (respond),
      .low_read_done(counter_low_read),
      .select_low   (counter_low),
      .select_high  (counter_high)
  );

endmodule
