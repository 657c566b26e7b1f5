module tb_edg_hazard;
  import edg_pkg::*;
  import edg_hazard_bench_pkg::*;

  parameter int unsigned TRACKERS = 24;
  localparam int unsigned BACKLOG_LIMIT = 8;
  localparam int unsigned WAKE_BURST = 4;

  // every entry ahead of a ready one can cost one issue plus a burst of woken entries
  localparam int unsigned ISSUE_BOUND = (WAKE_BURST + 1) * TRACKERS + 8;
  localparam int unsigned WAIT_LIMIT = 200;
  localparam int unsigned DRAIN_LIMIT = 4000;
  localparam int unsigned RANDOM_PHASES = 12;
  localparam int unsigned PHASE_CYCLES = 2500;
  localparam int unsigned CYCLE_WATCHDOG = 200000;

  localparam logic [POOL_LINE_W-1:0] LINE_X = 36'h1_2345_6780;
  localparam logic [POOL_LINE_W-1:0] LINE_Y = 36'h9_2345_6780;
  localparam logic [POOL_LINE_W-1:0] LINE_Z = 36'h1_2345_6781;

  logic            clk;
  logic            rst_n;
  grant_t          grant;
  complete_t [COMPLETE_PORTS-1:0] complete;
  complete_t       release_entry;
  issue_t          issue;
  logic            issue_ready;
  logic            arbiter_ready;

  edg_hazard #(
      .TRACKERS(TRACKERS)
  ) u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .arbiter_hazard_grant_i      (grant),
      .tracker_hazard_complete_i   (complete),
      .hazard_tracker_issue_o      (issue),
      .hazard_tracker_release_o    (release_entry),
      .tracker_hazard_issue_ready_i(issue_ready),
      .hazard_arbiter_ready_o      (arbiter_ready)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  edg_hazard_bench bench;
  int unsigned     errors;
  int unsigned     passed;
  int unsigned     failed;

  // one clock cycle: drive, wait for the edge, check what the unit did in the cycle
  task automatic tick();
    bench.drive();
    grant       <= bench.grant;
    complete    <= bench.complete;
    issue_ready <= bench.ready;
    @(posedge clk);
    bench.observe(issue, arbiter_ready);
    if (bench.cycle > CYCLE_WATCHDOG) begin
      bench.fail("cycle watchdog");
      report();
    end
  endtask

  task automatic idle(int n);
    repeat (n) tick();
  endtask

  task automatic send(logic [POOL_LINE_W-1:0] line, output int entry);
    bench.want_grant = 1'b1;
    bench.want_line  = line;
    tick();
    entry = bench.granted_entry;
  endtask

  task automatic send_entry(logic [POOL_LINE_W-1:0] line, int e);
    bench.want_entry = e;
    bench.want_grant = 1'b1;
    bench.want_line  = line;
    tick();
  endtask

  task automatic wait_issued(int e);
    int n;
    n = 0;
    while (bench.issued_cycle[e] < 0 && n < WAIT_LIMIT) begin
      tick();
      n++;
    end
    bench.expect_that(bench.issued_cycle[e] >= 0, $sformatf("entry %0d never issued", e));
  endtask

  task automatic finish_at(int e, int port);
    bench.expect_that(bench.entry_issued[e], $sformatf("entry %0d completes unissued", e));
    bench.force_complete[port] = e;
    tick();
  endtask

  task automatic reset_unit(int cycles);
    bench.in_reset = 1'b1;
    rst_n          = 1'b0;
    bench.clear();
    idle(cycles);

    // released after the edge, as the reset synchronizer does
    rst_n <= 1'b1;
    bench.in_reset = 1'b0;
  endtask

  // every case starts from reset, so that a failure does not spill into the next one
  task automatic start_case(string name);
    bench.case_name = name;
    bench.settle();
    reset_unit(2);
  endtask

  // release held entries, stop new grants and wait until every commit has completed
  task automatic end_case();
    int          n;
    int unsigned case_errors;
    bench.random_grants = 1'b0;
    bench.ready_percent = 100;
    bench.release_holds();
    n = 0;
    while ((bench.model.pending.size() != 0 || bench.last_grant_valid) && n < DRAIN_LIMIT) begin
      tick();
      n++;
    end
    bench.expect_that(bench.model.pending.size() == 0, $sformatf(
                      "%0d commits still pending after %0d cycles", bench.model.pending.size(), n));
    idle(4);
    case_errors = bench.take_errors();
    errors      = errors + case_errors;
    if (case_errors == 0) begin
      passed++;
      $display("PASS %s", bench.case_name);
    end else begin
      failed++;
      $display("FAIL %s", bench.case_name);
    end
  endtask

  task automatic report();
    errors = errors + bench.take_errors();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || errors != 0) $fatal(1, "hazard unit test failed");
    $finish;
  endtask

  // directed cases

  task automatic case_back_to_back(int offset);
    int z;
    int a;
    int b;
    int c;
    start_case($sformatf(
               "three same-line grants behind an in-flight entry, completion at %0d", offset));
    send(LINE_X, z);
    wait_issued(z);
    idle(3);
    for (int t = -1; t < 4; t++) begin
      if (t == offset) bench.force_complete[0] = z;
      case (t)
        0: send(LINE_X, a);
        1: send(LINE_X, b);
        2: send(LINE_X, c);
        default: tick();
      endcase
    end
    if (offset > 3) begin
      idle(20);
      bench.expect_that(
          bench.issued_cycle[a] < 0 && bench.issued_cycle[b] < 0 && bench.issued_cycle[c] < 0,
          "a successor issued while its predecessor was in flight");
      finish_at(z, 0);
    end
    wait_issued(a);
    idle(10);
    bench.expect_that(bench.issued_cycle[b] < 0, "second grant issued before the first completed");
    finish_at(a, 1);
    wait_issued(b);
    idle(10);
    bench.expect_that(bench.issued_cycle[c] < 0, "third grant issued before the second completed");
    finish_at(b, 0);
    wait_issued(c);
    end_case();
  endtask

  task automatic case_completion_offset(int port, int offset);
    int p;
    int n;
    int done;
    start_case($sformatf(
               "same-line grant with the predecessor completing on port %0d at %0d", port, offset));
    send(LINE_Y, p);
    wait_issued(p);
    idle(2);
    for (int t = -1; t < 3; t++) begin
      if (t == offset) begin
        bench.force_complete[port] = p;
        done = bench.cycle;
      end
      if (t == 0) send(LINE_Y, n);
      else tick();
    end
    wait_issued(n);
    bench.expect_that(bench.issued_cycle[n] > done,
                      "successor issued before its predecessor completed");
    end_case();
  endtask

  task automatic case_two_completions(bit in_pipeline);
    int px;
    int py;
    int nx;
    int ny;
    start_case($sformatf(
               "two completions in one cycle%s", in_pipeline ? ", successors in H2 and H1" : ""));
    send(LINE_X, px);
    send(LINE_Y, py);
    wait_issued(px);
    wait_issued(py);
    send(LINE_X, nx);
    if (in_pipeline) begin
      bench.force_complete[0] = px;
      bench.force_complete[1] = py;
      send(LINE_Y, ny);
    end else begin
      send(LINE_Y, ny);
      idle(8);
      bench.expect_that(bench.issued_cycle[nx] < 0 && bench.issued_cycle[ny] < 0,
                        "successor issued early");
      bench.force_complete[0] = px;
      bench.force_complete[1] = py;
      tick();
    end
    wait_issued(nx);
    wait_issued(ny);
    end_case();
  endtask

  task automatic case_held_head();
    int p;
    int n1;
    int n2;
    int n3;
    start_case("live order with a held head");
    send(LINE_X, p);
    wait_issued(p);
    send(LINE_X, n1);
    send(LINE_Y, n2);
    send(LINE_Z, n3);
    idle(20);
    bench.expect_that(bench.issued_cycle[n1] < 0, "waiting entry issued");
    bench.expect_that(bench.issued_cycle[n2] >= 0 && bench.issued_cycle[n3] >= 0,
                      "live mode held a ready entry behind a waiting one");
    finish_at(p, 1);
    wait_issued(n1);
    end_case();
  endtask

  // Strict entries wait for the port, then a live entry committed after them is woken.
  // Woken entries go first in live order, but not past earlier strict entries.
  task automatic case_strict_order();
    localparam int unsigned STRICT = 4;
    int p;
    int live;
    int held [STRICT];
    start_case("strict entries in commit order ahead of a later woken entry");
    send(LINE_X, p);
    wait_issued(p);
    bench.ready_percent = 0;
    bench.strict_value  = 1'b1;
    for (int k = 0; k < int'(STRICT); k++) send(LINE_Y + POOL_LINE_W'(k), held[k]);
    bench.strict_value = 1'b0;
    send(LINE_X, live);
    idle(2);
    finish_at(p, 0);
    idle(4);
    bench.ready_percent = 100;
    wait_issued(live);
    for (int k = 0; k < int'(STRICT); k++) begin
      bench.expect_that(
          bench.issued_cycle[held[k]] >= 0 &&
                        bench.issued_cycle[held[k]] < bench.issued_cycle[live],
          "live entry issued ahead of an earlier strict one");
      if (k > 0) begin
        bench.expect_that(bench.issued_cycle[held[k-1]] < bench.issued_cycle[held[k]],
                          "strict entries out of commit order");
      end
    end
    end_case();
  endtask

  // Once the last strict entry has issued, woken entries take the port ahead of new ones
  // again. An older woken entry may pass the strict entries.
  task automatic case_strict_exit();
    int p;
    int q;
    int s1;
    int older;
    int woken;
    int fresh;
    start_case("exit from strict issue");
    send(LINE_X, p);
    send(LINE_Z, q);
    wait_issued(p);
    wait_issued(q);
    send(LINE_Z, older);
    bench.ready_percent = 0;
    bench.strict_value  = 1'b1;
    send(LINE_Y, s1);
    bench.strict_value = 1'b0;
    send(LINE_X, woken);
    finish_at(p, 0);
    send(LINE_Y + POOL_LINE_W'(1), fresh);
    idle(4);
    bench.ready_percent = 100;
    wait_issued(fresh);
    wait_issued(woken);
    bench.expect_that(bench.issued_cycle[s1] < bench.issued_cycle[woken],
                      "woken entry issued ahead of an earlier strict one");
    bench.expect_that(bench.issued_cycle[woken] < bench.issued_cycle[fresh],
                      "strict issue did not end after its last entry");
    bench.expect_that(bench.issued_cycle[older] < 0, "older entry issued before its predecessor");
    finish_at(q, 1);
    wait_issued(older);
    end_case();
  endtask

  task automatic case_wake_first();
    int q;
    int p;
    int n;
    int r;
    start_case("woken entry ahead of a new ready entry");
    send(LINE_X, p);
    wait_issued(p);
    send(LINE_X, n);
    bench.ready_percent = 0;
    send(LINE_Z, q);
    idle(4);
    finish_at(p, 0);
    send(LINE_Y, r);
    idle(6);
    bench.expect_that(bench.issued_cycle[n] < 0 && bench.issued_cycle[r] < 0,
                      "issue while the port was not ready");
    bench.ready_percent = 100;
    wait_issued(n);
    wait_issued(r);
    bench.expect_that(
        bench.issued_cycle[q] < bench.issued_cycle[n] &&
                      bench.issued_cycle[n] < bench.issued_cycle[r],
        "new entry issued ahead of a woken one");
    end_case();
  endtask

  task automatic case_wake_burst();
    localparam int unsigned CHAINS = WAKE_BURST + 2;
    int head[CHAINS];
    int woken[CHAINS];
    int q;
    int r;
    int unsigned ahead;
    start_case("new entry takes the port after a burst of woken entries");
    for (int k = 0; k < int'(CHAINS); k++) begin
      send(LINE_X + POOL_LINE_W'(16 + k), head[k]);
      send(LINE_X + POOL_LINE_W'(16 + k), woken[k]);
    end
    for (int k = 0; k < int'(CHAINS); k++) wait_issued(head[k]);
    bench.ready_percent = 0;
    send(LINE_Y, q);
    idle(3);
    for (int k = 0; k < int'(CHAINS); k++) finish_at(head[k], k % 2);
    send(LINE_Z, r);
    idle(4);
    bench.ready_percent = 100;
    wait_issued(r);
    ahead = 0;
    for (int k = 0; k < int'(CHAINS); k++) begin
      if (bench.issued_cycle[woken[k]] >= 0 && bench.issued_cycle[woken[k]] < bench.issued_cycle[r]) begin
        ahead++;
      end
    end
    bench.expect_that(ahead == WAKE_BURST, $sformatf(
                      "%0d woken entries issued ahead of the new one", ahead));
    end_case();
  endtask

  // The successor read is registered, so a woken entry joins the wake list one cycle after
  // the completion. In that cycle a second completion comes, of line Y, and a grant of X or
  // Y is placed around it. Each line must still issue in grant order.
  task automatic case_delayed_wake(int port, int offset, bit on_y);
    int p;
    int w;
    int q;
    int v;
    int g;
    int done;
    start_case($sformatf(
               "delayed wake, completions on port %0d then %0d, grant of %s at %0d",
               port,
               1 - port,
               on_y ? "Y" : "X",
               offset
               ));
    send(LINE_X, p);
    send(LINE_Y, q);
    wait_issued(p);
    wait_issued(q);
    send(LINE_X, w);
    send(LINE_Y, v);
    idle(4);
    for (int t = -1; t < 3; t++) begin
      if (t == 0) begin
        bench.force_complete[port] = p;
        done = bench.cycle;
      end
      if (t == 1) bench.force_complete[1-port] = q;
      if (t == offset) send(on_y ? LINE_Y : LINE_X, g);
      else tick();
    end
    wait_issued(w);
    wait_issued(v);
    $display("wake to issue: %0d cycles from the completion", bench.issued_cycle[w] - done);
    bench.expect_that(bench.issued_cycle[w] > done,
                      "woken entry issued before its predecessor completed");
    bench.expect_that(bench.issued_cycle[v] > done + 1,
                      "woken entry issued before its predecessor completed");
    idle(10);
    bench.expect_that(bench.issued_cycle[g] < 0, "grant issued ahead of the entry it follows");
    if (on_y) finish_at(v, port);
    else finish_at(w, port);
    wait_issued(g);
    end_case();
  endtask

  // The order list is left empty with its tail on t, and t is granted again, woken and
  // linked to w in the wake list, while v holds the stalled issue register. A later linked
  // grant g must not disturb the link from t to w.
  task automatic case_stale_order_tail();
    localparam logic [POOL_LINE_W-1:0] LINE_V = LINE_X + POOL_LINE_W'(8);
    int p1;
    int p2;
    int p3;
    int t;
    int v;
    int w;
    int g;
    start_case("order tail left on an entry that moved to the wake list");
    send(LINE_Y, p1);
    send(LINE_Z, p2);
    send(LINE_V, p3);
    send(LINE_X, t);
    wait_issued(p1);
    wait_issued(p2);
    wait_issued(p3);
    wait_issued(t);
    finish_at(t, 0);
    idle(5);
    send_entry(LINE_Y, t);
    send(LINE_Z, w);
    send(LINE_V, v);
    bench.ready_percent = 0;
    idle(2);
    finish_at(p3, 0);
    idle(3);
    bench.expect_that(issue.valid && issue.entry == TRACKER_ID_W'(v), "issue register not held");
    finish_at(p1, 0);
    finish_at(p2, 1);
    send(LINE_Y, g);
    idle(4);
    bench.ready_percent = 100;
    wait_issued(t);
    wait_issued(w);
    bench.expect_that(bench.issued_cycle[g] < 0,
                      "entry issued while its predecessor was in flight");
    end_case();
  endtask

  // counterexamples of the hazard pipeline model

  // HZ-1: without the H2 priority, c in H1 still sees a as youngest while b in H2 links it,
  // and b is never woken
  task automatic case_model_back_to_back();
    int a;
    int b;
    int c;
    start_case("HZ-1: three grants of an idle line back to back");
    bench.ready_percent = 0;
    bench.hold_new      = 1'b0;
    bench.delay_min     = 2;
    bench.delay_max     = 2;
    send(LINE_X, a);
    send(LINE_X, b);
    send(LINE_X, c);
    tick();
    bench.ready_percent = 100;
    wait_issued(a);
    wait_issued(b);
    wait_issued(c);
    bench.expect_that(
        bench.issued_cycle[a] < bench.issued_cycle[b] &&
                      bench.issued_cycle[b] < bench.issued_cycle[c],
        "line issued out of grant order");
    end_case();
  endtask

  // HZ-2 and HZ-3: a completes in the cycle after its issue, and b is granted in the issue
  // cycle (b in H2 when the completion comes), in the completion cycle (b in H1) or one cycle
  // after it. Without the re-qualification and the mask b would wait forever. Granted after
  // the completion, b must not wait at all, so it takes as long as a grant of a free line.
  task automatic case_model_completion(int port, int offset);
    int a;
    int b;
    int d;
    int n;
    int free_latency;
    int granted;
    int handshake;
    int issued;
    start_case($sformatf(
               "%s: predecessor completes on port %0d, grant at %0d",
               (offset < 0) ? "HZ-2" : (offset == 0) ? "HZ-3" : "HZ after",
               port,
               offset
               ));
    granted = bench.cycle;
    send(LINE_Y, d);
    wait_issued(d);
    free_latency = bench.issued_cycle[d] - granted;

    bench.ready_percent = 0;
    send(LINE_X, a);
    n = 0;
    while (!issue.valid && n < int'(WAIT_LIMIT)) begin
      tick();
      n++;
    end
    bench.expect_that(issue.valid && issue.entry == TRACKER_ID_W'(a), "first entry not presented");
    bench.ready_percent = 100;
    handshake = bench.cycle;
    for (int t = -1; t < 3; t++) begin
      if (t == 0) bench.force_complete[port] = a;
      if (t == offset) begin
        granted = bench.cycle;
        send(LINE_X, b);
      end else begin
        tick();
      end

      // b may take the entry of a once a has completed
      if (t == -1) issued = bench.issued_cycle[a];
    end
    bench.expect_that(issued == handshake, "first entry not issued where the case needs it");
    wait_issued(b);
    if (offset > 0) begin
      bench.expect_that(bench.issued_cycle[b] - granted == free_latency,
                        "grant after the completion waited");
    end
    end_case();
  endtask

  // Grants follow the ready two cycles late, as they do through the arbiter's registered
  // eligibility, so the backlog may exceed the limit by the grants of those two cycles.
  task automatic case_backlog();
    int unsigned most;
    start_case("arbiter ready bounds the issue backlog");
    bench.hold_new       = 1'b0;
    bench.random_grants  = 1'b1;
    bench.honor_ready    = 1'b1;
    bench.grant_percent  = 100;
    bench.unique_percent = 100;
    bench.ready_percent  = 0;
    most                 = 0;
    for (int n = 0; n < 60; n++) begin
      tick();
      if (bench.model.unissued() > most) most = bench.model.unissued();
    end
    bench.expect_that(most <= BACKLOG_LIMIT + 2, $sformatf(
                      "backlog of %0d with the port stalled", most));
    bench.expect_that(most >= BACKLOG_LIMIT - 1, $sformatf(
                      "arbiter held back at a backlog of %0d", most));
    bench.expect_that(!arbiter_ready, "arbiter ready with the backlog full");
    end_case();
  endtask

  // A coherent commit is listed one cycle later than another, for its snoop plan, and keeps
  // its place in commit order ahead of a commit granted in the next cycle.
  task automatic case_coherent_plan();
    int plain;
    int a;
    int b;
    int plain_grant;
    int a_grant;
    start_case("coherent commit listed after its plan cycle, in commit order");
    plain_grant = bench.cycle;
    send(LINE_X, plain);
    wait_issued(plain);
    bench.want_coherent = 1'b1;
    a_grant = bench.cycle;
    send(LINE_Y, a);
    send(LINE_Z, b);
    wait_issued(a);
    wait_issued(b);
    bench.expect_that(bench.issued_cycle[a] - a_grant == bench.issued_cycle[plain] - plain_grant + 1,
                      $sformatf("coherent commit issued %0d cycles after its grant, a plain one %0d",
                                bench.issued_cycle[a] - a_grant,
                                bench.issued_cycle[plain] - plain_grant));
    bench.expect_that(bench.issued_cycle[b] == bench.issued_cycle[a] + 1,
                      "commit of the next cycle not issued right behind the coherent one");
    end_case();
  endtask

  task automatic case_random();
    start_case("random traffic on few lines");
    for (int phase = 0; phase < RANDOM_PHASES; phase++) begin
      bench.random_grants  = 1'b1;
      bench.hold_new       = 1'b0;
      bench.honor_ready    = $urandom_range(3) != 0;
      bench.strict_toggle  = $urandom_range(2) == 0;
      bench.grant_percent  = $urandom_range(100, 40);
      bench.ready_percent  = $urandom_range(100, 30);
      bench.unique_percent = ($urandom_range(1) == 0) ? 0 : 10;
      bench.line_count     = $urandom_range(LINE_SET, 2);
      bench.delay_min      = $urandom_range(4, 1);
      bench.delay_max      = bench.delay_min + $urandom_range(40);
      bench.coherent_percent = ($urandom_range(1) == 0) ? 0 : $urandom_range(100);
      idle(PHASE_CYCLES);
      if (phase == RANDOM_PHASES / 2) begin
        // reset under traffic, then a grant in the first cycle after it
        reset_unit(3);
        bench.want_grant = 1'b1;
        bench.want_line  = LINES[0];
      end
    end
    $display("random run: %0d issues and %0d completions since the reset", bench.model.issues,
             bench.model.completions);
    end_case();
  endtask

  initial begin
    bench       = new(TRACKERS, ISSUE_BOUND);
    errors      = 0;
    passed      = 0;
    failed      = 0;
    grant       = '0;
    complete    = '0;
    issue_ready = 1'b0;

    // the reset is asserted between edges, so the unit starts from whatever state it holds
    rst_n       = 1'b1;
    #1;
    start_case("reset from an arbitrary state");
    end_case();

    for (int offset = -1; offset < 5; offset++) case_back_to_back(offset);
    for (int port = 0; port < 2; port++) begin
      for (int offset = -1; offset < 3; offset++) case_completion_offset(port, offset);
    end
    case_two_completions(1'b0);
    case_two_completions(1'b1);
    case_held_head();
    case_strict_order();
    case_strict_exit();
    case_model_back_to_back();
    for (int port = 0; port < 2; port++) begin
      for (int offset = -1; offset < 2; offset++) case_model_completion(port, offset);
    end
    for (int port = 0; port < 2; port++) begin
      for (int offset = -1; offset < 3; offset++) begin
        case_delayed_wake(port, offset, 1'b0);
        case_delayed_wake(port, offset, 1'b1);
      end
    end
    case_stale_order_tail();
    case_wake_first();
    case_wake_burst();
    case_backlog();
    case_coherent_plan();
    case_random();
    report();
  end

endmodule
