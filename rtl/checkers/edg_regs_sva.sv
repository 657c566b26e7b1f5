module edg_regs_sva
  import edg_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     apb_psel_i,
    input logic                     apb_penable_i,
    input logic                     apb_pwrite_i,
    input logic    [APB_ADDR_W-1:0] apb_paddr_i,
    input logic    [APB_DATA_W-1:0] apb_pwdata_i,
    input logic    [APB_DATA_W-1:0] apb_prdata_o,
    input logic                     apb_pready_o,
    input logic                     apb_pslverr_o,
    input logic                     ready_q,
    input logic                     commit,
    input config_t                  regs_config_o,
    input logic                     regs_extent_command_valid_o,
    input logic    [     IRQ_W-1:0] irq_status_q,
    input logic    [     IRQ_W-1:0] irq_enable_q,
    input logic                     pool_irq_o
);

  default clocking @(posedge clk);
  endclocking
  // the reset only gates the properties here, it drives no flop
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // outputs held in reset from its second edge on; a simulation that starts from a random state with
  // the synchronized reset already low sees no falling edge, so its flops reset only at the first edge
  logic reset_edges_seen;
  initial reset_edges_seen = 1'b0;
  always @(posedge clk) reset_edges_seen <= 1'b1;

  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) reset_edges_seen && !rst_n && $past(
      !rst_n
  ) |-> !apb_pready_o && !pool_irq_o && !regs_extent_command_valid_o);
  /* verilator lint_on SYNCASYNCNET */

  // requester side of the handshake
  a_enable_after_setup :
  assert property (apb_psel_i && apb_penable_i |-> $past(apb_psel_i));
  a_stable_in_access :
  assert property (apb_psel_i && apb_penable_i |-> $stable(
      apb_paddr_i
  ) && $stable(
      apb_pwrite_i
  ) && (!apb_pwrite_i || $stable(
      apb_pwdata_i
  )));
  a_enable_drops :
  assert property (apb_pready_o |=> !apb_penable_i);

  // completer side
  a_ready_in_access :
  assert property (apb_pready_o == (apb_psel_i && apb_penable_i && ready_q));
  a_no_wait_states :
  assert property (apb_psel_i && apb_penable_i && $past(rst_n) |-> apb_pready_o);
  a_error_with_ready :
  assert property (apb_pslverr_o |-> apb_pready_o);
  a_error_reads_zero :
  assert property (apb_pslverr_o && !apb_pwrite_i |-> apb_prdata_o == '0);

  // shadowed configuration moves only on a commit
  a_config_on_commit :
  assert property ($changed(regs_config_o) |-> $past(commit));

  // commands and interrupt
  a_command_pulse :
  assert property (regs_extent_command_valid_o |=> !regs_extent_command_valid_o);
  a_irq_follows_status :
  assert property ($past(rst_n) |-> pool_irq_o == $past(|(irq_status_q & irq_enable_q)));

endmodule

bind edg_regs edg_regs_sva u_regs_sva (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .apb_psel_i                 (apb_psel_i),
    .apb_penable_i              (apb_penable_i),
    .apb_pwrite_i               (apb_pwrite_i),
    .apb_paddr_i                (apb_paddr_i),
    .apb_pwdata_i               (apb_pwdata_i),
    .apb_prdata_o               (apb_prdata_o),
    .apb_pready_o               (apb_pready_o),
    .apb_pslverr_o              (apb_pslverr_o),
    .ready_q                    (ready_q),
    .commit                     (commit),
    .regs_config_o              (regs_config_o),
    .regs_extent_command_valid_o(regs_extent_command_valid_o),
    .irq_status_q               (irq_status_q),
    .irq_enable_q               (irq_enable_q),
    .pool_irq_o                 (pool_irq_o)
);
