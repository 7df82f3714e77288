module yl2_csr_sva #(
    parameter int SETS    = 512,
    parameter int PREF_EN = 1,
    parameter int PART_EN = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    init_done,
    input logic                    apb_psel,
    input logic                    apb_penable,
    input logic                    apb_pwrite,
    input logic [            11:0] apb_paddr,
    input logic [            31:0] apb_pwdata,
    input logic [             3:0] apb_pstrb,
    input logic [            31:0] apb_prdata,
    input logic                    apb_pready,
    input logic                    apb_pslverr,
    input logic                    irq,
    input logic [            17:0] cfg_class_of_src,
    input logic [            63:0] cfg_way_mask,
    input logic                    cfg_pref_en,
    input logic [             3:0] cfg_pref_degree,
    input logic [             3:0] cs_mnt_valid,
    input logic [             3:0] bk_mnt_ready,
    input logic [             2:0] cs_mnt_op,
    input logic                    cs_mnt_by_way,
    input logic [            47:0] cs_mnt_addr,
    input logic [$clog2(SETS)-1:0] cs_mnt_set,
    input logic [             3:0] cs_mnt_way,
    input logic [             3:0] bk_mnt_done,
    input logic [             3:0] cs_flush_start,
    input logic [             3:0] bk_flush_done,
    input logic [             3:0] cs_scrub_tick,
    input logic [             1:0] mnt_state_q,
    input logic [             1:0] mnt_bank_q,
    input logic                    mnt_busy,
    input logic                    mnt_accepted,
    input logic                    mnt_start,
    input logic                    flush_busy_q,
    input logic                    flush_start,
    input logic                    command_busy,
    input logic [             6:0] irq_status_q,
    input logic [             6:0] irq_enable_q,
    input logic                    log_valid,
    input logic                    log_overflow,
    input logic                    log_clear,
    input logic [             3:0] log_kind,
    input logic [            47:0] log_addr
);

  localparam logic [1:0] MNT_IDLE = 2'd0;
  localparam logic [1:0] MNT_SEND = 2'd1;
  localparam logic [1:0] MNT_WAIT = 2'd2;
  localparam int SCRUB_MIN = 64;

  `include "dv/sva/yl2_sva_clocking.svh"

  // bus master rules
  setup_then_access :
  assert property (apb_psel && !apb_penable |=> apb_psel && apb_penable);
  access_fields_stable :
  assert property (apb_psel && !(apb_penable && apb_pready) |=> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ));

  // slave response
  ready_only_in_access :
  assert property (apb_pready |-> apb_psel && apb_penable);
  ready_after_setup :
  assert property (apb_psel && !apb_penable && init_done |=> apb_pready);
  no_ready_before_init :
  assert property (!init_done |-> !apb_pready && !irq);
  error_only_with_ready :
  assert property (apb_pslverr |-> apb_pready);
  read_data_only_on_read :
  assert property (!(apb_pready && !apb_pwrite) |-> apb_prdata == 32'd0);
  unmapped_offset_errors :
  assert property (apb_pready && (apb_paddr[1:0] != 2'b00 || apb_paddr[11:10] != 2'b00) |->
                   apb_pslverr);
  ident_read_only :
  assert property (apb_pready && apb_pwrite && apb_paddr == 12'h000 |-> apb_pslverr);
  command_refused_while_busy :
  assert property (apb_psel && !apb_penable && init_done && apb_pwrite && command_busy &&
                   (apb_paddr == 12'h05C || apb_paddr == 12'h070) |=> apb_pslverr);

  // maintenance handshake
  mnt_valid_one_bank :
  assert property ($onehot0(cs_mnt_valid));
  mnt_valid_while_sending :
  assert property ((cs_mnt_valid != 4'd0) == (mnt_state_q == MNT_SEND));
  mnt_valid_held :
  assert property ((cs_mnt_valid & ~bk_mnt_ready) != 4'd0 |=> $stable(
      cs_mnt_valid
  ) && $stable(
      cs_mnt_op
  ) && $stable(
      cs_mnt_by_way
  ) && $stable(
      cs_mnt_addr
  ) && $stable(
      cs_mnt_set
  ) && $stable(
      cs_mnt_way
  ));
  mnt_valid_bank_matches :
  assert property (cs_mnt_valid != 4'd0 |-> cs_mnt_valid[mnt_bank_q]);
  mnt_op_legal :
  assert property (cs_mnt_valid != 4'd0 |-> cs_mnt_op >= 3'd1 && cs_mnt_op <= 3'd3);
  mnt_address_form_bank :
  assert property (cs_mnt_valid != 4'd0 && !cs_mnt_by_way |-> cs_mnt_addr[7:6] == mnt_bank_q &&
                   cs_mnt_addr[5:0] == 6'd0);
  mnt_done_from_accepted_bank :
  assert property (bk_mnt_done != 4'd0 |-> bk_mnt_done == (4'd1 << mnt_bank_q) &&
                   (mnt_state_q == MNT_WAIT || (mnt_state_q == MNT_SEND && mnt_accepted)));
  mnt_start_when_idle :
  assert property (mnt_start |-> !command_busy ##1 mnt_busy);

  // flush-all
  flush_start_when_idle :
  assert property (flush_start |-> !command_busy ##1 flush_busy_q && cs_flush_start == 4'hF);
  flush_start_one_cycle :
  assert property (cs_flush_start != 4'd0 |=> cs_flush_start == 4'd0);
  flush_start_every_bank :
  assert property (cs_flush_start == 4'd0 || cs_flush_start == 4'hF);
  flush_done_while_busy :
  assert property (bk_flush_done != 4'd0 |-> flush_busy_q);
  one_command_at_a_time :
  assert property (!(mnt_busy && flush_busy_q));

  // patrol scrub
  scrub_tick_every_bank :
  assert property (cs_scrub_tick == 4'd0 || cs_scrub_tick == 4'hF);
  scrub_tick_spacing :
  assert property (cs_scrub_tick[0] |=> !cs_scrub_tick[0] [* SCRUB_MIN - 1]);

  // interrupt
  irq_registered_level :
  assert property (1'b1 |=> irq == $past(|(irq_status_q & irq_enable_q)));

  // error log
  log_held_until_clear :
  assert property (log_valid && !log_clear |=> log_valid && $stable(log_kind) && $stable(log_addr));
  overflow_needs_entry :
  assert property (log_overflow |-> log_valid);
  log_kind_loggable :
  assert property (log_valid |-> log_kind == 4'd1 || log_kind == 4'd3 || log_kind == 4'd4 ||
                   log_kind == 4'd5);

  // build options
  if (PART_EN == 0) begin : gen_no_part
    no_partition_config :
    assert property (cfg_class_of_src == 18'd0 && cfg_way_mask == 64'd0);
  end
  if (PREF_EN == 0) begin : gen_no_pref
    no_prefetch_enable :
    assert property (!cfg_pref_en);
  end
  prefetch_degree_ceiling :
  assert property (cfg_pref_degree <= 4'd8);

endmodule

bind yl2_csr yl2_csr_sva #(
    .SETS   (SETS),
    .PREF_EN(PREF_EN),
    .PART_EN(PART_EN)
) u_csr_sva (.*);
