module edg_extent_table_sva
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned COUNT_SUM_W = EPOCH_COUNT_W + 2,
    parameter int unsigned DELTA_W = 6
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input extent_lookup_t [NUM_HOSTS-1:0]                       ingress_extent_lookup_i,
    input logic           [NUM_HOSTS-1:0]                       ingress_extent_idle_i,
    input logic           [NUM_HOSTS-1:0]                       extent_ingress_write_pending_o,
    input logic           [NUM_HOSTS-1:0]                       extent_ingress_stall_o,
    input logic                                                 extent_init_done_o,
    input logic           [NUM_HOSTS-1:0]                       lookup_served,
    input logic           [NUM_HOSTS-1:0]                       lookup_served_q1,
    input logic           [NUM_HOSTS-1:0][1:0][    DELTA_W-1:0] delta_q,
    input logic           [NUM_HOSTS-1:0][1:0][COUNT_SUM_W-1:0] count_sum,
    input logic           [NUM_HOSTS-1:0]                       epoch_q,
    input logic           [NUM_HOSTS-1:0]                       owners_q,
    input logic                                                 map_write,
    input extent_cmd_e                                          cmd_q,
    input logic                                                 command_idle,
    input logic                                                 command_accept,
    input logic                                                 command_refuse,
    input extent_status_e                                       refuse_status,
    input logic                                                 regs_extent_command_valid_i,
    input extent_state_t                                        extent_regs_state_o,
    input logic                                                 extent_regs_done_o
);

  default clocking @(posedge clk);
  endclocking
  // the reset only gates the properties here, it drives no flop
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // map clear
  a_init_done_holds :
  assert property (extent_init_done_o |=> extent_init_done_o);

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    a_lookup_after_clear :
    assert property (ingress_extent_lookup_i[h].valid |-> extent_init_done_o);

    // stalls
    a_stall_not_served :
    assert property (extent_ingress_stall_o[h] |-> !lookup_served[h]);
    a_no_result_for_stall :
    assert property (lookup_served_q1[h] |-> $past(!extent_ingress_stall_o[h]));
    a_stall_needs_idle :
    assert property (
        extent_ingress_stall_o[h] && extent_init_done_o
        |-> extent_ingress_write_pending_o[h] && ingress_extent_idle_i[h]);
    a_pending_owner :
    assert property (extent_ingress_write_pending_o[h] |-> owners_q[h]);

    // counters
    for (genvar e = 0; e < 2; e++) begin : g_epoch
      a_count_in_range :
      assert property (
          (delta_q[h][e] != '0) |-> (count_sum[h][e][COUNT_SUM_W-1:EPOCH_COUNT_W] == '0));
    end

    // epochs
    a_epoch_flip_on_release :
    assert property ($changed(
        epoch_q[h]
    ) |-> $past(
        map_write && (cmd_q == EXT_CMD_RELEASE) && owners_q[h]
    ));
  end

  // commands
  a_accept_when_idle :
  assert property (command_accept |-> command_idle && !extent_regs_state_o.busy);
  a_busy_matches_state :
  assert property (extent_regs_state_o.busy == !command_idle);
  a_accept_needs_valid :
  assert property (command_accept |-> regs_extent_command_valid_i);
  a_done_flag_with_pulse :
  assert property (extent_regs_done_o |-> extent_regs_state_o.done);
  a_accept_sets_busy :
  assert property (command_accept |=> extent_regs_state_o.busy && !extent_regs_state_o.done);
  a_status_ok_while_busy :
  assert property (
      extent_regs_state_o.busy && !extent_regs_state_o.done
      |-> extent_regs_state_o.status == EXT_STATUS_OK);
  a_write_while_busy :
  assert property (map_write |-> extent_regs_state_o.busy);
  a_refusal_shown :
  assert property (
      command_refuse
      |=> extent_regs_state_o.done && (extent_regs_state_o.status == $past(refuse_status)));

  c_release_drain :
  cover property (map_write && (cmd_q == EXT_CMD_RELEASE));

endmodule

bind edg_extent_table edg_extent_table_sva #(
    .NUM_HOSTS  (NUM_HOSTS),
    .COUNT_SUM_W(COUNT_SUM_W),
    .DELTA_W    (DELTA_W)
) u_extent_table_sva (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .ingress_extent_lookup_i       (ingress_extent_lookup_i),
    .ingress_extent_idle_i         (ingress_extent_idle_i),
    .extent_ingress_write_pending_o(extent_ingress_write_pending_o),
    .extent_ingress_stall_o        (extent_ingress_stall_o),
    .extent_init_done_o            (extent_init_done_o),
    .lookup_served                 (lookup_served),
    .lookup_served_q1              (lookup_served_q1),
    .delta_q                       (delta_q),
    .count_sum                     (count_sum),
    .epoch_q                       (epoch_q),
    .owners_q                      (owners_q),
    .map_write                     (map_write),
    .cmd_q                         (cmd_q),
    .command_idle                  (command_idle),
    .command_accept                (command_accept),
    .command_refuse                (command_refuse),
    .refuse_status                 (refuse_status),
    .regs_extent_command_valid_i   (regs_extent_command_valid_i),
    .extent_regs_state_o           (extent_regs_state_o),
    .extent_regs_done_o            (extent_regs_done_o)
);
