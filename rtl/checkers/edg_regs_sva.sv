module edg_regs_sva
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS    = 8,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter bit          COHERENT     = 1'b1
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            apb_psel_i,
    input logic                                            apb_penable_i,
    input logic                                            apb_pwrite_i,
    input logic            [  APB_ADDR_W-1:0]              apb_paddr_i,
    input logic            [  APB_DATA_W-1:0]              apb_pwdata_i,
    input logic            [APB_DATA_W/8-1:0]              apb_pstrb_i,
    input logic            [  APB_DATA_W-1:0]              apb_prdata_o,
    input logic                                            apb_pready_o,
    input logic                                            apb_pslverr_o,
    input logic                                            ready_q,
    input logic                                            write_access,
    input logic                                            commit,
    input config_t                                         regs_config_o,
    input logic                                            regs_extent_command_valid_o,
    input trace_config_t                                   regs_trace_config_o,
    input trace_command_t                                  regs_trace_command_o,
    input logic            [   TIMEOUT_W-1:0]              regs_replay_timeout_o,
    input logic            [NUM_CHANNELS-1:0][COUNT_W-1:0] regs_replay_length_o,
    input logic            [       IRQ_W-1:0]              irq_status_q,
    input logic            [       IRQ_W-1:0]              irq_enable_q,
    input logic            [       IRQ_W-1:0]              irq_set,
    input logic            [       IRQ_W-1:0]              irq_clear,
    input logic                                            pool_irq_o,
    input trace_status_t                                   trace_regs_status_i,
    input trace_counters_t [NUM_CHANNELS-1:0]              log_regs_counters_i,
    input walk_status_t    [NUM_CHANNELS-1:0]              filter_regs_walk_status_i,
    input host_state_t     [   NUM_HOSTS-1:0]              ingress_regs_state_i
);

  default clocking @(posedge clk);
  endclocking
  // the reset gates the properties and clears the count model
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // outputs quiet in reset from its second clock edge on. A simulation that starts from a random
  // state with the synchronized reset already low sees no falling edge, so its flops reset only at
  // the first clock edge.
  logic reset_edges_seen;
  initial reset_edges_seen = 1'b0;
  always @(posedge clk) reset_edges_seen <= 1'b1;

  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) reset_edges_seen && !rst_n && $past(
      !rst_n
  ) |-> !apb_pready_o && !pool_irq_o && !regs_extent_command_valid_o &&
      (regs_trace_command_o == '0));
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

  // trace fields and replay settings move only on a register write
  a_trace_config_on_write :
  assert property ($changed(regs_trace_config_o) |-> $past(write_access));
  a_replay_timeout_on_write :
  assert property ($changed(regs_replay_timeout_o) |-> $past(write_access));
  a_replay_length_on_write :
  assert property ($changed(regs_replay_length_o) |-> $past(write_access));

  // commands pulse one cycle after a write with its low byte strobed
  a_command_pulse :
  assert property (regs_extent_command_valid_o |=> !regs_extent_command_valid_o);
  a_trace_command_pulse :
  assert property (regs_trace_command_o != '0 |=> regs_trace_command_o == '0);
  a_trace_command_after_write :
  assert property (regs_trace_command_o != '0 |-> $past(write_access && apb_pstrb_i[0]));

  // interrupt status moves only on its events and its clearing writes
  a_irq_set_by_event :
  assert property ($past(rst_n) |-> (irq_status_q & ~$past(irq_status_q) & ~$past(irq_set)) == '0);
  a_irq_cleared_by_write :
  assert property ($past(
      rst_n
  ) |-> ($past(
      irq_status_q
  ) & ~irq_status_q & ~$past(
      irq_clear
  )) == '0);
  a_irq_event_wins :
  assert property ($past(rst_n) |-> ($past(irq_set) & ~irq_status_q) == '0);
  a_irq_follows_status :
  assert property ($past(rst_n) |-> pool_irq_o == $past(|(irq_status_q & irq_enable_q)));

  // damage reads return the state of the setup phase
  logic read_done;

  assign read_done = apb_pready_o && !apb_pwrite_i && !apb_pslverr_o;

  a_damaged_status_read :
  assert property (read_done && apb_paddr_i == REG_TRACE_STATUS |-> apb_prdata_o[9] == $past(
      trace_regs_status_i.damaged
  ));

  // the filter's registers are unmapped without it
  logic filter_address;

  assign filter_address = (apb_paddr_i == REG_SNOOP_TIMEOUT) || (apb_paddr_i == REG_EVICT_RESERVE)
                       || (apb_paddr_i == REG_WALK_STATUS) || (apb_paddr_i == REG_SNOOP_TIMEOUTS)
                       || (apb_paddr_i[APB_ADDR_W-1:8] == REG_FILTER_BASE[APB_ADDR_W-1:8]);

  // walk status of the lowest busy channel, host only for a fatal host's walk
  logic [APB_DATA_W-1:0] walk_word;

  always_comb begin
    walk_word = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (filter_regs_walk_status_i[c].busy) begin
        walk_word = {
          25'd0,
          (filter_regs_walk_status_i[c].reason == WALK_FATAL) ? filter_regs_walk_status_i[c].host
                                                              : 3'd0,
          3'(filter_regs_walk_status_i[c].reason),
          1'b1
        };
      end
    end
  end

  // hosts made fatal with cause 10, counted here from the host states alone
  logic [ NUM_HOSTS-1:0] fatal_before_q;
  logic [ NUM_HOSTS-1:0] snoop_timeout_rises;
  logic [APB_DATA_W-1:0] snoop_timeouts_model_q;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_rise
    assign snoop_timeout_rises[h] = ingress_regs_state_i[h].fatal && !fatal_before_q[h]
                                 && (ingress_regs_state_i[h].cause == FATAL_SNOOP_TIMEOUT);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_before_q         <= '0;
      snoop_timeouts_model_q <= '0;
    end else begin
      for (int h = 0; h < NUM_HOSTS; h++) fatal_before_q[h] <= ingress_regs_state_i[h].fatal;
      snoop_timeouts_model_q <= snoop_timeouts_model_q + APB_DATA_W'(unsigned'($countones(
          snoop_timeout_rises
      )));
    end
  end

  if (COHERENT) begin : g_filter
    a_walk_status_read :
    assert property (read_done && apb_paddr_i == REG_WALK_STATUS |-> apb_prdata_o == $past(
        walk_word
    ));
    a_snoop_timeouts_read :
    assert property (read_done && apb_paddr_i == REG_SNOOP_TIMEOUTS |-> apb_prdata_o == $past(
        snoop_timeouts_model_q
    ));
  end else begin : g_no_filter
    a_filter_unmapped :
    assert property (apb_pready_o && filter_address |-> apb_pslverr_o);
    a_filter_config_fixed :
    assert property ($stable(regs_config_o.snoop_timeout) && $stable(regs_config_o.evict_reserve));
  end


  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_damage
    localparam logic [APB_ADDR_W-1:0] BLOCK = REG_CHANNEL_BASE + APB_ADDR_W'(c) * REG_CHANNEL_STRIDE;

    a_damaged_low_read :
    assert property (read_done && apb_paddr_i == BLOCK + CREG_TRACE_DAMAGED_LO |->
        apb_prdata_o == $past(
        log_regs_counters_i[c].damage.line[APB_DATA_W-1:0]
    ));
    a_damaged_high_read :
    assert property (read_done && apb_paddr_i == BLOCK + CREG_TRACE_DAMAGED_HI |->
        apb_prdata_o[31] == $past(
        log_regs_counters_i[c].damage.valid
    ) && apb_prdata_o[30:POOL_LINE_W-APB_DATA_W] == '0 &&
        apb_prdata_o[POOL_LINE_W-APB_DATA_W-1:0] == $past(
        log_regs_counters_i[c].damage.line[POOL_LINE_W-1:APB_DATA_W]
    ));
  end

endmodule

bind edg_regs edg_regs_sva #(
    .NUM_HOSTS   (NUM_HOSTS),
    .NUM_CHANNELS(NUM_CHANNELS),
    .COHERENT    (COHERENT)
) u_regs_sva (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .apb_psel_i                 (apb_psel_i),
    .apb_penable_i              (apb_penable_i),
    .apb_pwrite_i               (apb_pwrite_i),
    .apb_paddr_i                (apb_paddr_i),
    .apb_pwdata_i               (apb_pwdata_i),
    .apb_pstrb_i                (apb_pstrb_i),
    .apb_prdata_o               (apb_prdata_o),
    .apb_pready_o               (apb_pready_o),
    .apb_pslverr_o              (apb_pslverr_o),
    .ready_q                    (ready_q),
    .write_access               (write_access),
    .commit                     (commit),
    .regs_config_o              (regs_config_o),
    .regs_extent_command_valid_o(regs_extent_command_valid_o),
    .regs_trace_config_o        (regs_trace_config_o),
    .regs_trace_command_o       (regs_trace_command_o),
    .regs_replay_timeout_o      (regs_replay_timeout_o),
    .regs_replay_length_o       (regs_replay_length_o),
    .irq_status_q               (irq_status_q),
    .irq_enable_q               (irq_enable_q),
    .irq_set                    (irq_set),
    .irq_clear                  (irq_clear),
    .pool_irq_o                 (pool_irq_o),
    .trace_regs_status_i        (trace_regs_status_i),
    .log_regs_counters_i        (log_regs_counters_i),
    .filter_regs_walk_status_i  (filter_regs_walk_status_i),
    .ingress_regs_state_i       (ingress_regs_state_i)
);

// the snoop timeout count steps by the hosts made fatal with cause 10 in the cycle before
module edg_regs_filter_sva
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [ NUM_HOSTS-1:0] snoop_timeout_hosts_i,
    input logic [APB_DATA_W-1:0] snoop_timeouts
);

  default clocking @(posedge clk);
  endclocking
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  a_snoop_timeouts_step :
  assert property ($past(
      rst_n
  ) |-> snoop_timeouts == $past(
      snoop_timeouts
  ) + APB_DATA_W'(unsigned'($countones(
      $past(snoop_timeout_hosts_i)
  ))));

endmodule

bind edg_regs_filter edg_regs_filter_sva #(
    .NUM_HOSTS(NUM_HOSTS)
) u_regs_filter_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .snoop_timeout_hosts_i(snoop_timeout_hosts_i),
    .snoop_timeouts       (snoop_timeouts)
);
