module edg_formal_channel
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS = 2,
    parameter  int unsigned TRACKERS  = 4,
    parameter  bit          COHERENT  = 1'b1,
    localparam int unsigned ENTRY_W   = (TRACKERS > 1) ? $clog2(TRACKERS) : 1
) (
    input logic clk,
    input logic rst_n,

    // allocation and the registered grant of the arbiter
    input  logic                                          alloc_i,
    input  logic                   [REQUESTER_ID_W-1:0]   alloc_requester_i,
    input  grant_t                                        grant_i,
    output logic                   [     NUM_HOSTS-1:0]   entry_ok_o,
    output logic                                          log_entry_ok_o,
    output logic                                          evict_entry_ok_o,
    output logic                   [  TRACKER_ID_W-1:0]   free_entry_o,
    output logic                                          hazard_ready_o,
    output logic                   [COMPLETE_PORTS-1:0]   second_done_o,
    output complete_t              [COMPLETE_PORTS-1:0]   complete_o,
    output epoch_done_t            [COMPLETE_PORTS-1:0]   extent_done_o,
    input  logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0]     reserve_i,
    input  logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0]     cap_i,
    input  logic                   [TRACKER_COUNT_W-1:0]  log_reserve_i,
    input  logic                   [TRACKER_COUNT_W-1:0]  evict_reserve_i,
    input  logic                   [     NUM_HOSTS-1:0]   fatal_i,

    // write data from the host banks
    output wdata_read_t                                   wdata_read_o,
    input  wdata_t                 [     NUM_HOSTS-1:0]   wdata_i,

    // responses toward staging
    output response_t                                     response_o,
    output logic                   [     HOST_ID_W-1:0]   response_host_o,
    output logic                   [     NUM_HOSTS-1:0]   snoop_held_o,
    input  logic                   [     NUM_HOSTS-1:0]   response_credit_i,
    input  logic                   [     NUM_HOSTS-1:0]   tags_short_i,

    // memory slave
    input logic                    mem_awready_i,
    input logic                    mem_wready_i,
    input logic                    mem_arready_i,
    input logic                    mem_bvalid_i,
    input logic [TRACKER_ID_W-1:0] mem_bid_i,
    input logic [             1:0] mem_bresp_i,
    input logic                    mem_rvalid_i,
    input logic [TRACKER_ID_W-1:0] mem_rid_i,
    input logic [             1:0] mem_rresp_i,
    input logic                    mem_ruser_i,

    // command stream, for the harness
    output logic                    arvalid_o,
    output logic [TRACKER_ID_W-1:0] arid_o,
    output logic                    awvalid_o,
    output logic [TRACKER_ID_W-1:0] awid_o,
    output logic                    ar_take_o,
    output logic                    aw_take_o,
    output logic                    r_take_o,
    output logic                    b_take_o
);

  localparam logic [REQUESTER_ID_W-1:0] LOG_REQUESTER = REQUESTER_ID_W'(NUM_HOSTS);
  localparam int unsigned QUEUE_STORE = 7;
  localparam int unsigned STORE_INDEX_W = 3;

  // units
  issue_t hazard_issue;
  complete_t hazard_release;
  logic tracker_issue_ready;
  logic awvalid;
  logic [TRACKER_ID_W-1:0] awid;
  logic wvalid;
  logic bready;
  logic arvalid;
  logic [TRACKER_ID_W-1:0] arid;
  logic rready;

  edg_hazard #(
      .TRACKERS(TRACKERS)
  ) u_hazard (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .arbiter_hazard_grant_i      (grant_i),
      .tracker_hazard_complete_i   (complete_o),
      .hazard_tracker_issue_o      (hazard_issue),
      .tracker_hazard_issue_ready_i(tracker_issue_ready),
      .hazard_tracker_release_o    (hazard_release),
      .hazard_arbiter_ready_o      (hazard_ready_o)
  );

  // No plan and no answer ever arrive, and the harnesses grant no coherent command and no
  // eviction. With COHERENT set the snoop sequencer is built but holds no entry (see the lemmas
  // below), so these proofs leave out every coherent command and its snoops.
  // verilator lint_off PINCONNECTEMPTY
  edg_tracker #(
      .NUM_HOSTS   (NUM_HOSTS),
      .TRACKERS    (TRACKERS),
      .COHERENT    (COHERENT),
      .NUM_CHANNELS(1),
      .CHANNEL     (0)
  ) u_tracker (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .regs_tracker_reserve_i           (reserve_i),
      .regs_tracker_cap_i               (cap_i),
      .regs_tracker_log_reserve_i       (log_reserve_i),
      .regs_tracker_evict_reserve_i     (evict_reserve_i),
      .tracker_arbiter_entry_ok_o       (entry_ok_o),
      .tracker_arbiter_log_entry_ok_o   (log_entry_ok_o),
      .tracker_arbiter_evict_entry_ok_o (evict_entry_ok_o),
      .tracker_arbiter_free_entry_o     (free_entry_o),
      .arbiter_tracker_alloc_i          (alloc_i),
      .arbiter_tracker_alloc_requester_i(alloc_requester_i),
      .arbiter_tracker_grant_i          (grant_i),
      .tracker_arbiter_second_done_o    (second_done_o),
      .hazard_tracker_issue_i           (hazard_issue),
      .hazard_tracker_release_i         (hazard_release),
      .tracker_hazard_issue_ready_o     (tracker_issue_ready),
      .tracker_hazard_complete_o        (complete_o),
      .tracker_extent_done_o            (extent_done_o),
      .tracker_ingress_wdata_read_o     (wdata_read_o),
      .ingress_tracker_wdata_i          (wdata_i),
      .tracker_log_wdata_read_o         (),
      .log_tracker_wdata_i              ('0),
      .tracker_log_rdata_o              (),
      .tracker_log_write_done_o         (),
      .tracker_log_write_index_o        (),
      .tracker_log_write_resp_o         (),
      .pool_mem_awvalid_o               (awvalid),
      .mem_pool_awready_i               (mem_awready_i),
      .pool_mem_awid_o                  (awid),
      .pool_mem_awaddr_o                (),
      .pool_mem_awlen_o                 (),
      .pool_mem_awsize_o                (),
      .pool_mem_awburst_o               (),
      .pool_mem_wvalid_o                (wvalid),
      .mem_pool_wready_i                (mem_wready_i),
      .pool_mem_wdata_o                 (),
      .pool_mem_wstrb_o                 (),
      .pool_mem_wlast_o                 (),
      .pool_mem_wuser_o                 (),
      .mem_pool_bvalid_i                (mem_bvalid_i),
      .pool_mem_bready_o                (bready),
      .mem_pool_bid_i                   (mem_bid_i),
      .mem_pool_bresp_i                 (mem_bresp_i),
      .pool_mem_arvalid_o               (arvalid),
      .mem_pool_arready_i               (mem_arready_i),
      .pool_mem_arid_o                  (arid),
      .pool_mem_araddr_o                (),
      .pool_mem_arlen_o                 (),
      .pool_mem_arsize_o                (),
      .pool_mem_arburst_o               (),
      .mem_pool_rvalid_i                (mem_rvalid_i),
      .pool_mem_rready_o                (rready),
      .mem_pool_rid_i                   (mem_rid_i),
      .mem_pool_rdata_i                 ('0),
      .mem_pool_rresp_i                 (mem_rresp_i),
      .mem_pool_rlast_i                 (1'b1),
      .mem_pool_ruser_i                 (mem_ruser_i),
      .tracker_response_o               (response_o),
      .tracker_response_host_o          (response_host_o),
      .tracker_ingress_snoop_held_o     (snoop_held_o),
      .response_tracker_credit_i        (response_credit_i),
      .ingress_tracker_tags_short_i     (tags_short_i),
      .tracker_regs_event_o             (),
      .filter_tracker_plan_i            ('0),
      .ingress_tracker_answer_i         ('0),
      .ingress_tracker_fatal_i          (fatal_i),
      .tracker_filter_evicted_o         (),
      .tracker_regs_coherent_o          ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // command stream
  logic ar_take;
  logic aw_take;
  logic r_take;
  logic b_take;

  assign ar_take = arvalid && mem_arready_i;
  assign aw_take = awvalid && mem_awready_i;
  assign r_take = mem_rvalid_i && rready;
  assign b_take = mem_bvalid_i && bready;

  assign arvalid_o = arvalid;
  assign arid_o = arid;
  assign awvalid_o = awvalid;
  assign awid_o = awid;
  assign ar_take_o = ar_take;
  assign aw_take_o = aw_take;
  assign r_take_o = r_take;
  assign b_take_o = b_take;

  // Memory slave. R and B name only commands taken on AR or AW and not yet answered, in any
  // order and after any delay. B is not held back until the W beat, which only widens the slave.
  logic [TRACKERS-1:0] read_out_q;
  logic [TRACKERS-1:0] write_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_out_q  <= '0;
      write_out_q <= '0;
    end else begin
      if (r_take) read_out_q[mem_rid_i[ENTRY_W-1:0]] <= 1'b0;
      if (b_take) write_out_q[mem_bid_i[ENTRY_W-1:0]] <= 1'b0;
      if (ar_take) read_out_q[arid[ENTRY_W-1:0]] <= 1'b1;
      if (aw_take) write_out_q[awid[ENTRY_W-1:0]] <= 1'b1;
    end
  end

  always_comb begin
    if (mem_rvalid_i) begin
      assume (rready && (mem_rid_i < TRACKER_ID_W'(TRACKERS)) &&
              read_out_q[mem_rid_i[ENTRY_W-1:0]]);
    end
    if (mem_bvalid_i) begin
      assume (bready && (mem_bid_i < TRACKER_ID_W'(TRACKERS)) &&
              write_out_q[mem_bid_i[ENTRY_W-1:0]]);
    end
  end

  // entry phases, kept from the events at the units' boundaries
  typedef enum logic [3:0] {
    PHASE_FREE   = 4'd0,
    PHASE_GRANT  = 4'd1,
    PHASE_H2     = 4'd2,
    PHASE_HAZARD = 4'd3,
    PHASE_ISSUE  = 4'd4,
    PHASE_STAGE1 = 4'd5,
    PHASE_STAGE2 = 4'd6,
    PHASE_QUEUED = 4'd7,
    PHASE_SENT   = 4'd8,
    PHASE_BEAT   = 4'd9,
    PHASE_DONE   = 4'd10,
    PHASE_READY  = 4'd11,
    PHASE_MOVE   = 4'd12
  } phase_e;

  phase_e phase_q[TRACKERS];
  logic [REQUESTER_ID_W-1:0] requester_q[TRACKERS];
  logic [TRACKERS-1:0] write_q;
  logic [TRACKERS-1:0] strict_q;
  logic [TAG_W-1:0] tag_q[TRACKERS];
  logic [POOL_LINE_W-1:0] line_q[TRACKERS];
  logic [TRACKERS-1:0][TRACKERS-1:0] older_q;

  logic [ENTRY_W-1:0] alloc_entry;
  logic [ENTRY_W-1:0] grant_entry;
  logic pop;
  logic [ENTRY_W-1:0] pop_entry;
  logic accept;
  logic [ENTRY_W-1:0] accept_entry;
  logic move_pick;
  logic [ENTRY_W-1:0] move_entry;

  assign alloc_entry = free_entry_o[ENTRY_W-1:0];
  assign grant_entry = grant_i.entry[ENTRY_W-1:0];
  assign pop = u_hazard.wake_pop || u_hazard.order_pop;
  assign pop_entry = u_hazard.issue_entry;
  assign accept = hazard_issue.valid && tracker_issue_ready;
  assign accept_entry = hazard_issue.entry[ENTRY_W-1:0];
  assign move_pick = u_tracker.u_ready.pick_valid;
  assign move_entry = u_tracker.u_ready.pick_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < TRACKERS; e++) phase_q[e] <= PHASE_FREE;
    end else begin
      for (int unsigned e = 0; e < TRACKERS; e++) begin
        case (phase_q[e])
          PHASE_FREE:
          if (alloc_i && (alloc_entry == ENTRY_W'(e))) phase_q[e] <= PHASE_GRANT;
          PHASE_GRANT: phase_q[e] <= PHASE_H2;
          PHASE_H2: phase_q[e] <= PHASE_HAZARD;
          PHASE_HAZARD: if (pop && (pop_entry == ENTRY_W'(e))) phase_q[e] <= PHASE_ISSUE;
          PHASE_ISSUE: if (accept && (accept_entry == ENTRY_W'(e))) phase_q[e] <= PHASE_STAGE1;
          PHASE_STAGE1: phase_q[e] <= PHASE_STAGE2;
          PHASE_STAGE2, PHASE_QUEUED: begin
            if ((ar_take && (arid == TRACKER_ID_W'(e))) || (aw_take && (awid == TRACKER_ID_W'(e))))
              phase_q[e] <= PHASE_SENT;
            else phase_q[e] <= PHASE_QUEUED;
          end
          PHASE_SENT: begin
            if ((r_take && (mem_rid_i == TRACKER_ID_W'(e))) ||
                (b_take && (mem_bid_i == TRACKER_ID_W'(e))))
              phase_q[e] <= PHASE_BEAT;
          end
          PHASE_BEAT: phase_q[e] <= PHASE_DONE;
          PHASE_DONE: phase_q[e] <= (requester_q[e] < LOG_REQUESTER) ? PHASE_READY : PHASE_FREE;
          PHASE_READY: if (move_pick && (move_entry == ENTRY_W'(e))) phase_q[e] <= PHASE_MOVE;
          PHASE_MOVE: phase_q[e] <= PHASE_FREE;
          default: phase_q[e] <= PHASE_FREE;
        endcase
      end
    end
  end

  // fields and age taken at the grant
  always_ff @(posedge clk) begin
    if (grant_i.valid) begin
      requester_q[grant_entry] <= grant_i.requester;
      write_q[grant_entry] <= grant_i.header.opcode != OP_RD;
      strict_q[grant_entry] <= grant_i.strict;
      tag_q[grant_entry] <= grant_i.header.tag;
      line_q[grant_entry] <= grant_i.header.line;
      for (int unsigned e = 0; e < TRACKERS; e++) begin
        older_q[e][grant_entry] <= (ENTRY_W'(e) != grant_entry);
        older_q[grant_entry][e] <= 1'b0;
      end
    end
  end

  // views of the units' state
  logic [TRACKERS-1:0] live;
  logic [TRACKERS-1:0] hazard_live;
  logic [TRACKERS-1:0] complete_hit;
  logic [TRACKERS-1:0] woken;
  logic [TRACKERS-1:0] successor_of_any;
  logic [TRACKERS-1:0] in_order_list;
  logic [TRACKERS-1:0] in_wake_list;
  logic [TRACKERS-1:0][2:0] order_position;
  logic [TRACKERS-1:0] in_queue;
  logic [TRACKERS-1:0][2:0] queue_position;
  logic [ENTRY_W-1:0] order_element[TRACKERS];
  logic [ENTRY_W-1:0] wake_element[TRACKERS];
  logic [ENTRY_W-1:0] queue_element[TRACKERS];
  logic [TRACKERS-1:0] queue_element_write;
  logic [TRACKERS-1:0] queue_element_valid;
  logic [3:0] order_count;
  logic [3:0] wake_count;
  logic [3:0] queue_length;
  logic [3:0] queued_count;
  logic [3:0] youngest_strict_position;

  function automatic logic [3:0] count_of(input logic [TRACKERS-1:0] flags);
    logic [3:0] count;
    count = '0;
    for (int unsigned i = 0; i < TRACKERS; i++) count = count + 4'(flags[i]);
    return count;
  endfunction

  function automatic logic [2:0] store_index(input logic [2:0] base, input int unsigned step);
    logic [3:0] index;
    index = 4'(base) + 4'(step);
    if (index >= 4'(QUEUE_STORE)) index = index - 4'(QUEUE_STORE);
    return index[2:0];
  endfunction

  always_comb begin
    for (int unsigned e = 0; e < TRACKERS; e++) begin
      live[e] = (phase_q[e] != PHASE_FREE) && (phase_q[e] != PHASE_GRANT);
      hazard_live[e] = (phase_q[e] >= PHASE_HAZARD) && (phase_q[e] <= PHASE_BEAT);
      complete_hit[e] = 1'b0;
      woken[e] = 1'b0;
      for (int unsigned k = 0; k < COMPLETE_PORTS; k++) begin
        if (complete_o[k].valid && (complete_o[k].entry == TRACKER_ID_W'(e))) complete_hit[e] = 1'b1;
        if (u_hazard.woken_valid_q[k] && (u_hazard.woken_entry_q[k] == ENTRY_W'(e))) woken[e] = 1'b1;
      end
    end
    successor_of_any = '0;
    for (int unsigned a = 0; a < TRACKERS; a++) begin
      if (u_hazard.successor_valid_q[a]) successor_of_any[u_hazard.successor_entry_q[a]] = 1'b1;
    end
  end

  // hazard issue lists, walked from their heads
  always_comb begin
    order_count = 4'(u_hazard.u_order_list.count_q);
    wake_count = 4'(u_hazard.u_wake_list.count_q);
    order_element[0] = u_hazard.u_order_list.head_q;
    wake_element[0] = u_hazard.u_wake_list.head_q;
    for (int unsigned i = 1; i < TRACKERS; i++) begin
      order_element[i] = u_hazard.next_entry_q[order_element[i-1]];
      wake_element[i] = u_hazard.next_entry_q[wake_element[i-1]];
    end
    in_order_list = '0;
    in_wake_list = '0;
    order_position = '0;
    youngest_strict_position = '0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      if (4'(i) < order_count) begin
        in_order_list[order_element[i]] = 1'b1;
        order_position[order_element[i]] = 3'(i);
        if (strict_q[order_element[i]]) youngest_strict_position = 4'(i + 1);
      end
      if (4'(i) < wake_count) in_wake_list[wake_element[i]] = 1'b1;
    end
  end

  // tracker command queue, the output register first
  typedef struct packed {
    logic                   write;
    logic [ENTRY_W-1:0]     entry;
    logic [POOL_LINE_W-1:0] line;
  } command_t;

  command_t queue_command[TRACKERS];

  always_comb begin
    logic [2:0] read_index;
    logic [3:0] stored;
    read_index = u_tracker.u_issue.u_command_queue.u_store.read_index_q;
    stored = 4'(u_tracker.u_issue.u_command_queue.u_store.count_q);
    queue_length = 4'(u_tracker.u_issue.u_command_queue.out_valid_q) + stored;
    queue_command[0] = command_t'(u_tracker.u_issue.u_command_queue.out_data_q);
    for (int unsigned i = 1; i < TRACKERS; i++) begin
      queue_command[i] = command_t'(
          u_tracker.u_issue.u_command_queue.u_store.storage_q[store_index(read_index, i - 1)]);
    end
    in_queue = '0;
    queue_position = '0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      queue_element[i] = queue_command[i].entry;
      queue_element_write[i] = queue_command[i].write;
      queue_element_valid[i] = 4'(i) < queue_length;
      if (queue_element_valid[i]) begin
        in_queue[queue_element[i]] = 1'b1;
        queue_position[queue_element[i]] = 3'(i);
      end
    end
    queued_count = '0;
    for (int unsigned e = 0; e < TRACKERS; e++) begin
      if (phase_q[e] == PHASE_QUEUED) queued_count = queued_count + 1'b1;
    end
  end

  // tracker ready lists
  logic [NUM_HOSTS-1:0][TRACKERS-1:0] in_ready_list;
  logic [NUM_HOSTS-1:0][3:0] ready_length;
  logic [NUM_HOSTS-1:0][3:0] ready_count;
  logic [ENTRY_W-1:0] ready_element[NUM_HOSTS][TRACKERS];
  logic [NUM_HOSTS-1:0] ready_distinct;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      ready_element[h][0] = u_tracker.u_ready.head_q[h];
      ready_element[h][1] = u_tracker.u_ready.second_q[h];
      for (int unsigned i = 2; i < TRACKERS; i++) begin
        ready_element[h][i] = u_tracker.u_ready.next_q[ready_element[h][i-1]];
      end
      ready_count[h] = '0;
      for (int unsigned e = 0; e < TRACKERS; e++) begin
        if ((phase_q[e] == PHASE_READY) && (requester_q[e] == REQUESTER_ID_W'(h))) begin
          ready_count[h] = ready_count[h] + 1'b1;
        end
      end
      ready_length[h] = !u_tracker.u_ready.listed_q[h] ? 4'd0 :
          (!u_tracker.u_ready.deep_q[h] ? 4'd1 : ready_count[h]);
      in_ready_list[h] = '0;
      ready_distinct[h] = 1'b1;
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        if (4'(i) < ready_length[h]) begin
          if (in_ready_list[h][ready_element[h][i]]) ready_distinct[h] = 1'b0;
          in_ready_list[h][ready_element[h][i]] = 1'b1;
        end
      end
    end
  end

  // entry identity and the absence of duplicate IDs
  always_comb begin
    if (rst_n) begin
      if (alloc_i) begin
        assert (free_entry_o < TRACKER_ID_W'(TRACKERS));
        assert (phase_q[alloc_entry] == PHASE_FREE);
      end
      if (grant_i.valid) assert (grant_i.entry < TRACKER_ID_W'(TRACKERS));
      if (ar_take || aw_take) begin
        assert ((ar_take ? arid : awid) < TRACKER_ID_W'(TRACKERS));
        assert (phase_q[ar_take ? arid[ENTRY_W-1:0] : awid[ENTRY_W-1:0]]
                inside {PHASE_STAGE2, PHASE_QUEUED});
        assert (!read_out_q[ar_take ? arid[ENTRY_W-1:0] : awid[ENTRY_W-1:0]] &&
                !write_out_q[ar_take ? arid[ENTRY_W-1:0] : awid[ENTRY_W-1:0]]);
      end
      if (pop) assert (phase_q[pop_entry] == PHASE_HAZARD);
      if (accept) assert (phase_q[accept_entry] == PHASE_ISSUE);
      if (move_pick) assert (phase_q[move_entry] == PHASE_READY);
    end
  end

`ifdef EDG_FORMAL_LEMMAS

  // Another proof may take these as given once this one has proved them for any arbiter that
  // keeps the allocation contract.
`ifdef EDG_FORMAL_CHANNEL_GIVEN
`define EDG_CHANNEL_LEMMA assume
`else
`define EDG_CHANNEL_LEMMA assert
`endif

  // lemmas: free list, grant and the hazard pipeline
  always_comb begin
    if (rst_n) begin
      if (u_tracker.u_entries.offer_valid_q) begin
        `EDG_CHANNEL_LEMMA (!u_tracker.u_entries.pool_q[u_tracker.u_entries.offer_entry_q]);
      end
      if ((entry_ok_o != '0) || log_entry_ok_o) `EDG_CHANNEL_LEMMA (u_tracker.u_entries.offer_valid_q);
      for (int unsigned e = 0; e < TRACKERS; e++) begin
        `EDG_CHANNEL_LEMMA ((phase_q[e] == PHASE_FREE) == (u_tracker.u_entries.pool_q[e] ||
            (u_tracker.u_entries.offer_valid_q &&
             (u_tracker.u_entries.offer_entry_q == ENTRY_W'(e)))));
        `EDG_CHANNEL_LEMMA ((phase_q[e] == PHASE_GRANT) == (grant_i.valid && (grant_entry == ENTRY_W'(e))));
        `EDG_CHANNEL_LEMMA ((phase_q[e] == PHASE_H2) == (u_hazard.request_h2_valid_q &&
            (u_hazard.request_h2_entry_q[ENTRY_W-1:0] == ENTRY_W'(e))));
        `EDG_CHANNEL_LEMMA (u_hazard.entry_valid_q[e] == hazard_live[e]);
        `EDG_CHANNEL_LEMMA ((phase_q[e] == PHASE_ISSUE) == (u_hazard.issue_valid_q &&
            (u_hazard.issue_entry_q[ENTRY_W-1:0] == ENTRY_W'(e))));
        `EDG_CHANNEL_LEMMA ((phase_q[e] == PHASE_STAGE1) == (u_tracker.u_issue.stage_valid_q[1] &&
            (u_tracker.u_issue.stage_q[1].entry == ENTRY_W'(e))));
        `EDG_CHANNEL_LEMMA ((phase_q[e] == PHASE_STAGE2) == (u_tracker.u_issue.stage_valid_q[2] &&
            (u_tracker.u_issue.stage_q[2].entry == ENTRY_W'(e))));
        `EDG_CHANNEL_LEMMA ((phase_q[e] == PHASE_QUEUED) == in_queue[e]);
        `EDG_CHANNEL_LEMMA (read_out_q[e] == ((phase_q[e] == PHASE_SENT) && !write_q[e]));
        `EDG_CHANNEL_LEMMA (write_out_q[e] == ((phase_q[e] == PHASE_SENT) && write_q[e]));
        `EDG_CHANNEL_LEMMA ((phase_q[e] == PHASE_MOVE) == (u_tracker.u_ready.move1_valid_q &&
            (u_tracker.u_ready.move1_entry_q == ENTRY_W'(e))));
        `EDG_CHANNEL_LEMMA (phase_q[e] <= PHASE_MOVE);
        if (live[e]) begin
          `EDG_CHANNEL_LEMMA (u_tracker.u_entries.entry_q[e].requester == requester_q[e]);
          `EDG_CHANNEL_LEMMA (u_tracker.u_entries.entry_q[e].tag == tag_q[e]);
          `EDG_CHANNEL_LEMMA ((u_tracker.u_entries.entry_q[e].opcode != OP_RD) == write_q[e]);
          `EDG_CHANNEL_LEMMA (u_tracker.u_entries.entry_q[e].opcode inside {OP_RD, OP_WR, OP_WRM});
          `EDG_CHANNEL_LEMMA (requester_q[e] <= LOG_REQUESTER);
          `EDG_CHANNEL_LEMMA (!strict_q[e] || (requester_q[e] < LOG_REQUESTER));
        end
        if (phase_q[e] == PHASE_GRANT) begin
          `EDG_CHANNEL_LEMMA (grant_i.requester <= LOG_REQUESTER);
          `EDG_CHANNEL_LEMMA (!grant_i.strict || (grant_i.requester < LOG_REQUESTER));
          `EDG_CHANNEL_LEMMA (grant_i.header.opcode inside {OP_RD, OP_WR, OP_WRM});
          `EDG_CHANNEL_LEMMA (!grant_i.header.coherent);
        end
        if (phase_q[e] == PHASE_H2) begin
          `EDG_CHANNEL_LEMMA (u_hazard.request_h2_line_q == line_q[e]);
          `EDG_CHANNEL_LEMMA (u_hazard.request_h2_strict_q == strict_q[e]);
        end
        if (hazard_live[e]) `EDG_CHANNEL_LEMMA (u_hazard.entry_line_q[e] == line_q[e]);
        if (phase_q[e] == PHASE_ISSUE) `EDG_CHANNEL_LEMMA (u_hazard.issue_line_q == line_q[e]);
        if (phase_q[e] == PHASE_STAGE1) begin
          `EDG_CHANNEL_LEMMA (u_tracker.u_issue.stage_q[1].write == write_q[e]);
          `EDG_CHANNEL_LEMMA (u_tracker.u_issue.stage_q[1].line == line_q[e]);
        end
        if (phase_q[e] == PHASE_STAGE2) begin
          `EDG_CHANNEL_LEMMA (u_tracker.u_issue.stage_q[2].write == write_q[e]);
          `EDG_CHANNEL_LEMMA (u_tracker.u_issue.stage_q[2].line == line_q[e]);
        end
      end
    end
  end

  // lemmas: without the filter no command is coherent, so the plan stage, the quiet completion
  // and the snoop queues stay empty
  always_comb begin
    if (rst_n) begin
      `EDG_CHANNEL_LEMMA (!u_hazard.request_h2_coherent_q);
      `EDG_CHANNEL_LEMMA (!u_hazard.plan_h3_valid_q && !u_hazard.plan_h3_strict_q);
      `EDG_CHANNEL_LEMMA (!u_hazard.woken_valid_q[COMPLETE_QUIET]);
      `EDG_CHANNEL_LEMMA (u_tracker.u_complete.failed_q == '0);
      `EDG_CHANNEL_LEMMA (!u_tracker.u_complete.quiet2_valid_q && !u_tracker.u_complete.quiet2_second_q);
      `EDG_CHANNEL_LEMMA (!u_tracker.u_ready.move1_snoop_q);
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        `EDG_CHANNEL_LEMMA (u_tracker.u_ready.snoop_count[h] == '0);
      end
      for (int unsigned side = 0; side < 2; side++) begin
        if (u_tracker.u_complete.done2_valid_q[side]) begin
          `EDG_CHANNEL_LEMMA (!u_tracker.u_complete.done2_q[side].is_eviction);
        end
      end
    end
  end

  // lemmas: with no coherent grant, plan or answer the snoop sequencer holds no entry, so every
  // command passes it directly
  if (COHERENT) begin : g_snoop_idle
    always_comb begin
      if (rst_n) begin
        `EDG_CHANNEL_LEMMA (u_tracker.g_snoop.u_snoop.coherent_q == '0);
        `EDG_CHANNEL_LEMMA (u_tracker.g_snoop.u_snoop.eviction_q == '0);
        `EDG_CHANNEL_LEMMA (u_tracker.g_snoop.u_snoop.quiet_q == '0);
        `EDG_CHANNEL_LEMMA (u_tracker.g_snoop.u_snoop.stale_q == '0);
        `EDG_CHANNEL_LEMMA (u_tracker.g_snoop.u_snoop.parked_q == '0);
        `EDG_CHANNEL_LEMMA (u_tracker.g_snoop.u_snoop.out_q == '0);
        `EDG_CHANNEL_LEMMA (u_tracker.g_snoop.u_snoop.finished_q == '0);
        `EDG_CHANNEL_LEMMA (u_tracker.g_snoop.u_snoop.slot_need_q == '0);
        `EDG_CHANNEL_LEMMA (u_tracker.g_snoop.u_snoop.u_slots.wait_q == '0);
        `EDG_CHANNEL_LEMMA (u_tracker.g_snoop.u_snoop.u_slots.held_q == '0);
        `EDG_CHANNEL_LEMMA (u_tracker.g_snoop.u_snoop.command_ready_q == '0);
        `EDG_CHANNEL_LEMMA (!u_tracker.g_snoop.u_snoop.command_valid_q);
        `EDG_CHANNEL_LEMMA (!u_tracker.g_snoop.u_snoop.quiet_accept_q);
        `EDG_CHANNEL_LEMMA (!u_tracker.g_snoop.u_snoop.slot_read_q);
        if (u_hazard.issue_valid_q) begin
          `EDG_CHANNEL_LEMMA (u_tracker.g_snoop.u_snoop.hazard_direct_q);
          `EDG_CHANNEL_LEMMA (!u_tracker.g_snoop.u_snoop.hazard_quiet_q);
          `EDG_CHANNEL_LEMMA (u_tracker.g_snoop.u_snoop.issue_entry_q == ENTRY_W'(u_hazard.issue_entry_q));
        end
        for (int unsigned e = 0; e < TRACKERS; e++) begin
          if (live[e]) `EDG_CHANNEL_LEMMA (u_tracker.g_snoop.u_snoop.kind_q[e] == COMMAND_OWN);
        end
        for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
          `EDG_CHANNEL_LEMMA (u_tracker.g_snoop.u_snoop.to_push_q[h] == '0);
          `EDG_CHANNEL_LEMMA (u_tracker.g_snoop.u_snoop.pending_q[h] == '0);
          `EDG_CHANNEL_LEMMA (u_tracker.g_snoop.u_snoop.u_slots.busy_q[h] == '0);
        end
      end
    end
  end

  // lemmas: completions, ready lists and the response move
  always_comb begin
    if (rst_n) begin
      for (int unsigned side = 0; side < 2; side++) begin
        logic beat_seen;
        logic done_seen;
        beat_seen = 1'b0;
        done_seen = 1'b0;
        for (int unsigned e = 0; e < TRACKERS; e++) begin
          if ((phase_q[e] == PHASE_BEAT) && (write_q[e] == (side == 1))) begin
            beat_seen = 1'b1;
            `EDG_CHANNEL_LEMMA (u_tracker.u_complete.beat1_q[side].entry == ENTRY_W'(e));
          end
          if ((phase_q[e] == PHASE_DONE) && (write_q[e] == (side == 1))) begin
            done_seen = 1'b1;
            `EDG_CHANNEL_LEMMA (u_tracker.u_complete.done2_q[side].entry == ENTRY_W'(e));
            `EDG_CHANNEL_LEMMA (u_tracker.u_complete.done2_q[side].is_host == (requester_q[e] < LOG_REQUESTER));
            `EDG_CHANNEL_LEMMA (u_tracker.u_complete.done2_q[side].host == requester_q[e][HOST_ID_W-1:0]);
          end
        end
        `EDG_CHANNEL_LEMMA (u_tracker.u_complete.beat1_valid_q[side] == beat_seen);
        `EDG_CHANNEL_LEMMA (u_tracker.u_complete.done2_valid_q[side] == done_seen);
      end
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        `EDG_CHANNEL_LEMMA (u_tracker.u_ready.listed_q[h] == (ready_count[h] != '0));
        `EDG_CHANNEL_LEMMA (u_tracker.u_ready.deep_q[h] == (ready_count[h] > 4'd1));
        `EDG_CHANNEL_LEMMA (ready_distinct[h]);
        if (u_tracker.u_ready.listed_q[h]) begin
          `EDG_CHANNEL_LEMMA (u_tracker.u_ready.tail_q[h] == ready_element[h][ready_count[h] - 1'b1]);
        end
        if (u_tracker.u_ready.deep_q[h]) begin
          `EDG_CHANNEL_LEMMA (u_tracker.u_ready.next_q[u_tracker.u_ready.head_q[h]] ==
                  u_tracker.u_ready.second_q[h]);
        end
        for (int unsigned e = 0; e < TRACKERS; e++) begin
          `EDG_CHANNEL_LEMMA (in_ready_list[h][e] == ((phase_q[e] == PHASE_READY) &&
              (requester_q[e] == REQUESTER_ID_W'(h))));
        end
      end
      for (int unsigned e = 0; e < TRACKERS; e++) begin
        if (phase_q[e] == PHASE_MOVE) begin
          `EDG_CHANNEL_LEMMA (u_tracker.u_ready.move1_host_q == requester_q[e][HOST_ID_W-1:0]);
        end
      end
    end
  end

  // lemmas: command queue
  always_comb begin
    if (rst_n) begin
      `EDG_CHANNEL_LEMMA (u_tracker.u_issue.u_command_queue.u_store.count_q <= 3'(QUEUE_STORE));
      `EDG_CHANNEL_LEMMA (u_tracker.u_issue.u_command_queue.u_store.write_index_q ==
              store_index(u_tracker.u_issue.u_command_queue.u_store.read_index_q,
                          int'(u_tracker.u_issue.u_command_queue.u_store.count_q)));
      `EDG_CHANNEL_LEMMA (u_tracker.u_issue.u_command_queue.u_store.read_index_q < 3'(QUEUE_STORE));
      if (!u_tracker.u_issue.u_command_queue.out_valid_q) begin
        `EDG_CHANNEL_LEMMA (u_tracker.u_issue.u_command_queue.u_store.count_q == '0);
      end
      `EDG_CHANNEL_LEMMA (queue_length == queued_count);
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        if (queue_element_valid[i]) begin
          `EDG_CHANNEL_LEMMA (phase_q[queue_element[i]] == PHASE_QUEUED);
          `EDG_CHANNEL_LEMMA (queue_element_write[i] == write_q[queue_element[i]]);
        end
      end
    end
  end

  // lemmas: hazard cam and issue lists
  always_comb begin
    if (rst_n) begin
      for (int unsigned k = 0; k < COMPLETE_PORTS; k++) begin
        for (int unsigned j = k + 1; j < COMPLETE_PORTS; j++) begin
          `EDG_CHANNEL_LEMMA (!(u_hazard.woken_valid_q[k] && u_hazard.woken_valid_q[j] &&
                    (u_hazard.woken_entry_q[k] == u_hazard.woken_entry_q[j])));
        end
      end
      `EDG_CHANNEL_LEMMA (u_hazard.u_order_list.valid_q == (order_count != '0));
      `EDG_CHANNEL_LEMMA (u_hazard.u_wake_list.valid_q == (wake_count != '0));
      `EDG_CHANNEL_LEMMA (u_hazard.u_order_list.count_q <= TRACKER_COUNT_W'(TRACKERS));
      `EDG_CHANNEL_LEMMA (u_hazard.u_wake_list.count_q <= TRACKER_COUNT_W'(TRACKERS));
      if (order_count != '0) `EDG_CHANNEL_LEMMA (u_hazard.u_order_list.tail_q == order_element[order_count - 1'b1]);
      if (wake_count != '0) `EDG_CHANNEL_LEMMA (u_hazard.u_wake_list.tail_q == wake_element[wake_count - 1'b1]);
      `EDG_CHANNEL_LEMMA (count_of(in_order_list) == order_count);
      `EDG_CHANNEL_LEMMA (count_of(in_wake_list) == wake_count);
      `EDG_CHANNEL_LEMMA (u_hazard.strict_span_q == 9'(youngest_strict_position));
      for (int unsigned i = 0; i + 1 < TRACKERS; i++) begin
        if (4'(i + 1) < order_count) `EDG_CHANNEL_LEMMA (older_q[order_element[i]][order_element[i+1]]);
      end
      for (int unsigned e = 0; e < TRACKERS; e++) begin
        if (!hazard_live[e]) begin
          `EDG_CHANNEL_LEMMA (!u_hazard.entry_youngest_q[e] && !u_hazard.entry_waiting_q[e] &&
                  !u_hazard.successor_valid_q[e]);
        end else begin
          `EDG_CHANNEL_LEMMA (u_hazard.entry_youngest_q[e] == !u_hazard.successor_valid_q[e]);
        end
        if (woken[e]) `EDG_CHANNEL_LEMMA (u_hazard.entry_waiting_q[e] && !successor_of_any[e]);
        if (u_hazard.entry_waiting_q[e]) begin
          `EDG_CHANNEL_LEMMA (phase_q[e] == PHASE_HAZARD);
          `EDG_CHANNEL_LEMMA (!strict_q[e]);
          `EDG_CHANNEL_LEMMA (woken[e] || successor_of_any[e]);
        end
        if (phase_q[e] == PHASE_HAZARD) begin
          `EDG_CHANNEL_LEMMA (32'(u_hazard.entry_waiting_q[e]) + 32'(in_order_list[e]) +
                  32'(in_wake_list[e]) == 32'd1);
          if (strict_q[e]) `EDG_CHANNEL_LEMMA (in_order_list[e]);
        end else begin
          `EDG_CHANNEL_LEMMA (!in_order_list[e] && !in_wake_list[e]);
        end
        if (u_hazard.successor_valid_q[e]) begin
          `EDG_CHANNEL_LEMMA (u_hazard.entry_waiting_q[u_hazard.successor_entry_q[e]]);
          `EDG_CHANNEL_LEMMA (line_q[u_hazard.successor_entry_q[e]] == line_q[e]);
          `EDG_CHANNEL_LEMMA (older_q[e][u_hazard.successor_entry_q[e]]);
        end
        for (int unsigned b = 0; b < TRACKERS; b++) begin
          if ((b != e) && live[e] && live[b]) `EDG_CHANNEL_LEMMA (older_q[e][b] != older_q[b][e]);
          if ((b == e) && live[e]) `EDG_CHANNEL_LEMMA (!older_q[e][b]);
          for (int unsigned c = 0; c < TRACKERS; c++) begin
            if (live[e] && live[b] && live[c] && older_q[e][b] && older_q[b][c]) begin
              `EDG_CHANNEL_LEMMA (older_q[e][c]);
            end
          end
          if ((b != e) && u_hazard.successor_valid_q[e] && u_hazard.successor_valid_q[b]) begin
            `EDG_CHANNEL_LEMMA (u_hazard.successor_entry_q[e] != u_hazard.successor_entry_q[b]);
          end
          // one line's commands form a chain, the oldest alone ready
          if ((b != e) && hazard_live[e] && hazard_live[b] && (line_q[e] == line_q[b]) &&
              older_q[e][b]) begin
            `EDG_CHANNEL_LEMMA (u_hazard.entry_waiting_q[b]);
            `EDG_CHANNEL_LEMMA (u_hazard.successor_valid_q[e]);
          end
          if (u_hazard.successor_valid_q[e] && (b != e) && hazard_live[b] &&
              (line_q[b] == line_q[e]) && older_q[e][b]) begin
            `EDG_CHANNEL_LEMMA (!older_q[b][u_hazard.successor_entry_q[e]]);
          end
        end
      end
    end
  end

  // lemmas: the grant in H2 against the cam
  logic [TRACKERS-1:0] h2_candidate;
  logic [TRACKERS-1:0] h2_youngest;

  always_comb begin
    for (int unsigned e = 0; e < TRACKERS; e++) begin
      h2_candidate[e] = u_hazard.entry_valid_q[e] && !complete_hit[e] &&
          (u_hazard.entry_line_q[e] == u_hazard.request_h2_line_q);
      h2_youngest[e] = h2_candidate[e] && u_hazard.entry_youngest_q[e];
    end
    if (rst_n && u_hazard.request_h2_valid_q) begin
      `EDG_CHANNEL_LEMMA (count_of(u_hazard.predecessor_h2_q) <= 4'd1);
      `EDG_CHANNEL_LEMMA ((u_hazard.predecessor_h2_q & u_hazard.entry_valid_q & ~complete_hit &
               ~h2_candidate) == '0);
      if (h2_candidate != '0) `EDG_CHANNEL_LEMMA (u_hazard.predecessor_h2_q == h2_youngest);
    end
  end

  // lemmas: strict commands keep their place against every later command
  function automatic logic [3:0] rank_of(input phase_e phase);
    case (phase)
      PHASE_ISSUE: return 4'd1;
      PHASE_STAGE1: return 4'd2;
      PHASE_STAGE2: return 4'd3;
      PHASE_QUEUED: return 4'd4;
      PHASE_GRANT, PHASE_H2, PHASE_HAZARD: return 4'd0;
      default: return 4'd5;
    endcase
  endfunction

  always_comb begin
    if (rst_n) begin
      for (int unsigned s = 0; s < TRACKERS; s++) begin
        for (int unsigned y = 0; y < TRACKERS; y++) begin
          if ((s != y) && strict_q[s] && live[s] && live[y] && older_q[s][y] &&
              (rank_of(phase_q[s]) < 4'd5)) begin
            `EDG_CHANNEL_LEMMA (rank_of(phase_q[y]) <= rank_of(phase_q[s]));
            if ((phase_q[s] == PHASE_QUEUED) && (phase_q[y] == PHASE_QUEUED)) begin
              `EDG_CHANNEL_LEMMA (queue_position[y] > queue_position[s]);
            end
            if ((phase_q[s] == PHASE_HAZARD) && in_order_list[y]) begin
              `EDG_CHANNEL_LEMMA (order_position[y] > order_position[s]);
            end
          end
        end
      end
    end
  end

`endif

endmodule
