module edg_hazard_sva
  import edg_pkg::*;
#(
    parameter  int unsigned TRACKERS = 192,
    localparam int unsigned INDEX_W  = (TRACKERS > 1) ? $clog2(TRACKERS) : 1
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         arbiter_hazard_grant_valid_i,
    input logic      [   TRACKER_ID_W-1:0]              arbiter_hazard_grant_entry_i,
    input logic      [    POOL_LINE_W-1:0]              arbiter_hazard_grant_line_i,
    input logic                                         pipe_match_h1,
    input logic                                         order_turn,
    input logic      [                2:0]              wake_burst_q,
    input complete_t [ COMPLETE_PORTS-1:0]              tracker_hazard_complete_i,
    input issue_t                                       hazard_tracker_issue_o,
    input logic                                         tracker_hazard_issue_ready_i,
    input logic      [       TRACKERS-1:0]              entry_valid_q,
    input logic      [       TRACKERS-1:0]              entry_youngest_q,
    input logic      [       TRACKERS-1:0]              entry_waiting_q,
    input logic      [       TRACKERS-1:0]              successor_valid_q,
    input logic      [    POOL_LINE_W-1:0]              entry_line_q                 [TRACKERS],
    input logic      [        INDEX_W-1:0]              successor_entry_q            [TRACKERS],
    input logic                                         request_h2_valid_q,
    // only the index bits are compared, because entries are below TRACKERS
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      [   TRACKER_ID_W-1:0]              request_h2_entry_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [       TRACKERS-1:0]              predecessor_h2_q,
    input logic      [ COMPLETE_PORTS-1:0]              woken_valid_q,
    input logic      [ COMPLETE_PORTS-1:0][INDEX_W-1:0] woken_entry_q,
    input logic                                         order_valid,
    input logic      [        INDEX_W-1:0]              order_tail,
    input logic                                         plan_h3_valid_q,
    input logic      [        INDEX_W-1:0]              plan_h3_entry_q,
    input logic      [        INDEX_W-1:0]              h2_link_index,
    input logic      [ COMPLETE_PORTS-1:0]              wake_link_valid,
    input logic      [ COMPLETE_PORTS-1:0][INDEX_W-1:0] wake_link_index,
    input complete_t                                    hazard_tracker_release_o,
    input logic                                         arbiter_hazard_grant_strict_i,
    input logic      [       TRACKERS-1:0]              predecessor_h1,
    input logic                                         request_h2_strict_q,
    input logic                                         linked_h2,
    input logic      [TRACKER_COUNT_W-1:0]              strict_span_q,
    input logic      [TRACKER_COUNT_W-1:0]              order_count,
    input logic      [        INDEX_W-1:0]              order_head,
    input logic                                         wake_valid,
    input logic                                         wake_pop,
    input logic                                         order_pop
);

  // The assertions are disabled through a copy of the reset, because the linter reports a
  // net used both as an asynchronous reset and in a synchronous condition.
  logic                checker_off;
  logic [TRACKERS-1:0] issued_q;
  logic [TRACKERS-1:0] issue_hit;
  logic [TRACKERS-1:0] complete_hit;
  logic                issue_fire;
  logic                written_valid_q;
  logic [ INDEX_W-1:0] written_entry_q;
  logic                youngest_duplicate;
  logic                line_issued_twice;
  logic                successor_broken;
  logic                grant_meets_completion;
  logic                grant_meets_wake;
  logic                woken_linked;

  assign checker_off = !rst_n;
  assign issue_fire  = hazard_tracker_issue_o.valid && tracker_hazard_issue_ready_i;

  always_comb begin
    issue_hit    = '0;
    complete_hit = '0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      issue_hit[i] = issue_fire && (hazard_tracker_issue_o.entry == TRACKER_ID_W'(i));
      for (int unsigned k = 0; k < COMPLETE_PORTS; k++) begin
        if (tracker_hazard_complete_i[k].valid &&
            (tracker_hazard_complete_i[k].entry == TRACKER_ID_W'(i))) begin
          complete_hit[i] = 1'b1;
        end
      end
    end
  end

  // entries issued and not completed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else begin
      issued_q <= (issued_q | issue_hit) & ~complete_hit;
    end
  end

  // entry written as youngest in the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid_q <= 1'b0;
      written_entry_q <= '0;
    end else begin
      written_valid_q <= request_h2_valid_q;
      written_entry_q <= request_h2_entry_q[INDEX_W-1:0];
    end
  end

  // a youngest flag is only ever set by an H2 write, so checking each write suffices
  always_comb begin
    youngest_duplicate = 1'b0;
    if (written_valid_q && entry_youngest_q[written_entry_q]) begin
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        if ((INDEX_W'(i) != written_entry_q) && entry_valid_q[i] && entry_youngest_q[i] &&
            (entry_line_q[i] == entry_line_q[written_entry_q])) begin
          youngest_duplicate = 1'b1;
        end
      end
    end
  end

  always_comb begin
    line_issued_twice = 1'b0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      if (issue_fire && issued_q[i] && (entry_line_q[i] == hazard_tracker_issue_o.line)) begin
        line_issued_twice = 1'b1;
      end
    end
  end

  always_comb begin
    successor_broken = 1'b0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      if (successor_valid_q[i] && (!entry_valid_q[i] ||
          !entry_valid_q[successor_entry_q[i]] || !entry_waiting_q[successor_entry_q[i]])) begin
        successor_broken = 1'b1;
      end
    end
  end

  // a grant in H1 meets the completion of an entry of its own line
  always_comb begin
    grant_meets_completion = 1'b0;
    for (int unsigned k = 0; k < COMPLETE_PORTS; k++) begin
      if (arbiter_hazard_grant_valid_i && tracker_hazard_complete_i[k].valid &&
          (entry_line_q[tracker_hazard_complete_i[k].entry[INDEX_W-1:0]] ==
           arbiter_hazard_grant_line_i)) begin
        grant_meets_completion = 1'b1;
      end
    end
  end

  // a grant in H1 names the line of an entry whose wake is registered
  always_comb begin
    grant_meets_wake = 1'b0;
    for (int unsigned k = 0; k < COMPLETE_PORTS; k++) begin
      if (arbiter_hazard_grant_valid_i && woken_valid_q[k] &&
          (entry_line_q[woken_entry_q[k]] == arbiter_hazard_grant_line_i)) begin
        grant_meets_wake = 1'b1;
      end
    end
  end

  // a registered wake names an entry that some predecessor still links
  always_comb begin
    woken_linked = 1'b0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      for (int unsigned k = 0; k < COMPLETE_PORTS; k++) begin
        if (woken_valid_q[k] && successor_valid_q[i] && (successor_entry_q[i] == woken_entry_q[k])) begin
          woken_linked = 1'b1;
        end
      end
    end
  end

  // commit order of every entry, and the strict ones not yet issued
  logic [31:0] commit_count_q;
  logic [31:0] commit_number_q[TRACKERS];
  logic [TRACKERS-1:0] strict_waiting_q;
  logic [TRACKERS-1:0] grant_hit;
  logic issue_passes_strict;

  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      grant_hit[i] = arbiter_hazard_grant_valid_i &&
          (arbiter_hazard_grant_entry_i == TRACKER_ID_W'(i));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_count_q   <= '0;
      strict_waiting_q <= '0;
    end else begin
      if (arbiter_hazard_grant_valid_i) commit_count_q <= commit_count_q + 1'b1;
      strict_waiting_q <= (strict_waiting_q & ~issue_hit) |
          (arbiter_hazard_grant_strict_i ? grant_hit : '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      if (grant_hit[i]) commit_number_q[i] <= commit_count_q;
    end
  end

  always_comb begin
    issue_passes_strict = 1'b0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      if (issue_fire && strict_waiting_q[i] &&
          (INDEX_W'(i) != hazard_tracker_issue_o.entry[INDEX_W-1:0]) &&
          (commit_number_q[i] < commit_number_q[hazard_tracker_issue_o.entry[INDEX_W-1:0]])) begin
        issue_passes_strict = 1'b1;
      end
    end
  end

  // an entry of a line issues only once every entry of its line committed before it completed
  logic issue_passes_line;

  always_comb begin
    issue_passes_line = 1'b0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      if (issue_fire && entry_valid_q[i] &&
          (INDEX_W'(i) != hazard_tracker_issue_o.entry[INDEX_W-1:0]) &&
          (entry_line_q[i] == hazard_tracker_issue_o.line) &&
          (commit_number_q[i] < commit_number_q[hazard_tracker_issue_o.entry[INDEX_W-1:0]])) begin
        issue_passes_line = 1'b1;
      end
    end
  end

  // inputs
  a_grant_entry_range :
  assert property (@(posedge clk) disable iff (checker_off)
    arbiter_hazard_grant_valid_i |-> (TRACKER_COUNT_W'(arbiter_hazard_grant_entry_i) < TRACKER_COUNT_W'(TRACKERS)));

  a_grant_entry_free :
  assert property (@(posedge clk) disable iff (checker_off)
    arbiter_hazard_grant_valid_i |->
      !entry_valid_q[arbiter_hazard_grant_entry_i[INDEX_W-1:0]]);

  // a commit without a command of its own may complete in the cycle the tracker takes it
  for (genvar k = 0; k < COMPLETE_PORTS; k++) begin : g_complete
    a_complete_range :
    assert property (@(posedge clk) disable iff (checker_off)
      tracker_hazard_complete_i[k].valid |->
        (TRACKER_COUNT_W'(tracker_hazard_complete_i[k].entry) < TRACKER_COUNT_W'(TRACKERS)));

    a_complete_issued :
    assert property (@(posedge clk) disable iff (checker_off)
      tracker_hazard_complete_i[k].valid |->
        issued_q[tracker_hazard_complete_i[k].entry[INDEX_W-1:0]] ||
        ((k == COMPLETE_QUIET) && issue_hit[tracker_hazard_complete_i[k].entry[INDEX_W-1:0]]));

    for (genvar j = k + 1; j < COMPLETE_PORTS; j++) begin : g_other
      a_complete_distinct :
      assert property (@(posedge clk) disable iff (checker_off)
        tracker_hazard_complete_i[k].valid && tracker_hazard_complete_i[j].valid |->
          (tracker_hazard_complete_i[k].entry != tracker_hazard_complete_i[j].entry));
    end
  end

  // the release names the entry that the issue register shows next
  a_release_issue :
  assert property (@(posedge clk) disable iff (checker_off)
    hazard_tracker_release_o.valid |=> hazard_tracker_issue_o.valid &&
      hazard_tracker_issue_o.entry == $past(hazard_tracker_release_o.entry));

  // strict entries never chain, because the capture rule keeps their lines out of flight
  a_strict_no_predecessor :
  assert property (@(posedge clk) disable iff (checker_off)
    arbiter_hazard_grant_valid_i && arbiter_hazard_grant_strict_i |-> predecessor_h1 == '0);

  a_strict_not_linked :
  assert property (@(posedge clk) disable iff (checker_off)
    request_h2_valid_q && request_h2_strict_q |-> !linked_h2);

  // strict issue: commit order, and nothing passes an earlier strict entry
  a_issue_after_strict :
  assert property (@(posedge clk) disable iff (checker_off) !issue_passes_strict);

  // the pops take the burst's end from a flop of its own
  a_burst_flag :
  assert property (@(posedge clk) disable iff (checker_off)
    order_turn == (order_valid && (wake_burst_q == 3'd4)));

  a_strict_span_in_list :
  assert property (@(posedge clk) disable iff (checker_off) strict_span_q <= order_count);

  a_strict_wake_closed :
  assert property (@(posedge clk) disable iff (checker_off) strict_span_q != '0 |-> !wake_pop);

  a_order_head_ready :
  assert property (@(posedge clk) disable iff (checker_off)
    order_valid |-> !entry_waiting_q[order_head]);

  a_order_progress :
  assert property (@(posedge clk) disable iff (checker_off)
    strict_span_q != '0 && hazard_tracker_issue_o.valid == 1'b0 |-> order_pop);

  // cam
  a_youngest_unique :
  assert property (@(posedge clk) disable iff (checker_off) !youngest_duplicate);

  a_predecessor_onehot :
  assert property (@(posedge clk) disable iff (checker_off) request_h2_valid_q |-> $onehot0(
      predecessor_h2_q
  ));

  a_successor_from_valid :
  assert property (@(posedge clk) disable iff (checker_off) !successor_broken);

  a_flags_of_valid :
  assert property (@(posedge clk) disable iff (checker_off)
    ((entry_youngest_q | entry_waiting_q | issued_q) & ~entry_valid_q) == '0);

  // registered wakes
  for (genvar k = 0; k < COMPLETE_PORTS; k++) begin : g_woken
    a_woken_waiting :
    assert property (@(posedge clk) disable iff (checker_off)
      woken_valid_q[k] |-> entry_valid_q[woken_entry_q[k]] && entry_waiting_q[woken_entry_q[k]]);

    for (genvar j = k + 1; j < COMPLETE_PORTS; j++) begin : g_other
      a_woken_distinct :
      assert property (@(posedge clk) disable iff (checker_off)
        woken_valid_q[k] && woken_valid_q[j] |-> (woken_entry_q[k] != woken_entry_q[j]));
    end

    a_link_writes_apart :
    assert property (@(posedge clk) disable iff (checker_off)
      wake_link_valid[k] |->
        !(request_h2_valid_q && (order_valid || plan_h3_valid_q) &&
          (wake_link_index[k] == h2_link_index)) &&
        !(plan_h3_valid_q && order_valid && (wake_link_index[k] == order_tail)));
  end

  // a coherent commit in H3 is listed, never chained
  a_plan_entry_ready :
  assert property (@(posedge clk) disable iff (checker_off)
    plan_h3_valid_q |-> entry_valid_q[plan_h3_entry_q] && !entry_waiting_q[plan_h3_entry_q]);

  a_woken_unlinked :
  assert property (@(posedge clk) disable iff (checker_off) !woken_linked);

  // issue
  a_issue_valid_entry :
  assert property (@(posedge clk) disable iff (checker_off)
    hazard_tracker_issue_o.valid |->
      entry_valid_q[hazard_tracker_issue_o.entry[INDEX_W-1:0]] &&
      (entry_line_q[hazard_tracker_issue_o.entry[INDEX_W-1:0]] == hazard_tracker_issue_o.line));

  a_issue_not_waiting :
  assert property (@(posedge clk) disable iff (checker_off)
    hazard_tracker_issue_o.valid |-> !entry_waiting_q[hazard_tracker_issue_o.entry[INDEX_W-1:0]]);

  a_issue_once :
  assert property (@(posedge clk) disable iff (checker_off)
    hazard_tracker_issue_o.valid |-> !issued_q[hazard_tracker_issue_o.entry[INDEX_W-1:0]]);

  a_issue_line_exclusive :
  assert property (@(posedge clk) disable iff (checker_off) !line_issued_twice);

  a_issue_line_order :
  assert property (@(posedge clk) disable iff (checker_off) !issue_passes_line);

  a_issue_stable :
  assert property (@(posedge clk) disable iff (checker_off)
    hazard_tracker_issue_o.valid && !tracker_hazard_issue_ready_i |=>
      $stable(
      hazard_tracker_issue_o
  ));

  // corner cases reached
  c_pipe_match :
  cover property (@(posedge clk) disable iff (checker_off) arbiter_hazard_grant_valid_i && pipe_match_h1);

  c_h1_completing :
  cover property (@(posedge clk) disable iff (checker_off) grant_meets_completion);

  c_requalify :
  cover property (@(posedge clk) disable iff (checker_off)
    request_h2_valid_q && (predecessor_h2_q != '0) && ((predecessor_h2_q & complete_hit) != '0));

  c_two_completions :
  cover property (@(posedge clk) disable iff (checker_off)
    tracker_hazard_complete_i[0].valid && tracker_hazard_complete_i[1].valid);

  c_two_wakes :
  cover property (@(posedge clk) disable iff (checker_off)
    tracker_hazard_complete_i[0].valid && tracker_hazard_complete_i[1].valid &&
    successor_valid_q[tracker_hazard_complete_i[0].entry[INDEX_W-1:0]] &&
    successor_valid_q[tracker_hazard_complete_i[1].entry[INDEX_W-1:0]]);

  c_grant_at_wake :
  cover property (@(posedge clk) disable iff (checker_off) grant_meets_wake);

  c_order_turn :
  cover property (@(posedge clk) disable iff (checker_off) order_turn);

  c_strict_holds_wake :
  cover property (@(posedge clk) disable iff (checker_off) strict_span_q != '0 && wake_valid);

endmodule

bind edg_hazard edg_hazard_sva #(
    .TRACKERS(TRACKERS)
) u_edg_hazard_sva (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .arbiter_hazard_grant_valid_i (arbiter_hazard_grant_i.valid),
    .arbiter_hazard_grant_entry_i (arbiter_hazard_grant_i.entry),
    .arbiter_hazard_grant_line_i  (arbiter_hazard_grant_i.header.line),
    .pipe_match_h1                (pipe_match_h1),
    .order_turn                   (order_turn),
    .tracker_hazard_complete_i    (tracker_hazard_complete_i),
    .hazard_tracker_issue_o       (hazard_tracker_issue_o),
    .tracker_hazard_issue_ready_i (tracker_hazard_issue_ready_i),
    .entry_valid_q                (entry_valid_q),
    .entry_youngest_q             (entry_youngest_q),
    .entry_waiting_q              (entry_waiting_q),
    .successor_valid_q            (successor_valid_q),
    .entry_line_q                 (entry_line_q),
    .successor_entry_q            (successor_entry_q),
    .request_h2_valid_q           (request_h2_valid_q),
    .request_h2_entry_q           (request_h2_entry_q),
    .predecessor_h2_q             (predecessor_h2_q),
    .woken_valid_q                (woken_valid_q),
    .woken_entry_q                (woken_entry_q),
    .order_valid                  (order_valid),
    .wake_burst_q                 (wake_burst_q),
    .order_tail                   (order_tail),
    .plan_h3_valid_q              (plan_h3_valid_q),
    .plan_h3_entry_q              (plan_h3_entry_q),
    .h2_link_index                (h2_link_index),
    .wake_link_valid              (wake_link_valid),
    .wake_link_index              (wake_link_index),
    .hazard_tracker_release_o     (hazard_tracker_release_o),
    .arbiter_hazard_grant_strict_i(arbiter_hazard_grant_i.strict),
    .predecessor_h1               (predecessor_h1),
    .request_h2_strict_q          (request_h2_strict_q),
    .linked_h2                    (linked_h2),
    .strict_span_q                (strict_span_q),
    .order_count                  (order_count),
    .order_head                   (order_head),
    .wake_valid                   (wake_valid),
    .wake_pop                     (wake_pop),
    .order_pop                    (order_pop)
);
