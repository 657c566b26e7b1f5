module edg_extent_table_sva
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned NUM_CHANNELS = 4,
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
    input logic                                                 map_read,
    input extent_cmd_e                                          cmd_q,
    input logic                                                 finish,
    input logic                                                 release_coherent,
    input logic                                                 release_mixed,
    input logic                                                 release_clear_q,
    input logic                                                 reverse_read,
    input logic                                                 reverse_write,
    input extent_walk_t                                         extent_filter_walk_o,
    input logic           [NUM_CHANNELS-1:0]                    walk_reported,
    input logic           [NUM_CHANNELS-1:0]                    walk_reported_q,
    input logic                                                 walk_done,
    input reverse_write_t                                       extent_filter_reverse_o,
    input extent_entry_t                                        new_entry_q,
    input logic           [EXTENT_INDEX_W-1:0]                  index_q,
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

  // a net of its own keeps lint from reading rst_n as a synchronous reset here
  logic in_reset;

  assign in_reset = !rst_n;

  default disable iff (in_reset);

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

  // steps of the running release
  logic [1:0] flips_q;
  logic       walk_requested_q;
  logic       walk_done_q;
  logic       reverse_read_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flips_q             <= '0;
      walk_requested_q    <= 1'b0;
      walk_done_q         <= 1'b0;
      reverse_read_seen_q <= 1'b0;
    end else if (command_accept) begin
      flips_q             <= '0;
      walk_requested_q    <= 1'b0;
      walk_done_q         <= 1'b0;
      reverse_read_seen_q <= 1'b0;
    end else begin
      if (reverse_read) reverse_read_seen_q <= 1'b1;
      if (map_write && (cmd_q == EXT_CMD_RELEASE)) flips_q <= flips_q + 1'b1;
      if (extent_filter_walk_o.valid) walk_requested_q <= 1'b1;
      if (walk_done) walk_done_q <= 1'b1;
    end
  end

  a_plain_release_flips_once :
  assert property (
      map_write && (cmd_q == EXT_CMD_RELEASE) && !release_coherent |-> (flips_q == 2'd0));
  a_coherent_release_flips_twice :
  assert property (
      map_write && (cmd_q == EXT_CMD_RELEASE) && release_coherent
      |-> (flips_q == {1'b0, release_clear_q}));
  a_second_flip_after_walk :
  assert property (map_write && (cmd_q == EXT_CMD_RELEASE) && (flips_q != 2'd0) |-> walk_done_q);
  a_walk_after_first_drain :
  assert property (
      extent_filter_walk_o.valid
      |-> release_coherent && (flips_q == 2'd1) && !walk_requested_q && !release_clear_q);
  a_walk_done_requested :
  assert property (
      (walk_reported != '0) |-> walk_requested_q && !walk_done_q && !extent_filter_walk_o.valid);
  a_walk_reported_once :
  assert property ((walk_reported & walk_reported_q) == '0);
  a_walk_done_after_every_channel :
  assert property (walk_done |-> (walk_reported | walk_reported_q) == '1);
  a_walk_done_taken :
  assert property (walk_requested_q && !walk_done_q && (walk_reported | walk_reported_q) == '1
                   |-> walk_done);
  a_clear_pass_after_walk :
  assert property ($rose(release_clear_q) |-> $past(walk_done));
  a_release_end_order :
  assert property (
      finish && (cmd_q == EXT_CMD_RELEASE) && (flips_q != 2'd0)
      |-> release_coherent ? (walk_done_q && (flips_q == 2'd2)) : (flips_q == 2'd1));
  a_walk_pool_extent_held :
  assert property (
      walk_requested_q && extent_regs_state_o.busy |-> $stable(extent_filter_walk_o.pool_extent));

  // reverse map
  a_reverse_write_by_command :
  assert property (
      reverse_write
      |-> extent_init_done_o && extent_regs_state_o.busy
          && ((map_write && (cmd_q == EXT_CMD_ADD))
              || (finish && release_coherent && walk_done_q && (flips_q == 2'd2))));
  a_reverse_read_by_command :
  assert property (
      reverse_read |-> extent_init_done_o && extent_regs_state_o.busy && !reverse_write);
  a_reverse_write_after_read :
  assert property (reverse_write |-> reverse_read_seen_q);
  a_releasing_write_after_verify :
  assert property (
      map_write && (cmd_q == EXT_CMD_RELEASE) && release_coherent |-> reverse_read_seen_q);
  a_mixed_release_not_written :
  assert property (map_write && (cmd_q == EXT_CMD_RELEASE) |-> !release_mixed);
  a_reverse_copy_on_coherent_add :
  assert property (
      map_write && (cmd_q == EXT_CMD_ADD) && new_entry_q.coherent
      |=> extent_filter_reverse_o.valid
          && (extent_filter_reverse_o.pool_extent == $past(new_entry_q.pool_extent))
          && (extent_filter_reverse_o.index == $past(index_q)));
  a_reverse_copy_only_on_add :
  assert property (
      extent_filter_reverse_o.valid |-> $past(map_write && (cmd_q == EXT_CMD_ADD) && new_entry_q.coherent));

  a_add_reads_with_map :
  assert property (reverse_read && (cmd_q == EXT_CMD_ADD) |-> map_read);

  c_release_drain :
  cover property (map_write && (cmd_q == EXT_CMD_RELEASE));
  c_coherent_release :
  cover property (finish && release_coherent);

endmodule

bind edg_extent_table edg_extent_table_sva #(
    .NUM_HOSTS  (NUM_HOSTS),
    .NUM_CHANNELS(NUM_CHANNELS),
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
    .map_read                      (map_read),
    .cmd_q                         (cmd_q),
    .finish                        (finish),
    .release_coherent              (release_coherent),
    .release_mixed                 (release_mixed),
    .release_clear_q               (release_clear_q),
    .reverse_read                  (reverse_read),
    .reverse_write                 (reverse_write),
    .extent_filter_walk_o          (extent_filter_walk_o),
    .walk_reported                 (walk_reported),
    .walk_reported_q               (walk_reported_q),
    .walk_done                     (walk_done),
    .extent_filter_reverse_o       (extent_filter_reverse_o),
    .new_entry_q                   (new_entry_q),
    .index_q                       (index_q),
    .command_idle                  (command_idle),
    .command_accept                (command_accept),
    .command_refuse                (command_refuse),
    .refuse_status                 (refuse_status),
    .regs_extent_command_valid_i   (regs_extent_command_valid_i),
    .extent_regs_state_o           (extent_regs_state_o),
    .extent_regs_done_o            (extent_regs_done_o)
);
