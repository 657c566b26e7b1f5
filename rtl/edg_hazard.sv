module edg_hazard
  import edg_pkg::*;
#(
    parameter int unsigned TRACKERS = 192
) (
    input  logic            clk,
    input  logic            rst_n,
    input  grant_t          arbiter_hazard_grant_i,
    input  complete_t [COMPLETE_PORTS-1:0] tracker_hazard_complete_i,
    output issue_t                         hazard_tracker_issue_o,
    input  logic                           tracker_hazard_issue_ready_i,
    output complete_t                      hazard_tracker_release_o,
    output logic                           hazard_arbiter_ready_o
);

  localparam int unsigned INDEX_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam int unsigned COMPLETIONS = COMPLETE_PORTS;

  // the arbiter stops granting once the ready backlog, the grants in H1 and H2 and one more
  // pick would exceed this many entries
  localparam int unsigned BACKLOG_LIMIT = 8;
  localparam int unsigned BACKLOG_W = TRACKER_COUNT_W + 2;
  localparam int unsigned WAKE_BURST = 4;
  localparam int unsigned BURST_W = $clog2(WAKE_BURST + 1);

  typedef logic [TRACKERS-1:0] entry_vector_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [TRACKER_COUNT_W-1:0] count_t;

  // cam state
  entry_vector_t                    entry_valid_q;
  entry_vector_t                    entry_youngest_q;
  entry_vector_t                    entry_waiting_q;
  entry_vector_t                    successor_valid_q;
  logic          [ POOL_LINE_W-1:0] entry_line_q              [TRACKERS];
  index_t                           successor_entry_q         [TRACKERS];
  index_t                           next_entry_q              [TRACKERS];

  // pipeline
  issue_t                           request_h1;
  entry_vector_t                    cam_match_h1;
  logic                             pipe_match_h1;
  entry_vector_t                    predecessor_h1;
  logic                             request_h2_valid_q;
  logic                             request_h2_strict_q;
  logic                             request_h2_coherent_q;
  logic          [TRACKER_ID_W-1:0] request_h2_entry_q;
  logic          [ POOL_LINE_W-1:0] request_h2_line_q;
  entry_vector_t                    predecessor_h2_q;
  index_t                           predecessor_index_h2;
  logic                             predecessor_completing_h2;
  logic                             linked_h2;
  logic                             ready_h2;
  entry_vector_t                    link_write_h2;
  entry_vector_t                    new_write_h2;

  // a coherent commit waits one stage for its snoop plan
  logic                             plan_h3_valid_q;
  logic                             plan_h3_strict_q;
  index_t                           plan_h3_entry_q;

  // completions and wakes
  entry_vector_t                    complete_hit;
  logic          [ COMPLETIONS-1:0] woken_valid;
  index_t        [ COMPLETIONS-1:0] woken_entry;
  logic          [ COMPLETIONS-1:0] woken_valid_q;
  index_t        [ COMPLETIONS-1:0] woken_entry_q;

  entry_vector_t                    wake_hit;

  // issue lists
  logic                             wake_valid;
  index_t                           wake_head;
  count_t                           wake_count;
  logic          [ COMPLETIONS-1:0] wake_link_valid;
  index_t        [ COMPLETIONS-1:0] wake_link_index;
  index_t        [ COMPLETIONS-1:0] wake_link_entry;
  logic                             order_valid;
  index_t                           order_head;
  count_t                           order_count;
  index_t                           order_tail;

  // The order list links are written from the tail instead, and the wake list tail is not
  // needed outside the list.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [               1:0] order_link_valid;
  index_t        [               1:0] order_link_index;
  index_t        [               1:0] order_link_entry;
  index_t                           wake_tail;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             order_push_h2;
  logic          [               1:0] order_push_both;
  logic                             wake_open;
  logic                             order_turn;
  logic                             wake_pick;
  logic          [     BURST_W-1:0] wake_burst_q;
  logic                             burst_full_q;
  logic                             issue_load;
  logic                             wake_pop;
  logic                             order_pop;
  index_t                           issue_entry;
  logic                             issue_valid_q;
  logic          [TRACKER_ID_W-1:0] issue_entry_q;
  logic          [ POOL_LINE_W-1:0] issue_line_q;
  logic                             arbiter_ready_q;
  logic          [   BACKLOG_W-1:0] backlog;

  function automatic entry_vector_t decode(input logic [TRACKER_ID_W-1:0] entry);
    entry_vector_t onehot;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      onehot[i] = (entry == TRACKER_ID_W'(i));
    end
    return onehot;
  endfunction

  // Table reads go through a one-hot select, because TRACKERS need not be a power of two
  // and an index past the last entry must read as zero rather than as an undefined value.
  function automatic logic flag_at(input entry_vector_t flags, input index_t index);
    return |(flags & decode(TRACKER_ID_W'(index)));
  endfunction

  function automatic index_t link_at(input index_t links[TRACKERS], input index_t index);
    index_t value;
    value = '0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      value = value | (links[i] & {INDEX_W{index == index_t'(i)}});
    end
    return value;
  endfunction

  function automatic logic [POOL_LINE_W-1:0] line_at(input logic [POOL_LINE_W-1:0] lines[TRACKERS],
                                                     input index_t index);
    logic [POOL_LINE_W-1:0] value;
    value = '0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      value = value | (lines[i] & {POOL_LINE_W{index == index_t'(i)}});
    end
    return value;
  endfunction

  function automatic index_t encode(input entry_vector_t onehot);
    index_t index;
    index = '0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      index = index | (index_t'(i) & {INDEX_W{onehot[i]}});
    end
    return index;
  endfunction

  // Entries are below TRACKERS, so the bits above the index are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t index_of(input logic [TRACKER_ID_W-1:0] entry);
    return entry[INDEX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // completing entries
  always_comb begin
    complete_hit = '0;
    for (int unsigned k = 0; k < COMPLETIONS; k++) begin
      if (tracker_hazard_complete_i[k].valid) begin
        complete_hit = complete_hit | decode(tracker_hazard_complete_i[k].entry);
      end
    end
  end

  // h1 compare
  // Only the valid bit, the entry, the line, the strict flag and the coherent flag take part.
  /* verilator lint_off UNUSEDSIGNAL */
  grant_t grant_h1;
  /* verilator lint_on UNUSEDSIGNAL */
  assign grant_h1 = arbiter_hazard_grant_i;

  assign request_h1.valid = grant_h1.valid;
  assign request_h1.entry = grant_h1.entry;
  assign request_h1.line = grant_h1.header.line;

  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      cam_match_h1[i] = entry_valid_q[i] && entry_youngest_q[i] && !complete_hit[i] &&
          (entry_line_q[i] == request_h1.line);
    end
  end

  // The request in H2 is not in the cam yet and takes the youngest flag of its own
  // predecessor at the end of this cycle, so a match on it replaces every cam match.
  assign pipe_match_h1  = request_h2_valid_q && (request_h2_line_q == request_h1.line);
  assign predecessor_h1 = pipe_match_h1 ? decode(request_h2_entry_q) : cam_match_h1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_h2_valid_q    <= 1'b0;
      request_h2_strict_q   <= 1'b0;
      request_h2_coherent_q <= 1'b0;
    end else begin
      request_h2_valid_q    <= request_h1.valid;
      request_h2_strict_q   <= request_h1.valid && grant_h1.strict;
      request_h2_coherent_q <= request_h1.valid && grant_h1.header.coherent;
    end
  end

  always_ff @(posedge clk) begin
    if (request_h1.valid) begin
      request_h2_entry_q <= request_h1.entry;
      request_h2_line_q  <= request_h1.line;
      predecessor_h2_q   <= predecessor_h1;
    end
  end

  // h2 resolve
  // The registered match is one-hot, so it serves as the link write enable. A predecessor
  // that completes in this cycle leaves the new entry ready. Its index is encoded from the
  // register and compared with the completing entries, to keep the late completion off a
  // reduction over every entry.
  assign predecessor_index_h2 = encode(predecessor_h2_q);

  always_comb begin
    predecessor_completing_h2 = 1'b0;
    for (int unsigned k = 0; k < COMPLETIONS; k++) begin
      if (tracker_hazard_complete_i[k].valid &&
          (tracker_hazard_complete_i[k].entry == TRACKER_ID_W'(predecessor_index_h2))) begin
        predecessor_completing_h2 = 1'b1;
      end
    end
  end

  assign linked_h2 = request_h2_valid_q && |(predecessor_h2_q & entry_valid_q) &&
      !predecessor_completing_h2;
  assign ready_h2 = request_h2_valid_q && !linked_h2;
  assign link_write_h2 = linked_h2 ? predecessor_h2_q : '0;
  assign new_write_h2 = request_h2_valid_q ? decode(request_h2_entry_q) : '0;

  // wake successors
  // The successor read is registered and the wake takes effect one cycle after the
  // completion, because the read and the list push do not fit in one cycle behind the
  // completion. The woken entry stays waiting until then.
  always_comb begin
    for (int unsigned k = 0; k < COMPLETIONS; k++) begin
      woken_entry[k] = link_at(successor_entry_q, index_of(tracker_hazard_complete_i[k].entry));
      woken_valid[k] = tracker_hazard_complete_i[k].valid &&
          flag_at(successor_valid_q, index_of(tracker_hazard_complete_i[k].entry));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      woken_valid_q <= '0;
    end else begin
      woken_valid_q <= woken_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < COMPLETIONS; k++) begin
      if (woken_valid[k]) woken_entry_q[k] <= woken_entry[k];
    end
  end

  always_comb begin
    wake_hit = '0;
    for (int unsigned k = 0; k < COMPLETIONS; k++) begin
      if (woken_valid_q[k]) begin
        wake_hit = wake_hit | decode(TRACKER_ID_W'(woken_entry_q[k]));
      end
    end
  end

  // cam flags
  // the waiting flags are read only by the checker and the order proof
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q     <= '0;
      entry_youngest_q  <= '0;
      entry_waiting_q   <= '0;
      successor_valid_q <= '0;
    end else begin
      entry_valid_q <= (entry_valid_q & ~complete_hit) | new_write_h2;
      entry_youngest_q <= (entry_youngest_q & ~complete_hit & ~link_write_h2) | new_write_h2;
      entry_waiting_q   <= (entry_waiting_q & ~wake_hit & ~new_write_h2) |
          (linked_h2 ? new_write_h2 : '0);
      successor_valid_q <= (successor_valid_q & ~complete_hit) | link_write_h2;
    end
  end

  // cam data
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      if (new_write_h2[i]) entry_line_q[i] <= request_h2_line_q;
      if (link_write_h2[i]) successor_entry_q[i] <= index_of(request_h2_entry_q);
    end
  end

  // h3, a ready coherent commit is listed once its plan is in the tracker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_h3_valid_q  <= 1'b0;
      plan_h3_strict_q <= 1'b0;
    end else begin
      plan_h3_valid_q  <= ready_h2 && request_h2_coherent_q;
      plan_h3_strict_q <= ready_h2 && request_h2_coherent_q && request_h2_strict_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ready_h2 && request_h2_coherent_q) plan_h3_entry_q <= index_of(request_h2_entry_q);
  end

  // issue lists
  // Woken entries go first. The order list holds the entries that were ready in H2, or in H3
  // for a coherent commit, in commit order. A steady stream of wakes would starve the order
  // list, so its head takes the port after WAKE_BURST woken entries in a row.
  assign order_push_h2 = ready_h2 && !request_h2_coherent_q;
  assign order_push_both = {order_push_h2, plan_h3_valid_q};
  assign issue_load  = !issue_valid_q || tracker_hazard_issue_ready_i;
  assign order_turn  = order_valid && burst_full_q;

  // The list to pop is chosen before the issue handshake, which comes late from the tracker, so
  // the entry released to the tracker does not wait on it. Only the pops and the release's valid do.
  assign wake_pick   = wake_valid && wake_open && !order_turn;
  assign wake_pop    = issue_load && wake_pick;
  assign order_pop   = issue_load && order_valid && !wake_pick;
  assign issue_entry = wake_pick ? wake_head : order_head;

  // strict issue
  // The drain at the start of a capture leaves no live entry in flight, so every woken entry
  // was committed after the strict entries still in the order list. The wake list waits until
  // the youngest of them has issued. The span counts the order list from its head to it.
  logic [TRACKER_COUNT_W-1:0] strict_span_q;
  logic [TRACKER_COUNT_W-1:0] order_count_next;

  assign order_count_next = order_count + TRACKER_COUNT_W'(order_push_h2) +
      TRACKER_COUNT_W'(plan_h3_valid_q) - TRACKER_COUNT_W'(order_pop);
  assign wake_open = (strict_span_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strict_span_q <= '0;
    end else if (order_push_h2 && request_h2_strict_q) begin
      strict_span_q <= order_count_next;
    end else if (plan_h3_strict_q) begin
      strict_span_q <= order_count_next - TRACKER_COUNT_W'(order_push_h2);
    end else if (order_pop && !wake_open) begin
      strict_span_q <= strict_span_q - 1'b1;
    end
  end

  edg_hazard_list #(
      .TRACKERS(TRACKERS),
      .PUSHES  (COMPLETIONS)
  ) u_wake_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_i      (woken_valid_q),
      .push_entry_i(woken_entry_q),
      .pop_i       (wake_pop),
      .next_entry_i(link_at(next_entry_q, wake_head)),
      .link_valid_o(wake_link_valid),
      .link_index_o(wake_link_index),
      .link_entry_o(wake_link_entry),
      .valid_o     (wake_valid),
      .head_o      (wake_head),
      .tail_o      (wake_tail),
      .count_o     (wake_count)
  );

  edg_hazard_list #(
      .TRACKERS(TRACKERS),
      .PUSHES  (2)
  ) u_order_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_i      (order_push_both),
      .push_entry_i({index_of(request_h2_entry_q), plan_h3_entry_q}),
      .pop_i       (order_pop),
      .next_entry_i(link_at(next_entry_q, order_head)),
      .link_valid_o(order_link_valid),
      .link_index_o(order_link_index),
      .link_entry_o(order_link_entry),
      .valid_o     (order_valid),
      .head_o      (order_head),
      .tail_o      (order_tail),
      .count_o     (order_count)
  );

  // the burst's end has a flop of its own, because both pops wait on it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_burst_q <= '0;
      burst_full_q <= 1'(WAKE_BURST == 0);
    end else if (order_pop || !order_valid) begin
      wake_burst_q <= '0;
      burst_full_q <= 1'(WAKE_BURST == 0);
    end else if (wake_pop) begin
      wake_burst_q <= wake_burst_q + 1'b1;
      burst_full_q <= (wake_burst_q + 1'b1) == BURST_W'(WAKE_BURST);
    end
  end

  // list links, at most five per cycle and never on the same entry
  // The order tail, or the coherent entry pushed from H3, takes the entry in H2 as its next
  // link whether or not that entry is pushed, which keeps the completion compare off the write
  // enable. The link is read only after a push, and a push writes the same value.
  index_t h2_link_index;

  assign h2_link_index = plan_h3_valid_q ? plan_h3_entry_q : order_tail;

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      for (int unsigned k = 0; k < COMPLETIONS; k++) begin
        if (wake_link_valid[k] && (wake_link_index[k] == index_t'(i))) begin
          next_entry_q[i] <= wake_link_entry[k];
        end
      end
      if (plan_h3_valid_q && order_valid && (order_tail == index_t'(i))) begin
        next_entry_q[i] <= plan_h3_entry_q;
      end
      if (request_h2_valid_q && (order_valid || plan_h3_valid_q) && (h2_link_index == index_t'(i)))
      begin
        next_entry_q[i] <= index_of(request_h2_entry_q);
      end
    end
  end

  // issue register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else if (issue_load) begin
      issue_valid_q <= wake_pop || order_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (wake_pop || order_pop) begin
      issue_entry_q <= TRACKER_ID_W'(issue_entry);
      issue_line_q  <= line_at(entry_line_q, issue_entry);
    end
  end

  // the entry that the issue register takes at this edge, for the snoop sequencer
  assign hazard_tracker_release_o.valid = wake_pop || order_pop;
  always_comb begin
    hazard_tracker_release_o.entry = '0;
    hazard_tracker_release_o.entry[INDEX_W-1:0] = issue_entry;
  end

  assign hazard_tracker_issue_o.valid = issue_valid_q;
  assign hazard_tracker_issue_o.entry = issue_entry_q;
  assign hazard_tracker_issue_o.line = issue_line_q;

  // arbiter ready
  assign backlog = BACKLOG_W'(wake_count) + BACKLOG_W'(woken_valid_q[0]) +
      BACKLOG_W'(woken_valid_q[1]) + BACKLOG_W'(woken_valid_q[2]) + BACKLOG_W'(order_count) +
      BACKLOG_W'(issue_valid_q) + BACKLOG_W'(plan_h3_valid_q) + BACKLOG_W'(request_h2_valid_q) +
      BACKLOG_W'(request_h1.valid) + BACKLOG_W'(1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arbiter_ready_q <= 1'b0;
    end else begin
      arbiter_ready_q <= (backlog <= BACKLOG_W'(BACKLOG_LIMIT));
    end
  end

  assign hazard_arbiter_ready_o = arbiter_ready_q;

endmodule
