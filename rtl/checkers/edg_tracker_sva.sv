module edg_tracker_sva
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned TRACKERS = 192,
    localparam int unsigned ENTRY_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1,
    localparam int unsigned STAGING_CREDIT_W = $clog2(STAGING_DEPTH + 1),
    localparam int unsigned SOURCES = NUM_HOSTS + 1
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] regs_tracker_reserve_i,
    input logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] regs_tracker_cap_i,
    input logic [TRACKER_COUNT_W-1:0] regs_tracker_log_reserve_i,

    // allocation
    input logic [NUM_HOSTS-1:0] tracker_arbiter_entry_ok_o,
    input logic tracker_arbiter_log_entry_ok_o,
    input logic [TRACKER_ID_W-1:0] tracker_arbiter_free_entry_o,
    input logic arbiter_tracker_alloc_i,
    input logic [REQUESTER_ID_W-1:0] arbiter_tracker_alloc_requester_i,
    input grant_t arbiter_tracker_grant_i,
    input logic [TRACKERS-1:0] entry_pool,
    input logic entry_offer_valid,
    input logic [ENTRY_W-1:0] entry_offer,
    input logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] entry_used,
    input logic [TRACKER_COUNT_W-1:0] log_used,
    input logic move_free,
    input logic [ENTRY_W-1:0] move_free_entry,
    input logic [HOST_ID_W-1:0] move_free_host,
    input logic move_valid,
    input logic [ENTRY_W-1:0] move_entry,

    // completion
    input logic [1:0] complete_valid,
    input logic [1:0][ENTRY_W-1:0] complete_entry,
    input logic [1:0][TRACKERS-1:0] complete_hit,
    input logic [1:0] log_free,
    input logic [1:0][ENTRY_W-1:0] log_free_entry,
    input logic [COMPLETE_PORTS-1:0] ready_push,
    input logic [COMPLETE_PORTS-1:0][ENTRY_W-1:0] ready_entry,
    input complete_t [COMPLETE_PORTS-1:0] final_complete,
    input complete_t evicted,
    input logic buffer_write,
    input logic [ENTRY_W-1:0] buffer_write_address,
    input logic buffer_read,
    input logic [ENTRY_W-1:0] buffer_read_address,

    // trace ring
    input log_wdata_read_t tracker_log_wdata_read_o,
    input log_rdata_t tracker_log_rdata_o,
    input logic tracker_log_write_done_o,
    input wdata_read_t tracker_ingress_wdata_read_o,
    input logic select_valid,
    input logic [SOURCES-1:0] select_source,

    // issue
    input logic hazard_tracker_issue_valid,
    input logic [TRACKER_ID_W-1:0] hazard_tracker_issue_entry,
    input logic tracker_hazard_issue_ready_o,
    input logic issue_own,
    input logic command_overflow,
    input logic beat_overflow,

    // axi4
    input logic pool_mem_awvalid_o,
    input logic mem_pool_awready_i,
    input logic [TRACKER_ID_W-1:0] pool_mem_awid_o,
    input logic [AXI_ADDR_W-1:0] pool_mem_awaddr_o,
    input logic pool_mem_wvalid_o,
    input logic mem_pool_wready_i,
    input logic [DATA_W-1:0] pool_mem_wdata_o,
    input logic [MASK_W-1:0] pool_mem_wstrb_o,
    input logic pool_mem_wuser_o,
    input logic mem_pool_bvalid_i,
    input logic pool_mem_bready_o,
    input logic [TRACKER_ID_W-1:0] mem_pool_bid_i,
    input logic pool_mem_arvalid_o,
    input logic mem_pool_arready_i,
    input logic [TRACKER_ID_W-1:0] pool_mem_arid_o,
    input logic [AXI_ADDR_W-1:0] pool_mem_araddr_o,
    input logic mem_pool_rvalid_i,
    input logic pool_mem_rready_o,
    input logic [TRACKER_ID_W-1:0] mem_pool_rid_i,

    // staging
    input logic [NUM_HOSTS-1:0][STAGING_CREDIT_W-1:0] staging_credit,

    // ready lists
    input logic [ENTRY_W-1:0] ready_next[TRACKERS],
    input logic [NUM_HOSTS-1:0][ENTRY_W-1:0] ready_head,
    input logic [NUM_HOSTS-1:0][ENTRY_W-1:0] ready_second,
    input logic [NUM_HOSTS-1:0][ENTRY_W-1:0] ready_tail,
    input logic [NUM_HOSTS-1:0] ready_listed,
    input logic [NUM_HOSTS-1:0] ready_deep
);

  default clocking cb @(posedge clk);
  endclocking
  // verilator lint_off SYNCASYNCNET
  // the checker samples the asynchronous reset to disable its properties
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // entry arrays need not be a power of two deep, so indices are checked against the depth
  function automatic logic in_range(input logic [ENTRY_W-1:0] entry);
    return int'(entry) < TRACKERS;
  endfunction

  logic ar_take;
  logic aw_take;
  logic w_take;
  logic r_take;
  logic b_take;

  assign ar_take = pool_mem_arvalid_o && mem_pool_arready_i;
  assign aw_take = pool_mem_awvalid_o && mem_pool_awready_i;
  assign w_take  = pool_mem_wvalid_o && mem_pool_wready_i;
  assign r_take  = mem_pool_rvalid_i && pool_mem_rready_o;
  assign b_take  = mem_pool_bvalid_i && pool_mem_bready_o;

  // handshake stability
  a_ar_stable :
  assert property (pool_mem_arvalid_o && !mem_pool_arready_i |=> pool_mem_arvalid_o && $stable(
      pool_mem_arid_o
  ) && $stable(
      pool_mem_araddr_o
  ));
  a_aw_stable :
  assert property (pool_mem_awvalid_o && !mem_pool_awready_i |=> pool_mem_awvalid_o && $stable(
      pool_mem_awid_o
  ) && $stable(
      pool_mem_awaddr_o
  ));
  a_w_stable :
  assert property (pool_mem_wvalid_o && !mem_pool_wready_i |=> pool_mem_wvalid_o && $stable(
      pool_mem_wdata_o
  ) && $stable(
      pool_mem_wstrb_o
  ) && $stable(
      pool_mem_wuser_o
  ));
  a_one_command :
  assert property (!(pool_mem_arvalid_o && pool_mem_awvalid_o));
  a_ready_out_of_reset :
  assert property ($past(rst_n) |-> pool_mem_rready_o && pool_mem_bready_o);

  // w never ahead of its aw
  int aw_ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) aw_ahead_q <= 0;
    else aw_ahead_q <= aw_ahead_q + int'(aw_take) - int'(w_take);
  end

  a_w_after_aw :
  assert property (pool_mem_wvalid_o |-> (aw_ahead_q > 0) || (aw_ahead_q == 0 && pool_mem_awvalid_o));

  // entry shadow state
  logic [TRACKERS-1:0] allocated_q;
  logic [TRACKERS-1:0] issued_q;
  logic [TRACKERS-1:0] read_out_q;
  logic [TRACKERS-1:0] write_out_q;
  logic [TRACKERS-1:0] completed_q;
  logic [TRACKERS-1:0] log_q;
  logic [TRACKERS-1:0] log_write_q;
  logic [LOG_INDEX_W-1:0] log_index_q[TRACKERS];
  logic [ENTRY_W-1:0] alloc_entry;
  logic [ENTRY_W-1:0] grant_entry;
  logic [ENTRY_W-1:0] issue_entry;
  logic [ENTRY_W-1:0] ar_entry;
  logic [ENTRY_W-1:0] aw_entry;
  logic [ENTRY_W-1:0] r_entry;
  logic [ENTRY_W-1:0] b_entry;
  logic issue_take;
  logic log_alloc;
  logic [TRACKERS-1:0] entry_free;

  assign alloc_entry = tracker_arbiter_free_entry_o[ENTRY_W-1:0];
  assign grant_entry = arbiter_tracker_grant_i.entry[ENTRY_W-1:0];
  assign issue_entry = hazard_tracker_issue_entry[ENTRY_W-1:0];
  assign ar_entry = pool_mem_arid_o[ENTRY_W-1:0];
  assign aw_entry = pool_mem_awid_o[ENTRY_W-1:0];
  assign r_entry = mem_pool_rid_i[ENTRY_W-1:0];
  assign b_entry = mem_pool_bid_i[ENTRY_W-1:0];
  assign issue_take = hazard_tracker_issue_valid && tracker_hazard_issue_ready_o;
  assign log_alloc = arbiter_tracker_alloc_i &&
      arbiter_tracker_alloc_requester_i == REQUESTER_ID_W'(NUM_HOSTS);

  always_comb begin
    entry_free = entry_pool;
    if (entry_offer_valid) entry_free[entry_offer] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      issued_q <= '0;
      read_out_q <= '0;
      write_out_q <= '0;
      completed_q <= '0;
      log_q <= '0;
      log_write_q <= '0;
    end else begin
      if (arbiter_tracker_alloc_i) begin
        allocated_q[alloc_entry] <= 1'b1;
        log_q[alloc_entry] <= log_alloc;
      end
      if (arbiter_tracker_grant_i.valid) begin
        log_write_q[grant_entry] <= arbiter_tracker_grant_i.header.opcode != OP_RD;
        log_index_q[grant_entry] <= {
          arbiter_tracker_grant_i.header.slot, arbiter_tracker_grant_i.header.tag
        };
      end
      // A write-back or poison write ahead of the commit's own access does not complete it. An
      // eviction without a command completes and is freed in one cycle, so the free comes last.
      for (int k = 0; k < COMPLETE_PORTS; k++) begin
        if (final_complete[k].valid) completed_q[final_complete[k].entry[ENTRY_W-1:0]] <= 1'b1;
      end
      if (move_free) begin
        allocated_q[move_free_entry] <= 1'b0;
        issued_q[move_free_entry] <= 1'b0;
        completed_q[move_free_entry] <= 1'b0;
      end
      for (int side = 0; side < 2; side++) begin
        if (log_free[side]) begin
          allocated_q[log_free_entry[side]] <= 1'b0;
          issued_q[log_free_entry[side]] <= 1'b0;
          completed_q[log_free_entry[side]] <= 1'b0;
        end
      end
      if (evicted.valid) begin
        allocated_q[evicted.entry[ENTRY_W-1:0]] <= 1'b0;
        issued_q[evicted.entry[ENTRY_W-1:0]] <= 1'b0;
        completed_q[evicted.entry[ENTRY_W-1:0]] <= 1'b0;
      end
      if (issue_take && issue_own) issued_q[issue_entry] <= 1'b1;
      if (ar_take) read_out_q[ar_entry] <= 1'b1;
      if (aw_take) write_out_q[aw_entry] <= 1'b1;
      if (r_take) read_out_q[r_entry] <= 1'b0;
      if (b_take) write_out_q[b_entry] <= 1'b0;
    end
  end

  // allocation
  a_alloc_requester :
  assert property (arbiter_tracker_alloc_i |->
      arbiter_tracker_alloc_requester_i <= REQUESTER_ID_W'(NUM_HOSTS + 1));
  a_free_entry_range :
  assert property (arbiter_tracker_alloc_i |-> tracker_arbiter_free_entry_o < TRACKER_ID_W'(TRACKERS));
  a_free_entry_free :
  assert property (arbiter_tracker_alloc_i |-> !allocated_q[alloc_entry] && entry_free[alloc_entry]);
  a_offer_outside_pool :
  assert property (entry_offer_valid |-> in_range(entry_offer) && !entry_pool[entry_offer]);
  a_free_list_shadow :
  assert property (entry_free == ~allocated_q);
  a_nothing_free :
  assert property (entry_free == '0 |->
      tracker_arbiter_entry_ok_o == '0 && !tracker_arbiter_log_entry_ok_o);
  a_grant_follows_alloc :
  assert property (arbiter_tracker_alloc_i |=> arbiter_tracker_grant_i.valid &&
      grant_entry == $past(
      alloc_entry
  ) && arbiter_tracker_grant_i.requester == $past(
      arbiter_tracker_alloc_requester_i
  ));

  // use counts against the shadow and the cap
  logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] used_model_q;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    localparam int unsigned HOST = h;
    logic host_alloc;
    logic host_free;

    assign host_alloc = arbiter_tracker_alloc_i &&
        arbiter_tracker_alloc_requester_i == REQUESTER_ID_W'(HOST);
    assign host_free = move_free && move_free_host == HOST_ID_W'(HOST);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) used_model_q[h] <= '0;
      else
        used_model_q[h] <= used_model_q[h] + TRACKER_COUNT_W'(host_alloc) -
          TRACKER_COUNT_W'(host_free);
    end

    a_alloc_entry_ok :
    assert property (host_alloc |-> tracker_arbiter_entry_ok_o[h]);
    a_used_model :
    assert property (entry_used[h] == used_model_q[h]);
    a_used_cap :
    assert property ($stable(
        regs_tracker_cap_i[h]
    ) && $stable(
        regs_tracker_reserve_i[h]
    ) && $past(
        $stable(regs_tracker_cap_i[h]) && $stable(regs_tracker_reserve_i[h])
    ) |-> entry_used[h] <= regs_tracker_cap_i[h] || entry_used[h] <= regs_tracker_reserve_i[h]);
    a_staging_credit :
    assert property (staging_credit[h] <= STAGING_CREDIT_W'(STAGING_DEPTH));
  end

  // log requester use, never above its reserve
  logic [TRACKER_COUNT_W-1:0] log_used_model_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_used_model_q <= '0;
    end else begin
      log_used_model_q <= log_used_model_q + TRACKER_COUNT_W'(log_alloc) -
          TRACKER_COUNT_W'(log_free[0]) - TRACKER_COUNT_W'(log_free[1]);
    end
  end

  a_log_alloc_entry_ok :
  assert property (log_alloc |-> tracker_arbiter_log_entry_ok_o);
  a_log_used_model :
  assert property (log_used == log_used_model_q);
  // a reserve lowered by a commit can leave entries above it, and those only drain
  a_log_used_reserve :
  assert property ($stable(
      regs_tracker_log_reserve_i
  ) && $past(
      $stable(regs_tracker_log_reserve_i)
  ) && (log_used > regs_tracker_log_reserve_i) |-> log_used <= $past(
      log_used
  ));

  // log entries bypass the read-data buffer, the ready lists and staging
  for (genvar side = 0; side < 2; side++) begin : g_side
    a_complete_index :
    assert property (complete_valid[side] |-> in_range(complete_entry[side]));

    // copies of the beat's index: the decoded one and the one sent to the hazard unit
    a_complete_hit :
    assert property (complete_valid[side] |->
        complete_hit[side] == (TRACKERS'(1'b1) << complete_entry[side]));
    a_complete_copy :
    assert property (complete_valid[side] |->
        final_complete[side].entry[ENTRY_W-1:0] == complete_entry[side]);
    a_log_free :
    assert property (log_free[side] |-> in_range(
        log_free_entry[side]
    ) && log_q[log_free_entry[side]] && allocated_q[log_free_entry[side]] &&
        completed_q[log_free_entry[side]]);
    a_log_free_every :
    assert property (complete_valid[side] && log_q[complete_entry[side]] |=> log_free[side] &&
        log_free_entry[side] == $past(
        complete_entry[side]
    ));
    a_log_free_only :
    assert property (log_free[side] |-> $past(complete_valid[side]));
  end

  for (genvar port = 0; port < COMPLETE_PORTS; port++) begin : g_port
    a_ready_host_only :
    assert property (ready_push[port] |-> in_range(ready_entry[port]) && !log_q[ready_entry[port]]);
    a_final_once :
    assert property (final_complete[port].valid |-> in_range(
        final_complete[port].entry[ENTRY_W-1:0]
    ) && allocated_q[final_complete[port].entry[ENTRY_W-1:0]] &&
        !completed_q[final_complete[port].entry[ENTRY_W-1:0]]);
  end

  a_move_host_only :
  assert property (move_free |-> !log_q[move_free_entry]);
  a_buffer_host_only :
  assert property (buffer_write |-> in_range(buffer_write_address) && !log_q[buffer_write_address]);
  a_buffer_read_index :
  assert property (buffer_read |-> in_range(buffer_read_address));
  a_move_index :
  assert property (move_valid |-> in_range(move_entry));
  a_log_rdata :
  assert property (tracker_log_rdata_o.valid == log_free[0]);
  a_log_rdata_index :
  assert property (tracker_log_rdata_o.valid |->
      tracker_log_rdata_o.index == log_index_q[log_free_entry[0]]);
  a_log_write_done :
  assert property (tracker_log_write_done_o == log_free[1]);

  // spill data is asked of the ring one cycle after the issue, never of a host bank
  logic                   issue_log_write;
  logic [LOG_INDEX_W-1:0] issue_log_index;

  assign issue_log_write = issue_take && log_q[issue_entry] && log_write_q[issue_entry];
  assign issue_log_index = log_index_q[issue_entry];

  a_log_wdata_read :
  assert property (issue_log_write |=>
      tracker_log_wdata_read_o.valid && tracker_log_wdata_read_o.index == $past(
      issue_log_index
  ));
  a_log_wdata_read_only :
  assert property (tracker_log_wdata_read_o.valid |-> $past(issue_log_write));
  a_bank_read_host_only :
  assert property (tracker_ingress_wdata_read_o.valid |-> issue_take && !log_q[issue_entry]);
  a_select_one_hot :
  assert property (select_valid |-> $onehot(select_source));

  // the second register always matches the link behind the head
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_ready
    a_ready_index :
    assert property (ready_listed[h] |-> in_range(ready_head[h]) && in_range(ready_tail[h]));
    a_ready_second_index :
    assert property (ready_deep[h] |-> in_range(ready_second[h]));
    a_ready_second :
    assert property (ready_deep[h] |-> ready_listed[h] && ready_head[h] != ready_tail[h] &&
        ready_next[ready_head[h]] == ready_second[h]);
    a_ready_single :
    assert property (ready_listed[h] && !ready_deep[h] |-> ready_head[h] == ready_tail[h]);
  end

  // issue and ids
  a_issue_allocated :
  assert property (issue_take |-> hazard_tracker_issue_entry < TRACKER_ID_W'(TRACKERS) &&
      allocated_q[issue_entry] && !issued_q[issue_entry] && !completed_q[issue_entry]);
  a_skid_overflow :
  assert property (!command_overflow && !beat_overflow);
  a_ar_unique :
  assert property (ar_take |-> pool_mem_arid_o < TRACKER_ID_W'(TRACKERS) &&
      allocated_q[ar_entry] && !read_out_q[ar_entry] && !write_out_q[ar_entry] &&
      !completed_q[ar_entry]);
  a_aw_unique :
  assert property (aw_take |-> pool_mem_awid_o < TRACKER_ID_W'(TRACKERS) &&
      allocated_q[aw_entry] && !read_out_q[aw_entry] && !write_out_q[aw_entry] &&
      !completed_q[aw_entry]);
  a_r_outstanding :
  assert property (r_take |-> mem_pool_rid_i < TRACKER_ID_W'(TRACKERS) && read_out_q[r_entry]);
  a_b_outstanding :
  assert property (b_take |-> mem_pool_bid_i < TRACKER_ID_W'(TRACKERS) && write_out_q[b_entry]);

  // one response per entry, only after its completion
  a_one_response :
  assert property (move_free |-> allocated_q[move_free_entry] && completed_q[move_free_entry]);

  // No two live host entries answer one host and tag, so each granted request is answered once.
  logic [TRACKERS-1:0] host_live_q;
  logic [REQUESTER_ID_W-1:0] live_requester_q[TRACKERS];
  logic [TAG_W-1:0] live_tag_q[TRACKERS];
  logic grant_tag_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_live_q <= '0;
    end else begin
      if (move_free) host_live_q[move_free_entry] <= 1'b0;
      if (arbiter_tracker_grant_i.valid) begin
        host_live_q[grant_entry] <= arbiter_tracker_grant_i.requester < REQUESTER_ID_W'(NUM_HOSTS);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arbiter_tracker_grant_i.valid) begin
      live_requester_q[grant_entry] <= arbiter_tracker_grant_i.requester;
      live_tag_q[grant_entry] <= arbiter_tracker_grant_i.header.tag;
    end
  end

  always_comb begin
    grant_tag_taken = 1'b0;
    for (int unsigned e = 0; e < TRACKERS; e++) begin
      if (host_live_q[e] && (live_requester_q[e] == arbiter_tracker_grant_i.requester) &&
          (live_tag_q[e] == arbiter_tracker_grant_i.header.tag)) begin
        grant_tag_taken = 1'b1;
      end
    end
  end

  a_entry_tag_unique :
  assert property (arbiter_tracker_grant_i.valid &&
      (arbiter_tracker_grant_i.requester < REQUESTER_ID_W'(NUM_HOSTS)) |-> !grant_tag_taken);

  // commands go to AR or AW in the order the hazard unit issued them
  logic [31:0] issue_count_q;
  logic [31:0] issue_number_q[TRACKERS];
  logic [TRACKERS-1:0] waiting_axi_q;
  logic command_passes;
  logic [ENTRY_W-1:0] command_entry;

  assign command_entry = ar_take ? ar_entry : aw_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_count_q <= '0;
      waiting_axi_q <= '0;
    end else begin
      if (issue_take) issue_count_q <= issue_count_q + 1'b1;
      if (ar_take || aw_take) waiting_axi_q[command_entry] <= 1'b0;
      if (issue_take) waiting_axi_q[issue_entry] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_take) issue_number_q[issue_entry] <= issue_count_q;
  end

  always_comb begin
    command_passes = 1'b0;
    for (int unsigned e = 0; e < TRACKERS; e++) begin
      if ((ar_take || aw_take) && waiting_axi_q[e] && (ENTRY_W'(e) != command_entry) &&
          (issue_number_q[e] < issue_number_q[command_entry])) begin
        command_passes = 1'b1;
      end
    end
  end

  a_command_issued :
  assert property ((ar_take || aw_take) |-> waiting_axi_q[command_entry]);
  a_command_order :
  assert property (!command_passes);

endmodule

bind edg_tracker edg_tracker_sva #(
    .NUM_HOSTS(NUM_HOSTS),
    .TRACKERS (TRACKERS)
) u_tracker_sva (
    .clk(clk),
    .rst_n(rst_n),
    .regs_tracker_reserve_i(regs_tracker_reserve_i),
    .regs_tracker_cap_i(regs_tracker_cap_i),
    .regs_tracker_log_reserve_i(regs_tracker_log_reserve_i),
    .tracker_arbiter_entry_ok_o(tracker_arbiter_entry_ok_o),
    .tracker_arbiter_log_entry_ok_o(tracker_arbiter_log_entry_ok_o),
    .tracker_arbiter_free_entry_o(tracker_arbiter_free_entry_o),
    .arbiter_tracker_alloc_i(arbiter_tracker_alloc_i),
    .arbiter_tracker_alloc_requester_i(arbiter_tracker_alloc_requester_i),
    .arbiter_tracker_grant_i(arbiter_tracker_grant_i),
    .entry_pool(u_entries.pool_q),
    .entry_offer_valid(u_entries.offer_valid_q),
    .entry_offer(u_entries.offer_entry_q),
    .entry_used(u_entries.used_q),
    .log_used(u_entries.log_used_q),
    .move_free(move_free),
    .move_free_entry(move_free_entry),
    .move_free_host(move_free_host),
    .move_valid(u_ready.move1_valid_q),
    .move_entry(move_index),
    .complete_valid(u_complete.beat1_valid_q),
    .complete_entry(complete_index[1:0]),
    .complete_hit(u_complete.beat1_hit_q),
    .log_free(log_free),
    .log_free_entry(log_free_entry),
    .ready_push(ready_push),
    .ready_entry(ready_entry),
    .final_complete(tracker_hazard_complete_o),
    .evicted(evicted),
    .buffer_write(buffer_write),
    .buffer_write_address(buffer_write_address),
    .buffer_read(buffer_read),
    .buffer_read_address(buffer_read_address),
    .tracker_log_wdata_read_o(tracker_log_wdata_read_o),
    .tracker_log_rdata_o(tracker_log_rdata_o),
    .tracker_log_write_done_o(tracker_log_write_done_o),
    .tracker_ingress_wdata_read_o(issue_wdata_read),
    .select_valid                     (u_issue.stage_valid_q[2] && u_issue.stage_q[2].write &&
                                       !u_issue.stage_q[2].poison),
    .select_source(u_issue.stage_q[2].source),
    .hazard_tracker_issue_valid(command.valid),
    .hazard_tracker_issue_entry(command.entry),
    .tracker_hazard_issue_ready_o(1'b1),
    .issue_own(command_kind == COMMAND_OWN),
    .command_overflow                 (u_issue.u_command_queue.store_push &&
                                       u_issue.u_command_queue.u_store.full_o &&
                                       !u_issue.u_command_queue.store_pop),
    .beat_overflow                    (u_issue.u_beat_queue.store_push &&
                                       u_issue.u_beat_queue.u_store.full_o &&
                                       !u_issue.u_beat_queue.store_pop),
    .pool_mem_awvalid_o(pool_mem_awvalid_o),
    .mem_pool_awready_i(mem_pool_awready_i),
    .pool_mem_awid_o(pool_mem_awid_o),
    .pool_mem_awaddr_o(pool_mem_awaddr_o),
    .pool_mem_wvalid_o(pool_mem_wvalid_o),
    .mem_pool_wready_i(mem_pool_wready_i),
    .pool_mem_wdata_o(pool_mem_wdata_o),
    .pool_mem_wstrb_o(pool_mem_wstrb_o),
    .pool_mem_wuser_o(pool_mem_wuser_o),
    .mem_pool_bvalid_i(mem_pool_bvalid_i),
    .pool_mem_bready_o(pool_mem_bready_o),
    .mem_pool_bid_i(mem_pool_bid_i),
    .pool_mem_arvalid_o(pool_mem_arvalid_o),
    .mem_pool_arready_i(mem_pool_arready_i),
    .pool_mem_arid_o(pool_mem_arid_o),
    .pool_mem_araddr_o(pool_mem_araddr_o),
    .mem_pool_rvalid_i(mem_pool_rvalid_i),
    .pool_mem_rready_o(pool_mem_rready_o),
    .mem_pool_rid_i(mem_pool_rid_i),
    .staging_credit(u_ready.credit_q),
    .ready_next(u_ready.next_q),
    .ready_head(u_ready.head_q),
    .ready_second(u_ready.second_q),
    .ready_tail(u_ready.tail_q),
    .ready_listed(u_ready.listed_q),
    .ready_deep(u_ready.deep_q)
);

module edg_tracker_snoop_sva
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS = 8,
    parameter  int unsigned TRACKERS  = 192,
    localparam int unsigned ENTRY_W   = (TRACKERS > 1) ? $clog2(TRACKERS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [TRACKERS-1:0] released,
    input logic [TRACKERS-1:0] slot_need,
    input logic [TRACKERS-1:0] slot_held,
    input logic [TRACKERS-1:0] slot_index,
    input logic [TRACKERS-1:0] slot_ready,
    input logic [TRACKERS-1:0] slot_ready_index,
    input logic [TRACKERS-1:0] parked,
    input logic [TRACKERS-1:0] strict,
    input logic [TRACKERS-1:0] finished,
    input logic [TRACKERS-1:0] evicted_hit,
    input logic [TRACKERS-1:0] answered,
    input logic [TRACKERS-1:0] load_hit,
    input logic [TRACKERS-1:0] grant_hit,
    input logic [TRACKERS-1:0] owner_valid,
    input logic [HOST_ID_W-1:0] owner[TRACKERS],
    input logic [NUM_HOSTS-1:0][TRACKERS-1:0] to_push,
    input logic [NUM_HOSTS-1:0][TRACKERS-1:0] pending,
    input logic [NUM_HOSTS-1:0][TRACKERS-1:0] push_hit,
    input logic [NUM_HOSTS-1:0][OWNER_SLOTS-1:0] slot_busy,
    input snoop_t [NUM_HOSTS-1:0] sequencer_ready_snoop_o,
    input logic [NUM_HOSTS-1:0] ready_sequencer_snoop_room_i,
    input logic [NUM_HOSTS-1:0] ingress_tracker_fatal_i,
    input answer_t [NUM_HOSTS-1:0] ingress_tracker_answer_i,
    input filter_plan_t filter_tracker_plan_i,
    input logic strict_hold,
    input logic tracker_hazard_issue_ready_o,
    input issue_t hazard_tracker_issue_i,
    input logic quiet_accept,
    input logic [ENTRY_W-1:0] quiet_accept_entry,
    input complete_t sequencer_complete_quiet_o,
    input logic [TRACKERS-1:0] coherent,
    input logic [TRACKERS-1:0] quiet,
    input logic [TRACKERS-1:0] direct,
    input logic hazard_quiet,
    input logic hazard_direct,
    input logic command_valid,
    input logic command_done,
    input logic [ENTRY_W-1:0] command_entry,
    input logic [ENTRY_W-1:0] issue_entry,
    input issue_t sequencer_issue_command_o
);

  default clocking @(posedge clk);
  endclocking
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // every owner slot marked busy is held by exactly one entry of its host
  logic [NUM_HOSTS-1:0][OWNER_SLOTS-1:0] slot_holders_match;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      for (int unsigned s = 0; s < OWNER_SLOTS; s++) begin
        int unsigned holders;
        holders = 0;
        for (int unsigned e = 0; e < TRACKERS; e++) begin
          if (slot_held[e] && owner[e] == HOST_ID_W'(h) && slot_index[e] == 1'(s)) holders++;
        end
        slot_holders_match[h][s] = (holders == (slot_busy[h][s] ? 1 : 0));
      end
    end
  end

  a_owner_slot_holders :
  assert property (slot_holders_match == '1);

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    localparam int unsigned HOST = h;
    logic [ ENTRY_W-1:0] entry;
    logic [TRACKERS-1:0] push_expected;

    assign entry = sequencer_ready_snoop_o[h].entry[ENTRY_W-1:0];

    // the lowest released entry that still owes the host its snoop and is not waiting for a slot
    always_comb begin
      push_expected = '0;
      if (ready_sequencer_snoop_room_i[h] && !ingress_tracker_fatal_i[h]) begin
        for (int e = TRACKERS - 1; e >= 0; e--) begin
          if (released[e] && to_push[h][e] &&
              !(slot_need[e] && !slot_ready[e] && owner[e] == HOST_ID_W'(HOST))) begin
            push_expected = '0;
            push_expected[e] = 1'b1;
          end
        end
      end
    end

    a_push_lowest :
    assert property (push_hit[h] == push_expected);
    a_push_message :
    assert property (sequencer_ready_snoop_o[h].valid == (push_hit[h] != '0) &&
        (!sequencer_ready_snoop_o[h].valid || push_hit[h][entry]));
    a_push_expects :
    assert property (sequencer_ready_snoop_o[h].valid |->
        sequencer_ready_snoop_o[h].answer.expects_data ==
        (owner_valid[entry] && owner[entry] == HOST_ID_W'(HOST)) &&
        sequencer_ready_snoop_o[h].answer.owner_slot_valid ==
        (sequencer_ready_snoop_o[h].answer.expects_data && slot_need[entry]));

    // one snoop per entry and host, never two outstanding, only once the commit is released
    a_push_onehot :
    assert property ($onehot0(push_hit[h]));
    a_push_released :
    assert property ((push_hit[h] & ~released) == '0);
    a_push_once :
    assert property ((push_hit[h] & (pending[h] | ~to_push[h])) == '0);
    a_push_room :
    assert property (sequencer_ready_snoop_o[h].valid |-> ready_sequencer_snoop_room_i[h] &&
        !ingress_tracker_fatal_i[h]);
    a_push_slot :
    assert property (sequencer_ready_snoop_o[h].valid &&
        sequencer_ready_snoop_o[h].answer.owner_slot_valid |-> slot_ready[entry] &&
        sequencer_ready_snoop_o[h].answer.owner_slot == slot_ready_index[entry]);
    a_data_to_owner :
    assert property (sequencer_ready_snoop_o[h].valid &&
        sequencer_ready_snoop_o[h].kind == SNOOP_DATA |->
        owner_valid[entry] && owner[entry] == HOST_ID_W'(HOST) &&
        sequencer_ready_snoop_o[h].answer.expects_data);
    a_fatal_clears :
    assert property (ingress_tracker_fatal_i[h] |=> to_push[h] == '0 && pending[h] == '0);
    a_answer_pending :
    assert property (ingress_tracker_answer_i[h].valid |->
        pending[h][ingress_tracker_answer_i[h].entry[ENTRY_W-1:0]]);
  end

  // Each host owes an entry an answer from the plan that snoops it until the answer arrives or
  // the host is fatal, which counts it as answered. The entry waits exactly for those.
  logic [NUM_HOSTS-1:0][TRACKERS-1:0] owed_q;
  logic [NUM_HOSTS-1:0][TRACKERS-1:0] sent_q;
  logic [NUM_HOSTS-1:0][TRACKERS-1:0] answer_hit;
  logic [NUM_HOSTS-1:0][TRACKERS-1:0] plan_hit;
  logic [TRACKERS-1:0] owing;

  // an entry number past the last entry shifts the bit out, so it names no entry
  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      answer_hit[h] = ingress_tracker_answer_i[h].valid ?
          TRACKERS'(1) << ingress_tracker_answer_i[h].entry : '0;
      plan_hit[h] = filter_tracker_plan_i.valid && filter_tracker_plan_i.snoop[h] != SNOOP_NONE ?
          TRACKERS'(1) << filter_tracker_plan_i.entry : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      sent_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        owed_q[h] <= ingress_tracker_fatal_i[h] ? '0 :
            ((owed_q[h] & ~answer_hit[h]) | plan_hit[h]) & ~grant_hit;
        sent_q[h] <= ingress_tracker_fatal_i[h] ? '0 :
            ((sent_q[h] & ~answer_hit[h]) | push_hit[h]) & ~grant_hit;
      end
    end
  end

  always_comb begin
    owing = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) owing = owing | owed_q[h];
  end

  a_waits_owed :
  assert property ((to_push | pending) == owed_q);
  a_pending_sent :
  assert property (pending == sent_q);
  a_load_owed :
  assert property ((load_hit & owing) == '0);

  // a command is loaded only once every answer is in, and strict issue holds later commits
  a_load_answered :
  assert property ((load_hit & ~(answered & parked)) == '0);
  a_load_onehot :
  assert property ($onehot0(load_hit));
  a_strict_hold :
  assert property (strict_hold && !quiet_accept |-> !tracker_hazard_issue_ready_o);
  a_strict_hold_entries :
  assert property (strict_hold == ((parked & strict & ~finished) != '0));
  // a commit whose CMP joined the ready list at its release leaves the issue register next
  a_quiet_taken :
  assert property (quiet_accept |-> hazard_tracker_issue_i.valid && tracker_hazard_issue_ready_o &&
      hazard_tracker_issue_i.entry[ENTRY_W-1:0] == quiet_accept_entry);
  a_slot_need_held :
  assert property ((slot_held & ~slot_need) == '0);
  a_grant_idle :
  assert property ((grant_hit & slot_held) == '0);

  // a completed eviction waits for no command, so it holds strict issue no longer
  logic [TRACKERS-1:0] evicted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) evicted_q <= '0;
    else evicted_q <= (evicted_q & ~grant_hit) | evicted_hit;
  end

  a_evicted_finished :
  assert property ((evicted_q & parked & ~finished) == '0);

  // the flags and entry registered for the issue path equal those of the entry they stand for
  logic [ENTRY_W-1:0] hazard_entry;

  assign hazard_entry = hazard_tracker_issue_i.entry[ENTRY_W-1:0];

  a_issue_flags :
  assert property (hazard_tracker_issue_i.valid |->
      hazard_quiet == (coherent[hazard_entry] && quiet[hazard_entry]) &&
      hazard_direct == (!coherent[hazard_entry] || direct[hazard_entry]));
  a_issue_entry :
  assert property (sequencer_issue_command_o.valid |->
      issue_entry == ((command_valid && !command_done) ? command_entry : hazard_entry));

endmodule

bind edg_tracker_snoop edg_tracker_snoop_sva #(
    .NUM_HOSTS(NUM_HOSTS),
    .TRACKERS (TRACKERS)
) u_tracker_snoop_sva (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .released                    (released),
    .slot_need                   (slot_need_q),
    .slot_held                   (slot_held),
    .slot_index                  (slot_index),
    .slot_ready                  (slot_ready),
    .slot_ready_index            (slot_ready_index),
    .parked                      (parked_q),
    .strict                      (strict_q),
    .answered                    (answered),
    .load_hit                    (load_hit),
    .grant_hit                   (grant_hit),
    .owner_valid                 (owner_valid_q),
    .owner                       (owner_q),
    .to_push                     (to_push_q),
    .pending                     (pending_q),
    .push_hit                    (push_hit),
    .slot_busy                   (u_slots.busy_q),
    .sequencer_ready_snoop_o     (sequencer_ready_snoop_o),
    .ready_sequencer_snoop_room_i(ready_sequencer_snoop_room_i),
    .ingress_tracker_fatal_i     (ingress_tracker_fatal_i),
    .ingress_tracker_answer_i    (ingress_tracker_answer_i),
    .filter_tracker_plan_i       (filter_tracker_plan_i),
    .strict_hold                 (strict_hold),
    .tracker_hazard_issue_ready_o(tracker_hazard_issue_ready_o),
    .hazard_tracker_issue_i      (hazard_tracker_issue_i),
    .quiet_accept                (quiet_accept_q),
    .quiet_accept_entry          (quiet_accept_entry_q),
    .sequencer_complete_quiet_o  (sequencer_complete_quiet_o),
    .finished                    (finished_q),
    .evicted_hit                 (evicted_hit),
    .coherent                    (coherent_q),
    .quiet                       (quiet_q),
    .direct                      (direct_q),
    .hazard_quiet                (hazard_quiet_q),
    .hazard_direct               (hazard_direct_q),
    .command_valid               (command_valid_q),
    .command_done                (command_done_q),
    .command_entry               (command_entry_q),
    .issue_entry                 (issue_entry_q),
    .sequencer_issue_command_o   (sequencer_issue_command_o)
);
