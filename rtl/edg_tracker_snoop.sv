module edg_tracker_snoop
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS    = 8,
    parameter  int unsigned TRACKERS     = 192,
    parameter  int unsigned NUM_CHANNELS = 4,
    parameter  int unsigned CHANNEL      = 0,
    localparam int unsigned ENTRY_W      = (TRACKERS > 1) ? $clog2(TRACKERS) : 1
) (
    input logic clk,
    input logic rst_n,

    // commits, their plans and their release by the hazard unit
    // verilator lint_off UNUSEDSIGNAL
    // the entry's other fields are kept by the entry table, and an eviction is known by opcode
    input grant_t       arbiter_tracker_grant_i,
    input filter_plan_t filter_tracker_plan_i,
    // verilator lint_on UNUSEDSIGNAL
    input complete_t    hazard_tracker_release_i,

    // answers and fatal hosts
    input answer_t [NUM_HOSTS-1:0] ingress_tracker_answer_i,
    input logic    [NUM_HOSTS-1:0] ingress_tracker_fatal_i,

    // snoops toward the ready lists
    output snoop_t [NUM_HOSTS-1:0] sequencer_ready_snoop_o,
    input  logic   [NUM_HOSTS-1:0] ready_sequencer_snoop_room_i,

    // issue register of the hazard unit, commands toward the issue path
    input  issue_t                        hazard_tracker_issue_i,
    output logic                          tracker_hazard_issue_ready_o,
    output issue_t                        sequencer_issue_command_o,
    output command_kind_e                 sequencer_issue_kind_o,
    output logic          [HOST_ID_W-1:0] sequencer_issue_owner_o,
    output logic                          sequencer_issue_slot_o,
    input  logic                          issue_sequencer_ready_i,

    // data slot of a WB that does not write, read after its CMP moves, known from the move
    input  logic               ready_sequencer_pick_i,
    input  logic [ENTRY_W-1:0] ready_sequencer_pick_entry_i,
    output logic               sequencer_slot_read_o,

    // completions
    output complete_t                   sequencer_ready_quiet_o,
    output complete_t                   sequencer_complete_quiet_o,
    output logic                        sequencer_complete_done_o,
    input  logic          [ENTRY_W-1:0] complete_sequencer_index_i,
    output command_kind_e               sequencer_complete_kind_o,
    input  complete_t                   complete_sequencer_prelim_i,
    input  logic                        complete_sequencer_failed_i,
    input  complete_t                   complete_sequencer_evicted_i,
    input  logic                        complete_sequencer_evicting_i,

    // host line of a moved snoop
    input  logic [        ENTRY_W-1:0] move_sequencer_index_i,
    output logic [ EXTENT_INDEX_W-1:0] sequencer_move_host_index_o,
    output logic [EXTENT_OFFSET_W-1:0] sequencer_move_offset_o,

    output coherent_event_t tracker_regs_coherent_o
);

  localparam int unsigned ANSWER_COUNT_W = HOST_ID_W + 1;
  localparam int unsigned CHANNEL_BITS = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 0;
  localparam logic [CHANNEL_ID_W-1:0] CHANNEL_ID = CHANNEL_ID_W'(CHANNEL);

  // The grant names the channel line, and a snoop names the pool line's offset, so the channel
  // bits that the channel hash took out are put back.
  function automatic logic [EXTENT_OFFSET_W-1:0] pool_offset(
      input logic [POOL_LINE_W-1:0] channel_line);
    logic [POOL_LINE_W-1:0] pool_line;
    pool_line = channel_line << CHANNEL_BITS;
    for (int b = 0; b < int'(CHANNEL_BITS); b++) begin
      pool_line[b] = CHANNEL_ID[b] ^ pool_line[int'(CHANNEL_HASH_LOW)+b] ^
          pool_line[int'(CHANNEL_HASH_HIGH)+b];
    end
    return pool_line[EXTENT_OFFSET_W-1:0];
  endfunction

  typedef logic [TRACKERS-1:0] entry_vector_t;

  function automatic entry_vector_t decode(input logic valid, input logic [ENTRY_W-1:0] entry);
    entry_vector_t onehot;
    for (int unsigned e = 0; e < TRACKERS; e++) onehot[e] = valid && (entry == ENTRY_W'(e));
    return onehot;
  endfunction

  // Synthesis keeps a priority loop as a ripple chain, so the entries below each one are
  // OR-ed in log2(TRACKERS) doubling steps instead.
  function automatic entry_vector_t below(input entry_vector_t request);
    entry_vector_t span;
    entry_vector_t wider;
    span = request;
    for (int unsigned step = 1; step < TRACKERS; step = step * 2) begin
      wider = span;
      for (int unsigned e = step; e < TRACKERS; e++) wider[e] = span[e] || span[e-step];
      span = wider;
    end
    return span << 1;
  endfunction

  function automatic entry_vector_t lowest(input entry_vector_t request);
    return request & ~below(request);
  endfunction

  // the fields that a snoop takes from its entry
  typedef struct packed {
    logic data_kind;
    logic owner;
    logic owner_slot_valid;
    logic owner_slot;
  } push_fields_t;

  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] entry;
    push_fields_t       fields;
  } push_pick_t;

  // The lowest request is found by a tree of pairs, which carries the entry number and its fields
  // up with it, so the pick has log2(TRACKERS) levels and no encoder behind it.
  function automatic push_pick_t first_request(input entry_vector_t request,
                                               input push_fields_t [TRACKERS-1:0] fields);
    push_pick_t node[2**ENTRY_W];
    for (int unsigned e = 0; e < 2 ** ENTRY_W; e++) begin
      node[e] = '0;
      node[e].entry = ENTRY_W'(e);
      if (e < TRACKERS) begin
        node[e].valid  = request[e];
        node[e].fields = fields[e];
      end
    end
    for (int unsigned width = 1; width < 2 ** ENTRY_W; width = width * 2) begin
      for (int unsigned pair = 0; pair + width < 2 ** ENTRY_W; pair = pair + 2 * width) begin
        if (!node[pair].valid) node[pair] = node[pair+width];
      end
    end
    return node[0];
  endfunction

  function automatic logic [ENTRY_W-1:0] encode(input entry_vector_t onehot);
    logic [ENTRY_W-1:0] entry;
    entry = '0;
    for (int unsigned e = 0; e < TRACKERS; e++) begin
      entry = entry | (ENTRY_W'(e) & {ENTRY_W{onehot[e]}});
    end
    return entry;
  endfunction

  // per-entry state
  entry_vector_t coherent_q;
  entry_vector_t strict_q;
  entry_vector_t write_q;
  entry_vector_t eviction_q;
  entry_vector_t writeback_op_q;
  entry_vector_t evc_op_q;
  entry_vector_t quiet_q;
  entry_vector_t stale_q;
  entry_vector_t direct_q;
  entry_vector_t planned_poison_q;
  entry_vector_t owner_valid_q;
  entry_vector_t data_kind_q;
  entry_vector_t slot_need_q;
  entry_vector_t released_q;
  entry_vector_t parked_q;
  entry_vector_t data_got_q;
  entry_vector_t out_q;
  entry_vector_t writeback_issued_q;
  entry_vector_t poison_issued_q;
  entry_vector_t writeback_failed_q;
  entry_vector_t finished_q;
  entry_vector_t [NUM_HOSTS-1:0] to_push_q;
  entry_vector_t [NUM_HOSTS-1:0] pending_q;
  logic [HOST_ID_W-1:0] owner_q[TRACKERS];
  logic [EXTENT_INDEX_W-1:0] host_index_q[TRACKERS];
  logic [EXTENT_OFFSET_W-1:0] offset_q[TRACKERS];
  command_kind_e kind_q[TRACKERS];

  // events of this cycle
  entry_vector_t grant_hit;
  entry_vector_t plan_hit;
  entry_vector_t release_hit;
  entry_vector_t accept_hit;
  entry_vector_t load_hit;
  entry_vector_t take_hit;
  entry_vector_t prelim_hit;
  entry_vector_t evicted_hit;
  entry_vector_t [NUM_HOSTS-1:0] push_hit;
  entry_vector_t [NUM_HOSTS-1:0] answer_hit;
  entry_vector_t data_hit;

  logic grant_write;
  logic grant_writeback;
  logic grant_evc;
  logic grant_eviction;

  assign grant_hit = decode(
      arbiter_tracker_grant_i.valid, arbiter_tracker_grant_i.entry[ENTRY_W-1:0]
  );
  assign plan_hit = decode(filter_tracker_plan_i.valid, filter_tracker_plan_i.entry[ENTRY_W-1:0]);
  assign release_hit = decode(
      hazard_tracker_release_i.valid, hazard_tracker_release_i.entry[ENTRY_W-1:0]
  );
  assign prelim_hit = decode(
      complete_sequencer_prelim_i.valid, complete_sequencer_prelim_i.entry[ENTRY_W-1:0]
  );
  assign evicted_hit = decode(
      complete_sequencer_evicted_i.valid, complete_sequencer_evicted_i.entry[ENTRY_W-1:0]
  );

  assign grant_write = arbiter_tracker_grant_i.header.opcode == OP_WR;
  assign grant_writeback = arbiter_tracker_grant_i.header.opcode == OP_WB;
  assign grant_evc = arbiter_tracker_grant_i.header.opcode == OP_EVC;
  assign grant_eviction = arbiter_tracker_grant_i.header.opcode == OP_EVICT;

  // plan of this cycle, read against the fields the grant left
  logic [ENTRY_W-1:0] plan_entry;
  logic [NUM_HOSTS-1:0] plan_snooped;
  logic plan_write;
  logic plan_eviction;
  logic plan_quiet;
  logic plan_stale;
  logic plan_poison;
  logic plan_slot_need;
  logic plan_data_kind;

  assign plan_entry = filter_tracker_plan_i.entry[ENTRY_W-1:0];
  assign plan_write = write_q[plan_entry];
  assign plan_eviction = eviction_q[plan_entry];
  assign plan_stale = writeback_op_q[plan_entry] && !filter_tracker_plan_i.lands;
  assign plan_quiet = evc_op_q[plan_entry] || plan_stale;
  assign plan_poison = filter_tracker_plan_i.poison && !plan_write;
  assign plan_slot_need = filter_tracker_plan_i.owner_valid && !plan_write;
  assign plan_data_kind = filter_tracker_plan_i.snoop[filter_tracker_plan_i.owner] == SNOOP_DATA;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      plan_snooped[h] = filter_tracker_plan_i.snoop[h] != SNOOP_NONE;
    end
  end

  // owner slots
  entry_vector_t slot_wait;
  entry_vector_t slot_held;
  entry_vector_t slot_index;
  entry_vector_t slot_leave;

  edg_tracker_slots #(
      .NUM_HOSTS(NUM_HOSTS),
      .TRACKERS (TRACKERS)
  ) u_slots (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sequencer_slots_grant_i     (grant_hit),
      .sequencer_slots_plan_i      (plan_hit),
      .sequencer_slots_plan_need_i (filter_tracker_plan_i.valid && plan_slot_need),
      .sequencer_slots_plan_owner_i(filter_tracker_plan_i.owner),
      .sequencer_slots_owner_i     (owner_q),
      .sequencer_slots_release_i   (slot_leave),
      .slots_sequencer_wait_o      (slot_wait),
      .slots_sequencer_held_o      (slot_held),
      .slots_sequencer_index_o     (slot_index)
  );

  // answers clear their hosts, a fatal host counts as answered
  logic [NUM_HOSTS-1:0] answer_data;
  logic [NUM_HOSTS-1:0] answer_taken;

  always_comb begin
    data_hit = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      answer_hit[h] =
          decode(ingress_tracker_answer_i[h].valid, ingress_tracker_answer_i[h].entry[ENTRY_W-1:0]);
      answer_data[h] = ingress_tracker_answer_i[h].valid && ingress_tracker_answer_i[h].data;
      answer_taken[h] = answer_data[h] &&
          slot_need_q[ingress_tracker_answer_i[h].entry[ENTRY_W-1:0]];
      if (answer_data[h]) data_hit = data_hit | answer_hit[h];
    end
  end

  // snoops, one per host and cycle, from the lowest released entry, a data snoop once its
  // commit holds an owner slot
  // verilator lint_off UNUSEDSIGNAL
  // the released vector is read by the checker only
  entry_vector_t released;
  // verilator lint_on UNUSEDSIGNAL
  entry_vector_t slot_ready;
  entry_vector_t slot_ready_index;

  assign released = released_q | release_hit;
  assign slot_ready = slot_held;
  assign slot_ready_index = slot_index;

  // The release arrives late, behind the issue handshake. The pick is made over the entries
  // released before, from registers alone, and the entry released now is looked up by its number.
  // It goes first when none of those lies below it, which is an OR over the entries below its
  // number rather than a compare behind the pick. Its valid comes last.
  logic [ENTRY_W-1:0] release_entry;
  entry_vector_t release_select;
  entry_vector_t release_below;
  logic release_owner_valid;
  logic [HOST_ID_W-1:0] release_owner;
  logic release_data_kind;
  logic release_slot_need;
  logic release_slot_index;

  assign release_entry = hazard_tracker_release_i.entry[ENTRY_W-1:0];
  assign release_select = decode(1'b1, release_entry);
  assign release_owner_valid = (release_select & owner_valid_q) != '0;
  assign release_data_kind = (release_select & data_kind_q) != '0;
  assign release_slot_need = (release_select & slot_need_q) != '0;
  assign release_slot_index = (release_select & slot_ready_index) != '0;

  always_comb begin
    release_owner = '0;
    for (int unsigned e = 0; e < TRACKERS; e++) begin
      release_owner = release_owner | (owner_q[e] & {HOST_ID_W{release_select[e]}});
      release_below[e] = ENTRY_W'(e) < release_entry;
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_push
    localparam int unsigned HOST = h;
    entry_vector_t allowed;
    push_fields_t [TRACKERS-1:0] fields;
    push_pick_t earlier;
    push_fields_t fresh_fields;
    logic fresh_allowed;
    logic fresh_owned;
    logic earlier_below_release;
    logic fresh_first;
    logic push;

    always_comb begin
      for (int unsigned e = 0; e < TRACKERS; e++) begin
        logic owned;
        owned = owner_valid_q[e] && owner_q[e] == HOST_ID_W'(HOST);
        allowed[e] = to_push_q[h][e] && !(slot_need_q[e] && !slot_ready[e] &&
            owner_q[e] == HOST_ID_W'(HOST));
        fields[e].data_kind = owned && data_kind_q[e];
        fields[e].owner = owned;
        fields[e].owner_slot_valid = owned && slot_need_q[e];
        fields[e].owner_slot = slot_ready_index[e];
      end
    end

    assign earlier = first_request(allowed & released_q, fields);
    assign earlier_below_release = (allowed & released_q & release_below) != '0;

    assign fresh_allowed = (release_select & allowed) != '0;
    assign fresh_owned = release_owner_valid && (release_owner == HOST_ID_W'(HOST));
    assign fresh_fields.data_kind = fresh_owned && release_data_kind;
    assign fresh_fields.owner = fresh_owned;
    assign fresh_fields.owner_slot_valid = fresh_owned && release_slot_need;
    assign fresh_fields.owner_slot = release_slot_index;
    assign fresh_first = hazard_tracker_release_i.valid && fresh_allowed && !earlier_below_release;

    assign push = ready_sequencer_snoop_room_i[h] && !ingress_tracker_fatal_i[h] &&
        ((hazard_tracker_release_i.valid && fresh_allowed) || earlier.valid);
    assign push_hit[h] = !push ? '0 : fresh_first ? release_select : decode(1'b1, earlier.entry);

    always_comb begin
      push_fields_t picked;
      picked = fresh_first ? fresh_fields : earlier.fields;
      sequencer_ready_snoop_o[h] = '0;
      sequencer_ready_snoop_o[h].valid = push;
      sequencer_ready_snoop_o[h].entry[ENTRY_W-1:0] = fresh_first ? release_entry : earlier.entry;
      sequencer_ready_snoop_o[h].kind = picked.data_kind ? SNOOP_DATA : SNOOP_INV;
      sequencer_ready_snoop_o[h].answer.expects_data = picked.owner;
      sequencer_ready_snoop_o[h].answer.owner_slot_valid = picked.owner_slot_valid;
      sequencer_ready_snoop_o[h].answer.owner_slot = picked.owner_slot;
    end
  end

  // answers all in, every earlier command of the commit done
  // The ready vector is registered, which keeps the pick off the answer and completion paths.
  // An entry loaded in this cycle is dropped from it, because its state changes only at the edge.
  entry_vector_t answered;
  entry_vector_t command_ready;
  entry_vector_t command_ready_q;
  entry_vector_t load_pick;

  always_comb begin
    answered = '1;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      answered = answered & ~to_push_q[h] & ~pending_q[h];
    end
  end

  assign command_ready = parked_q & answered & ~finished_q & ~out_q & ~slot_wait;
  assign load_pick = lowest(command_ready_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) command_ready_q <= '0;
    else command_ready_q <= command_ready & ~load_hit;
  end

  // command register
  logic command_valid_q;
  logic command_done_q;
  logic command_lost_q;
  command_kind_e command_kind_q;
  logic [ENTRY_W-1:0] command_entry_q;
  logic [HOST_ID_W-1:0] command_owner_q;
  logic command_slot_q;
  logic command_load;
  logic command_take;
  logic command_take_issue;
  logic command_take_done;
  logic quiet_accept_q;
  logic [ENTRY_W-1:0] quiet_accept_entry_q;
  logic [ENTRY_W-1:0] load_entry;
  entry_vector_t writeback_next;
  entry_vector_t poison_next;
  logic load_writeback;
  logic load_poison;
  logic load_done;
  logic slot_read_q;
  logic [POOL_LINE_W-1:0] command_line;

  // the next command of every entry, selected by the one-hot pick
  assign writeback_next = slot_need_q & data_got_q & ~writeback_issued_q;
  assign poison_next = ~writeback_next & ~poison_issued_q &
      (planned_poison_q | (slot_need_q & ~data_got_q) | writeback_failed_q);

  assign load_entry = encode(load_pick);
  assign load_writeback = (load_pick & writeback_next) != '0;
  assign load_poison = (load_pick & poison_next) != '0;
  assign load_done = (load_pick & ~writeback_next & ~poison_next & eviction_q) != '0;

  // The slot read is registered from the move, to keep the entry lookup off the issue handshake
  // and off the host pick. The stale flag of a moving entry still belongs to its commit, because
  // the entry is freed only at the end of the move.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_read_q <= 1'b0;
    else slot_read_q <= ready_sequencer_pick_i && stale_q[ready_sequencer_pick_entry_i];
  end

  assign sequencer_slot_read_o = slot_read_q;

  assign command_take_issue = command_valid_q && !command_done_q && issue_sequencer_ready_i &&
      !slot_read_q;
  assign command_take_done = command_valid_q && command_done_q && !complete_sequencer_evicting_i &&
      !quiet_accept_q;
  assign command_take = command_take_issue || command_take_done;
  assign command_load = (command_ready_q != '0) && (!command_valid_q || command_take);
  assign load_hit = command_load ? load_pick : '0;
  assign take_hit = decode(command_take, command_entry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_valid_q <= 1'b0;
    end else if (command_load || command_take) begin
      command_valid_q <= command_load;
    end
  end

  always_ff @(posedge clk) begin
    if (command_load) begin
      command_entry_q <= load_entry;
      command_done_q  <= load_done;
      command_lost_q  <= (load_pick & writeback_failed_q) == '0;
      command_owner_q <= owner_q[load_entry];
      command_slot_q  <= (load_pick & slot_index) != '0;
      if (load_writeback) command_kind_q <= COMMAND_WRITEBACK;
      else if (load_poison) command_kind_q <= COMMAND_POISON;
      else command_kind_q <= COMMAND_OWN;
    end
  end

  // lines of the commands the sequencer presents, read when the command is loaded
  edg_ram_1r1w #(
      .WIDTH(POOL_LINE_W),
      .DEPTH(TRACKERS)
  ) u_line (
      .clk            (clk),
      .write_i        (arbiter_tracker_grant_i.valid),
      .write_address_i(arbiter_tracker_grant_i.entry[ENTRY_W-1:0]),
      .write_data_i   (arbiter_tracker_grant_i.header.line),
      .read_i         (command_load),
      .read_address_i (load_entry),
      .read_data_o    (command_line)
  );

  // Strict issue: a commit that waits keeps every later one in the issue register, so its
  // commands keep their place in commit order. A commit without a memory command has its CMP
  // in the ready list from its release, so the issue register gives it up in the next cycle
  // whatever else waits, and its entry is never freed while the hazard unit still holds it.
  logic strict_hold;
  logic hazard_take;
  logic [ENTRY_W-1:0] hazard_entry;
  logic hazard_direct_q;
  logic hazard_quiet_q;
  logic release_direct;
  logic release_quiet;

  // The flags of the entry in the issue register are taken at its release, because they are
  // final by then (the plan precedes the release) and a lookup by the issue entry would sit in
  // front of the issue handshake.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hazard_quiet_q  <= 1'b0;
      hazard_direct_q <= 1'b0;
    end else if (hazard_tracker_release_i.valid) begin
      hazard_quiet_q  <= release_quiet;
      hazard_direct_q <= release_direct;
    end
  end

  // The hold is registered from the next state of the entries, because an OR over every entry
  // in front of the issue handshake also delays the release behind it.
  logic strict_hold_q;

  assign strict_hold = strict_hold_q;
  // An eviction that only completes in the command register makes no memory command, so the
  // issue register's command may pass it, which keeps evictions from taking issue cycles.
  assign tracker_hazard_issue_ready_o = (issue_sequencer_ready_i &&
      !(command_valid_q && !command_done_q) && !strict_hold && !slot_read_q) ||
      (hazard_tracker_issue_i.valid && hazard_quiet_q);
  assign hazard_take = hazard_tracker_issue_i.valid && tracker_hazard_issue_ready_o;
  assign hazard_entry = hazard_tracker_issue_i.entry[ENTRY_W-1:0];
  assign accept_hit = decode(hazard_take && !hazard_direct_q && !hazard_quiet_q, hazard_entry);

  // The entry toward the issue path is kept in a register of its own, so the entry fields are
  // looked up without the select between the two sources in front.
  logic [ENTRY_W-1:0] issue_entry_q;
  logic command_issue_next;

  assign command_issue_next = command_load ? !load_done :
      command_valid_q && !command_done_q && !command_take;

  always_ff @(posedge clk) begin
    if (command_issue_next) begin
      if (command_load) issue_entry_q <= load_entry;
      else issue_entry_q <= command_entry_q;
    end else if (hazard_tracker_release_i.valid) begin
      issue_entry_q <= release_entry;
    end else begin
      issue_entry_q <= hazard_entry;
    end
  end

  always_comb begin
    sequencer_issue_command_o = '0;
    sequencer_issue_kind_o = COMMAND_OWN;
    sequencer_issue_owner_o = command_owner_q;
    sequencer_issue_slot_o = command_slot_q;
    if (command_valid_q && !command_done_q) begin
      sequencer_issue_command_o.valid = command_take_issue;
      sequencer_issue_command_o.line = command_line;
      sequencer_issue_kind_o = command_kind_q;
    end else begin
      sequencer_issue_command_o = hazard_tracker_issue_i;
      sequencer_issue_command_o.valid = hazard_take && hazard_direct_q;
    end
    sequencer_issue_command_o.entry = '0;
    sequencer_issue_command_o.entry[ENTRY_W-1:0] = issue_entry_q;
  end

  // completions without a memory command
  assign release_quiet = hazard_tracker_release_i.valid &&
      ((release_select & coherent_q & quiet_q) != '0);
  assign release_direct = hazard_tracker_release_i.valid &&
      ((release_select & (~coherent_q | direct_q)) != '0);

  always_comb begin
    sequencer_ready_quiet_o = '0;
    sequencer_ready_quiet_o.valid = release_quiet;
    sequencer_ready_quiet_o.entry[ENTRY_W-1:0] = release_entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet_accept_q <= 1'b0;
    else quiet_accept_q <= release_quiet;
  end

  always_ff @(posedge clk) begin
    if (release_quiet) quiet_accept_entry_q <= release_entry;
  end

  always_comb begin
    sequencer_complete_quiet_o = '0;
    sequencer_complete_quiet_o.valid = quiet_accept_q || command_take_done;
    sequencer_complete_quiet_o.entry[ENTRY_W-1:0] = command_take_done ? command_entry_q :
        quiet_accept_entry_q;
  end

  assign sequencer_complete_done_o = command_take_done;

  // owner slots leave with the write-back's bank read, the commit's own command or the
  // eviction's completion
  logic take_frees_slot;

  assign take_frees_slot = command_take && (command_done_q || command_kind_q != COMMAND_POISON);
  assign slot_leave = (take_frees_slot ? take_hit : '0) | evicted_hit;

  // strict issue state of the entries, a later event of the cycle taking precedence
  entry_vector_t strict_d;
  entry_vector_t parked_d;
  entry_vector_t finished_d;

  always_comb begin
    strict_d   = strict_q;
    parked_d   = parked_q;
    finished_d = finished_q;
    for (int unsigned e = 0; e < TRACKERS; e++) begin
      if (grant_hit[e]) begin
        strict_d[e]   = arbiter_tracker_grant_i.strict;
        parked_d[e]   = 1'b0;
        finished_d[e] = 1'b0;
      end
      if (accept_hit[e]) parked_d[e] = 1'b1;
      // An eviction's poison write is its last command. Its write-back is the last only when
      // the b is OKAY, so such an eviction stops holding strict issue at its completion.
      if (load_hit[e]) finished_d[e] = !writeback_next[e] && (!poison_next[e] || eviction_q[e]);
      if (evicted_hit[e]) finished_d[e] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strict_q <= '0;
      parked_q <= '0;
      finished_q <= '0;
      strict_hold_q <= 1'b0;
    end else begin
      strict_q <= strict_d;
      parked_q <= parked_d;
      finished_q <= finished_d;
      strict_hold_q <= (parked_d & strict_d & ~finished_d) != '0;
    end
  end

  // entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coherent_q <= '0;
      write_q <= '0;
      eviction_q <= '0;
      writeback_op_q <= '0;
      evc_op_q <= '0;
      quiet_q <= '0;
      stale_q <= '0;
      direct_q <= '0;
      planned_poison_q <= '0;
      owner_valid_q <= '0;
      data_kind_q <= '0;
      slot_need_q <= '0;
      released_q <= '0;
      data_got_q <= '0;
      out_q <= '0;
      writeback_issued_q <= '0;
      poison_issued_q <= '0;
      writeback_failed_q <= '0;
      to_push_q <= '0;
      pending_q <= '0;
    end else begin
      for (int unsigned e = 0; e < TRACKERS; e++) begin
        if (grant_hit[e]) begin
          coherent_q[e] <= arbiter_tracker_grant_i.header.coherent || grant_eviction;
          write_q[e] <= grant_write;
          eviction_q[e] <= grant_eviction;
          writeback_op_q[e] <= grant_writeback;
          evc_op_q[e] <= grant_evc;
          quiet_q[e] <= 1'b0;
          stale_q[e] <= 1'b0;
          direct_q[e] <= 1'b0;
          planned_poison_q[e] <= 1'b0;
          owner_valid_q[e] <= 1'b0;
          slot_need_q[e] <= 1'b0;
          released_q[e] <= 1'b0;
          data_got_q[e] <= 1'b0;
          out_q[e] <= 1'b0;
          writeback_issued_q[e] <= 1'b0;
          poison_issued_q[e] <= 1'b0;
          writeback_failed_q[e] <= 1'b0;
        end
        if (plan_hit[e]) begin
          quiet_q[e] <= plan_quiet;
          stale_q[e] <= plan_stale;
          direct_q[e] <= !plan_quiet && !plan_eviction && !plan_poison && (plan_snooped == '0);
          planned_poison_q[e] <= plan_poison;
          owner_valid_q[e] <= filter_tracker_plan_i.owner_valid;
          data_kind_q[e] <= plan_data_kind;
          slot_need_q[e] <= plan_slot_need;
        end
        if (release_hit[e]) released_q[e] <= 1'b1;
        if (data_hit[e]) data_got_q[e] <= 1'b1;
        if (load_hit[e]) begin
          out_q[e] <= writeback_next[e] || poison_next[e];
          if (writeback_next[e]) writeback_issued_q[e] <= 1'b1;
          if (poison_next[e]) poison_issued_q[e] <= 1'b1;
        end
        if (prelim_hit[e]) begin
          out_q[e] <= 1'b0;
          if (complete_sequencer_failed_i) writeback_failed_q[e] <= 1'b1;
        end
        if (evicted_hit[e]) out_q[e] <= 1'b0;
      end
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        entry_vector_t planned;
        planned = plan_snooped[h] ? plan_hit : '0;
        if (ingress_tracker_fatal_i[h]) begin
          to_push_q[h] <= '0;
          pending_q[h] <= '0;
        end else begin
          to_push_q[h] <= (to_push_q[h] & ~push_hit[h] & ~grant_hit) | planned;
          pending_q[h] <= (pending_q[h] & ~answer_hit[h] & ~grant_hit) | push_hit[h];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < TRACKERS; e++) begin
      if (grant_hit[e]) begin
        kind_q[e]   <= COMMAND_OWN;
        offset_q[e] <= pool_offset(arbiter_tracker_grant_i.header.line);
      end
      if (load_hit[e]) begin
        if (writeback_next[e]) kind_q[e] <= COMMAND_WRITEBACK;
        else if (poison_next[e]) kind_q[e] <= COMMAND_POISON;
        else kind_q[e] <= COMMAND_OWN;
      end
      if (plan_hit[e]) begin
        owner_q[e] <= filter_tracker_plan_i.owner;
        host_index_q[e] <= filter_tracker_plan_i.host_index;
      end
    end
  end

  assign sequencer_complete_kind_o = kind_q[complete_sequencer_index_i];
  assign sequencer_move_host_index_o = host_index_q[move_sequencer_index_i];
  assign sequencer_move_offset_o = offset_q[move_sequencer_index_i];

  // events
  coherent_event_t event_q;
  logic [ANSWER_COUNT_W-1:0] transfers;

  always_comb begin
    transfers = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++)
    transfers = transfers + ANSWER_COUNT_W'(answer_taken[h]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q.owner_transfers <= transfers;
      event_q.poisoned_line <= command_take_issue && command_kind_q == COMMAND_POISON &&
          command_lost_q;
    end
  end

  assign tracker_regs_coherent_o = event_q;

endmodule
