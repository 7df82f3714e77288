module yl2_csr_errlog_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] event_valid_q,
    input logic [3:0] event_lost_q,
    input logic [191:0] event_lost_addr_q,
    input logic       several_events,
    input logic       log_open,
    input logic       clear,
    input logic       log_valid,
    input logic       log_overflow,
    input logic [1:0] log_bank,
    input logic       hit_overflow,
    input logic       lost_valid,
    input logic [47:0] lost_addr
);

  `include "dv/sva/yl2_sva_clocking.svh"

  wire any_event = event_valid_q != 4'd0;
  wire any_lost = event_lost_q != 4'd0;

  logic [3:0] valid_d;
  always_ff @(posedge clk) valid_d <= event_valid_q;

  // an error is logged alone or sets the overflow bit
  error_logged_or_overflow :
  assert property (any_event |=> log_valid && (log_overflow || ($past(
      log_open
  ) && !$past(
      several_events
  ) && !$past(
      any_lost
  ))));
  error_logged_from_lowest_bank :
  assert property (any_event && log_open |=> valid_d[log_bank] &&
                   (valid_d & ((4'd1 << log_bank) - 4'd1)) == 4'd0);

  // a lost error arrives with an older one of its bank and always overflows
  lost_beside_event :
  assert property ((event_lost_q & ~event_valid_q) == 4'd0);
  lost_error_sets_overflow :
  assert property (any_lost |=> log_overflow);
  lost_error_raises_status :
  assert property (any_lost |-> hit_overflow);

  // the first lost error after a clear is kept until the next clear
  function automatic logic [47:0] lowest_lost_addr(logic [3:0] lost, logic [191:0] addr);
    for (int b = 0; b < 4; b++) if (lost[b]) return addr[b*48+:48];
    return 48'd0;
  endfunction

  lost_address_taken :
  assert property (any_lost && (!lost_valid || clear) |=> lost_valid &&
                   lost_addr == lowest_lost_addr($past(event_lost_q), $past(event_lost_addr_q)));
  lost_address_kept :
  assert property (lost_valid && !clear |=> lost_valid && $stable(lost_addr));
  lost_address_cleared :
  assert property (clear && !any_lost |=> !lost_valid);
  lost_address_has_cause :
  assert property (!lost_valid ##1 lost_valid |-> $past(any_lost));

  // overflow appears only with an event and stays until the clear
  overflow_raises_status :
  assert property (!log_overflow ##1 log_overflow |-> $past(hit_overflow));
  overflow_held_until_clear :
  assert property (log_overflow && !clear |=> log_overflow);
  overflow_has_cause :
  assert property (!log_overflow ##1 log_overflow |-> $past(any_event));

endmodule

bind yl2_csr_errlog yl2_csr_errlog_sva u_csr_errlog_sva (.*);
