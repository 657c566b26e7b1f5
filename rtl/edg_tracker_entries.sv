module edg_tracker_entries
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS = 8,
    parameter  int unsigned TRACKERS  = 192,
    parameter  bit          COHERENT  = 1'b1,
    localparam int unsigned ENTRY_W   = (TRACKERS > 1) ? $clog2(TRACKERS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] regs_entries_reserve_i,
    input logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] regs_entries_cap_i,
    input logic [TRACKER_COUNT_W-1:0] regs_entries_log_reserve_i,
    input logic [TRACKER_COUNT_W-1:0] regs_entries_evict_reserve_i,

    // allocation in the pick cycle, fields from the registered grant
    output logic [NUM_HOSTS-1:0] entries_arbiter_entry_ok_o,
    output logic entries_arbiter_log_entry_ok_o,
    output logic entries_arbiter_evict_entry_ok_o,
    output logic [ENTRY_W-1:0] entries_arbiter_free_entry_o,
    input logic arbiter_entries_alloc_i,
    input logic [REQUESTER_ID_W-1:0] arbiter_entries_alloc_requester_i,
    // verilator lint_off UNUSEDSIGNAL
    // the line, arrival, sequence and capture flags of the grant are not kept in the entry
    input grant_t arbiter_entries_grant_i,
    // verilator lint_on UNUSEDSIGNAL

    // host release after the response move, log release at completion
    input logic move_entries_free_i,
    input logic [ENTRY_W-1:0] move_entries_free_entry_i,
    input logic [HOST_ID_W-1:0] move_entries_free_host_i,
    input logic [1:0] complete_entries_log_free_i,
    input logic [1:0][ENTRY_W-1:0] complete_entries_log_free_entry_i,
    // verilator lint_off UNUSEDSIGNAL
    input complete_t complete_entries_evicted_i,
    // verilator lint_on UNUSEDSIGNAL

    // issue read port
    input logic [ENTRY_W-1:0] issue_entries_index_i,
    output opcode_e entries_issue_opcode_o,
    output logic [HOST_ID_W-1:0] entries_issue_host_o,
    output logic [DATA_SLOT_W-1:0] entries_issue_slot_o,
    output logic [TAG_W-1:0] entries_issue_tag_o,
    output logic entries_issue_log_o,

    // completion read ports, r side, b side, then the completion without a command
    input logic [COMPLETE_PORTS-1:0][ENTRY_W-1:0] complete_entries_index_i,
    output logic [COMPLETE_PORTS-1:0][HOST_ID_W-1:0] entries_complete_host_o,
    output logic [COMPLETE_PORTS-1:0] entries_complete_is_host_o,
    output logic [COMPLETE_PORTS-1:0] entries_complete_is_eviction_o,
    output logic [COMPLETE_PORTS-1:0] entries_complete_epoch_o,
    output logic [COMPLETE_PORTS-1:0] entries_complete_first_class_o,
    output logic [COMPLETE_PORTS-1:0][LOG_INDEX_W-1:0] entries_complete_log_index_o,

    // response move read port
    input logic [ENTRY_W-1:0] move_entries_index_i,
    output logic [TAG_W-1:0] entries_move_tag_o,
    output opcode_e entries_move_opcode_o,
    output logic [HOST_ID_W-1:0] entries_move_host_o,
    output logic [DATA_SLOT_W-1:0] entries_move_slot_o
);

  localparam int unsigned RECENT_ALLOCS = 3;
  localparam int unsigned SUM_W = TRACKER_COUNT_W + HOST_ID_W + 1;

  typedef struct packed {
    logic [REQUESTER_ID_W-1:0] requester;
    logic [TAG_W-1:0]          tag;
    opcode_e                   opcode;
    logic [DATA_SLOT_W-1:0]    slot;
    logic                      epoch;
    logic                      first_class;
  } entry_t;

  entry_t entry_q[TRACKERS];

  // entry fields from the registered grant
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < TRACKERS; e++) begin
      if (arbiter_entries_grant_i.valid && arbiter_entries_grant_i.entry[ENTRY_W-1:0] == ENTRY_W'(e))
      begin
        entry_q[e].requester <= arbiter_entries_grant_i.requester;
        entry_q[e].tag <= arbiter_entries_grant_i.header.tag;
        entry_q[e].opcode <= arbiter_entries_grant_i.header.opcode;
        entry_q[e].slot <= arbiter_entries_grant_i.header.slot;
        entry_q[e].epoch <= arbiter_entries_grant_i.header.epoch;
        entry_q[e].first_class <= arbiter_entries_grant_i.first_class;
      end
    end
  end

  // read ports
  assign entries_issue_opcode_o = entry_q[issue_entries_index_i].opcode;
  assign entries_issue_host_o = entry_q[issue_entries_index_i].requester[HOST_ID_W-1:0];
  assign entries_issue_slot_o = entry_q[issue_entries_index_i].slot;
  assign entries_issue_tag_o = entry_q[issue_entries_index_i].tag;
  assign entries_issue_log_o = (entry_q[issue_entries_index_i].requester ==
      REQUESTER_ID_W'(NUM_HOSTS));
  assign entries_move_tag_o = entry_q[move_entries_index_i].tag;
  assign entries_move_opcode_o = entry_q[move_entries_index_i].opcode;
  assign entries_move_host_o = entry_q[move_entries_index_i].requester[HOST_ID_W-1:0];
  assign entries_move_slot_o = entry_q[move_entries_index_i].slot;

  for (genvar side = 0; side < COMPLETE_PORTS; side++) begin : g_complete_read
    logic [REQUESTER_ID_W-1:0] requester;

    assign requester = entry_q[complete_entries_index_i[side]].requester;
    assign entries_complete_host_o[side] = requester[HOST_ID_W-1:0];
    assign entries_complete_is_host_o[side] = (requester < REQUESTER_ID_W'(NUM_HOSTS));
    assign entries_complete_is_eviction_o[side] = (requester == REQUESTER_ID_W'(NUM_HOSTS + 1));
    assign entries_complete_epoch_o[side] = entry_q[complete_entries_index_i[side]].epoch;
    assign entries_complete_first_class_o[side] =
        entry_q[complete_entries_index_i[side]].first_class;
    // a log command returns the index it was granted with
    assign entries_complete_log_index_o[side] = {
      entry_q[complete_entries_index_i[side]].slot, entry_q[complete_entries_index_i[side]].tag
    };
  end

  // Free entries are kept as a bit vector, so a release from the response move and
  // two log releases after completion can all land in one cycle. The offer register
  // holds the lowest free entry, found by a tree of two-way picks.
  localparam int unsigned LEAVES = 1 << ENTRY_W;

  logic [TRACKERS-1:0] pool_q;
  logic [ENTRY_W-1:0] offer_entry_q;
  logic offer_valid_q;
  logic offer_load;
  logic [TRACKERS-1:0] release_set;
  logic [TRACKERS-1:0] offer_take;
  logic [2*LEAVES-1:1] node_valid;
  logic [2*LEAVES-1:1][ENTRY_W-1:0] node_entry;
  logic pool_any;
  logic [ENTRY_W-1:0] pool_first;

  always_comb begin
    for (int unsigned leaf = 0; leaf < LEAVES; leaf++) begin
      node_valid[LEAVES+leaf] = (leaf < TRACKERS) ? pool_q[leaf] : 1'b0;
      node_entry[LEAVES+leaf] = ENTRY_W'(leaf);
    end
    for (int unsigned node = LEAVES - 1; node > 0; node--) begin
      node_valid[node] = node_valid[2*node] || node_valid[2*node+1];
      node_entry[node] = node_valid[2*node] ? node_entry[2*node] : node_entry[2*node+1];
    end
  end

  assign pool_any   = node_valid[1];
  assign pool_first = node_entry[1];
  assign offer_load = arbiter_entries_alloc_i || !offer_valid_q;

  always_comb begin
    release_set = '0;
    offer_take  = '0;
    for (int unsigned e = 0; e < TRACKERS; e++) begin
      release_set[e] = (move_entries_free_i && move_entries_free_entry_i == ENTRY_W'(e)) ||
          (complete_entries_log_free_i[0] && complete_entries_log_free_entry_i[0] == ENTRY_W'(e)) ||
          (complete_entries_log_free_i[1] && complete_entries_log_free_entry_i[1] == ENTRY_W'(e)) ||
          (complete_entries_evicted_i.valid &&
           complete_entries_evicted_i.entry == TRACKER_ID_W'(e));
      offer_take[e] = offer_load && pool_first == ENTRY_W'(e);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_q <= '1;
    end else if (offer_load || (release_set != '0)) begin
      pool_q <= (pool_q & ~offer_take) | release_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_entry_q <= '0;
      offer_valid_q <= 1'b0;
    end else if (offer_load) begin
      offer_entry_q <= pool_first;
      offer_valid_q <= pool_any;
    end
  end

  assign entries_arbiter_free_entry_o = offer_entry_q;

  // per-host use
  logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] used_q;
  logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] used_kept;
  logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] used_taken;
  logic [NUM_HOSTS-1:0] host_alloc;
  logic [NUM_HOSTS-1:0] host_free;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_used
    localparam int unsigned HOST = h;

    assign host_alloc[h] = arbiter_entries_alloc_i &&
        (arbiter_entries_alloc_requester_i == REQUESTER_ID_W'(HOST));
    assign host_free[h] = move_entries_free_i && (move_entries_free_host_i == HOST_ID_W'(HOST));
    assign used_kept[h] = used_q[h] - TRACKER_COUNT_W'(host_free[h]);
    assign used_taken[h] = used_kept[h] + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        used_q[h] <= '0;
      end else if (host_alloc[h] || host_free[h]) begin
        used_q[h] <= host_alloc[h] ? used_taken[h] : used_kept[h];
      end
    end
  end

  // shared pool size
  logic [SUM_W-1:0] reserve_sum_q;
  logic [SUM_W-1:0] shared_size_q;
  logic [SUM_W-1:0] reserve_sum;

  // EVICT_RESERVE 0 counts as 1, and only where the filter is built
  logic [TRACKER_COUNT_W-1:0] evict_reserve;

  assign evict_reserve = (regs_entries_evict_reserve_i == '0) ? TRACKER_COUNT_W'(1) :
      regs_entries_evict_reserve_i;

  always_comb begin
    reserve_sum = SUM_W'(regs_entries_log_reserve_i);
    if (COHERENT) reserve_sum = reserve_sum + SUM_W'(evict_reserve);
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      reserve_sum = reserve_sum + SUM_W'(regs_entries_reserve_i[h]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_sum_q <= '0;
      shared_size_q <= '0;
    end else begin
      reserve_sum_q <= reserve_sum;
      shared_size_q <= (reserve_sum_q < SUM_W'(TRACKERS)) ? SUM_W'(TRACKERS) - reserve_sum_q : '0;
    end
  end

  // shared pool use, three stages behind
  logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] excess_q;
  logic [SUM_W-1:0] excess_sum;
  logic [SUM_W-1:0] excess_sum_q;
  logic [SUM_W-1:0] headroom_q;
  logic [RECENT_ALLOCS-1:0] recent_alloc_q;
  logic [SUM_W-1:0] recent_count;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_excess
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        excess_q[h] <= '0;
      end else begin
        excess_q[h] <= (used_q[h] > regs_entries_reserve_i[h]) ?
            used_q[h] - regs_entries_reserve_i[h] : '0;
      end
    end
  end

  always_comb begin
    excess_sum = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) excess_sum = excess_sum + SUM_W'(excess_q[h]);
    recent_count = '0;
    for (int unsigned i = 0; i < RECENT_ALLOCS; i++) begin
      recent_count = recent_count + SUM_W'(recent_alloc_q[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excess_sum_q <= '0;
      headroom_q <= '0;
      recent_alloc_q <= '0;
    end else begin
      excess_sum_q <= excess_sum;
      headroom_q <= (excess_sum_q < shared_size_q) ? shared_size_q - excess_sum_q : '0;
      recent_alloc_q <= {recent_alloc_q[RECENT_ALLOCS-2:0], host_alloc != '0};
    end
  end

  // Allocations not yet seen by the headroom pipeline are all counted as shared,
  // so the shared pool is never overdrawn and a reserve stays available.
  logic shared_ok_kept;
  logic shared_ok_taken;

  assign shared_ok_kept  = headroom_q > recent_count;
  assign shared_ok_taken = headroom_q > recent_count + 1'b1;

  // eligibility for the next cycle
  logic [NUM_HOSTS-1:0] ok_kept;
  logic [NUM_HOSTS-1:0] ok_taken;
  logic [NUM_HOSTS-1:0] ok_other;
  logic [NUM_HOSTS-1:0] entry_ok_d;
  logic [NUM_HOSTS-1:0] entry_ok_q;
  logic offer_next_valid;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_ok
    assign ok_kept[h] = (used_kept[h] < regs_entries_reserve_i[h]) ||
        ((used_kept[h] < regs_entries_cap_i[h]) && shared_ok_kept);
    assign ok_other[h] = (used_kept[h] < regs_entries_reserve_i[h]) ||
        ((used_kept[h] < regs_entries_cap_i[h]) && shared_ok_taken);
    assign ok_taken[h] = (used_taken[h] < regs_entries_reserve_i[h]) ||
        ((used_taken[h] < regs_entries_cap_i[h]) && shared_ok_taken);
  end

  assign offer_next_valid = !offer_load || pool_any;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (host_alloc[h]) entry_ok_d[h] = ok_taken[h];
      else if (host_alloc != '0) entry_ok_d[h] = ok_other[h];
      else entry_ok_d[h] = ok_kept[h];
    end
    if (!offer_next_valid) entry_ok_d = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) entry_ok_q <= '0;
    else entry_ok_q <= entry_ok_d;
  end

  assign entries_arbiter_entry_ok_o = entry_ok_q;

  // log requester use, judged against its reserve alone
  logic [TRACKER_COUNT_W-1:0] log_used_q;
  logic [TRACKER_COUNT_W-1:0] log_used_kept;
  logic [TRACKER_COUNT_W-1:0] log_used_taken;
  logic log_alloc;
  logic log_entry_ok_q;

  assign log_alloc = arbiter_entries_alloc_i &&
      (arbiter_entries_alloc_requester_i == REQUESTER_ID_W'(NUM_HOSTS));
  assign log_used_kept = log_used_q - TRACKER_COUNT_W'(complete_entries_log_free_i[0]) -
      TRACKER_COUNT_W'(complete_entries_log_free_i[1]);
  assign log_used_taken = log_used_kept + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_used_q <= '0;
    end else if (log_alloc || (complete_entries_log_free_i != '0)) begin
      log_used_q <= log_alloc ? log_used_taken : log_used_kept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_entry_ok_q <= 1'b0;
    end else begin
      log_entry_ok_q <= offer_next_valid && (log_alloc ?
          (log_used_taken < regs_entries_log_reserve_i) :
          (log_used_kept < regs_entries_log_reserve_i));
    end
  end

  assign entries_arbiter_log_entry_ok_o = log_entry_ok_q;

  // eviction requester use, judged against its reserve alone
  if (COHERENT) begin : g_evict
    logic [TRACKER_COUNT_W-1:0] evict_used_q;
    logic [TRACKER_COUNT_W-1:0] evict_used_kept;
    logic [TRACKER_COUNT_W-1:0] evict_used_taken;
    logic evict_alloc;
    logic evict_free;
    logic evict_entry_ok_q;

    assign evict_alloc = arbiter_entries_alloc_i &&
        (arbiter_entries_alloc_requester_i == REQUESTER_ID_W'(NUM_HOSTS + 1));
    assign evict_free = complete_entries_evicted_i.valid;
    assign evict_used_kept = evict_used_q - TRACKER_COUNT_W'(evict_free);
    assign evict_used_taken = evict_used_kept + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        evict_used_q <= '0;
      end else if (evict_alloc || evict_free) begin
        evict_used_q <= evict_alloc ? evict_used_taken : evict_used_kept;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        evict_entry_ok_q <= 1'b0;
      end else begin
        evict_entry_ok_q <= offer_next_valid &&
            ((evict_alloc ? evict_used_taken : evict_used_kept) < evict_reserve);
      end
    end

    assign entries_arbiter_evict_entry_ok_o = evict_entry_ok_q;
  end else begin : g_no_evict
    assign entries_arbiter_evict_entry_ok_o = 1'b0;
  end

endmodule
