module edg_arbiter_capture
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned TRACKERS  = 192,
    parameter bit          COHERENT  = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // heads, the oldest victim and the pick of this cycle
    input logic [  NUM_HOSTS-1:0]                  head_valid_i,
    input logic [  NUM_HOSTS-1:0][POOL_LINE_W-1:0] head_line_i,
    input logic [  NUM_HOSTS-1:0][     TIME_W-1:0] head_arrival_i,
    input logic [  NUM_HOSTS-1:0]                  host_pick_i,
    input logic [POOL_LINE_W-1:0]                  victim_line_i,
    input logic                                    evict_pick_i,

    // registered grant and completions at memory
    input logic                           commit_valid_i,
    input logic                           commit_strict_i,
    input logic      [  TRACKER_ID_W-1:0] commit_entry_i,
    input logic      [   POOL_LINE_W-1:0] commit_line_i,
    input complete_t [COMPLETE_PORTS-1:0] complete_i,

    // capture control and replay
    input logic                    capturing_i,
    input logic                    start_i,
    input logic                    stop_i,
    input logic                    hold_young_i,
    input logic       [TIME_W-1:0] cut_i,
    // ages are taken over the low bits, because an age that aliases only delays a head
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [TIME_W-1:0] time_i,
    input walk_done_t              walk_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    replay_active_i,

    // toward the eligibility register and the filter
    output logic [NUM_HOSTS-1:0] host_ok_o,
    output logic                 evict_ok_o,
    output logic                 strict_o,
    output logic                 logged_o,
    output logic                 walk_start_o
);

  // the age is taken a cycle before the pick
  localparam int unsigned AGE_W = 16;
  localparam logic [AGE_W-1:0] AGE_OLD = AGE_W'(CUT_HOLD - 1);

  // A request shows at its queue head, or behind a head that arrived earlier, by the fifth
  // cycle after its arrival stamp, skid cycle included. The start never comes before the cycle
  // of the cut, so from the fourth cycle after the start on the heads show every pre-cut
  // request that remains.
  localparam int unsigned DRAIN_SETTLE = 4;

  // the grant registered in the cycle after the start is counted from the cycle after that
  localparam int unsigned FLUSH_SETTLE = 2;
  localparam int unsigned SINCE_W = $clog2(DRAIN_SETTLE + 1);

  // The last pre-cut pick comes before the cycle in which no pre-cut head is left, so its F3
  // has passed three cycles later, when the walk is started.
  localparam int unsigned PASS_CYCLES = 3;
  localparam int unsigned PASS_W = 2;
  localparam int unsigned PENDING_W = 3;

  typedef enum logic [2:0] {
    DRAIN_DONE   = 3'd0,
    DRAIN_FLUSH  = 3'd1,
    DRAIN_PRECUT = 3'd2,
    DRAIN_PASS   = 3'd3,
    DRAIN_WALK   = 3'd4
  } drain_e;

  localparam int unsigned LOOKUPS = NUM_HOSTS + 1;
  localparam int unsigned VICTIM_LOOKUP = NUM_HOSTS;

  logic rule;

  assign rule = capturing_i || replay_active_i;

  // lines in flight under the rule
  logic [  LOOKUPS-1:0]                  lookup_busy;
  logic [  LOOKUPS-1:0][POOL_LINE_W-1:0] lookup_line;
  logic [NUM_HOSTS-1:0]                  head_busy;
  logic                                  victim_busy;
  logic                                  host_clear;

  assign lookup_line[NUM_HOSTS-1:0] = head_line_i;
  assign lookup_line[VICTIM_LOOKUP] = victim_line_i;

  edg_arbiter_inflight #(
      .LOOKUPS (LOOKUPS),
      .TRACKERS(TRACKERS)
  ) u_inflight (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_line_i    (lookup_line),
      .commit_valid_i (commit_valid_i),
      .commit_strict_i(commit_strict_i),
      .commit_entry_i (commit_entry_i),
      .commit_line_i  (commit_line_i),
      .complete_i     (complete_i),
      .head_busy_o    (lookup_busy),
      .host_clear_o   (host_clear)
  );

  assign head_busy   = lookup_busy[NUM_HOSTS-1:0];
  assign victim_busy = lookup_busy[VICTIM_LOOKUP];

  // picks the filter has not seen
  // The head compares run beside the pick, and only the select by the winner follows it.
  logic [NUM_HOSTS-1:0][NUM_HOSTS-1:0] head_match;
  logic [NUM_HOSTS-1:0]                victim_match;
  logic [NUM_HOSTS-1:0]                winner_match;
  logic [NUM_HOSTS-1:0]                commit_match;
  logic                                victim_winner_match;
  logic                                victim_commit_match;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      for (int unsigned g = 0; g < NUM_HOSTS; g++) begin
        head_match[h][g] = (g != h) && (head_line_i[h] == head_line_i[g]);
      end
      victim_match[h] = (head_line_i[h] == victim_line_i);
      winner_match[h] = |(head_match[h] & host_pick_i) || (evict_pick_i && victim_match[h]);
      commit_match[h] = commit_valid_i && (head_line_i[h] == commit_line_i);
    end
    victim_winner_match = |(victim_match & host_pick_i);
    victim_commit_match = commit_valid_i && (victim_line_i == commit_line_i);
  end

  // young heads
  logic [NUM_HOSTS-1:0] head_old;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      logic [AGE_W-1:0] age;
      age = time_i[AGE_W-1:0] - head_arrival_i[h][AGE_W-1:0];
      head_old[h] = (age >= AGE_OLD);
    end
  end

  // arrival against the cut, a stage of its own
  // The flag is only used while the head it was taken from is still the head.
  logic [NUM_HOSTS-1:0] precut_q;
  logic [NUM_HOSTS-1:0] head_kept_q;
  logic [NUM_HOSTS-1:0] head_precut;
  logic [NUM_HOSTS-1:0] head_postcut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      precut_q    <= '0;
      head_kept_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        logic [TIME_W-1:0] before_cut;
        before_cut = head_arrival_i[h] - cut_i;
        precut_q[h] <= before_cut[TIME_W-1];
      end
      head_kept_q <= head_valid_i & ~host_pick_i;
    end
  end

  assign head_precut  = head_kept_q & precut_q;
  assign head_postcut = head_kept_q & ~precut_q;

  // start drain
  drain_e                 drain_q;
  drain_e                 drain_d;
  logic   [  SINCE_W-1:0] since_start_q;
  logic   [   PASS_W-1:0] pass_q;
  logic   [PENDING_W-1:0] walks_pending_q;
  logic   [PENDING_W-1:0] walks_pending_d;
  logic                   walk_done;
  logic                   flush_over;
  logic                   precut_over;
  logic                   pass_over;

  assign flush_over = (since_start_q >= SINCE_W'(FLUSH_SETTLE)) && host_clear;
  assign precut_over = (since_start_q >= SINCE_W'(DRAIN_SETTLE)) &&
      ((head_valid_i & ~head_postcut) == '0);
  assign pass_over = (pass_q == PASS_W'(PASS_CYCLES - 1));

  assign walk_start_o = COHERENT && (drain_q == DRAIN_PASS) && pass_over && !stop_i && !start_i;

  // capture walks started and not yet reported, so that the walk of a capture stopped early
  // cannot end the drain of the next one
  assign walk_done = COHERENT && walk_done_i.valid && (walk_done_i.reason == WALK_CAPTURE) &&
      (walks_pending_q != '0);
  assign walks_pending_d = walks_pending_q + PENDING_W'(walk_start_o) - PENDING_W'(walk_done);

  always_comb begin
    drain_d = drain_q;
    if (stop_i) begin
      drain_d = DRAIN_DONE;
    end else if (start_i) begin
      drain_d = DRAIN_FLUSH;
    end else if ((drain_q == DRAIN_FLUSH) && flush_over) begin
      drain_d = DRAIN_PRECUT;
    end else if ((drain_q == DRAIN_PRECUT) && precut_over) begin
      drain_d = COHERENT ? DRAIN_PASS : DRAIN_DONE;
    end else if ((drain_q == DRAIN_PASS) && pass_over) begin
      drain_d = DRAIN_WALK;
    end else if ((drain_q == DRAIN_WALK) && (walks_pending_d == '0)) begin
      drain_d = DRAIN_DONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q         <= DRAIN_DONE;
      since_start_q   <= '0;
      pass_q          <= '0;
      walks_pending_q <= '0;
    end else begin
      drain_q         <= drain_d;
      walks_pending_q <= walks_pending_d;
      if (start_i) begin
        since_start_q <= SINCE_W'(1'b1);
      end else if (since_start_q != SINCE_W'(DRAIN_SETTLE)) begin
        since_start_q <= since_start_q + 1'b1;
      end
      if (drain_q != DRAIN_PASS) begin
        pass_q <= '0;
      end else if (!pass_over) begin
        pass_q <= pass_q + 1'b1;
      end
    end
  end

  // eligibility terms
  // The line and the arrival of the entry behind a picked head are not known in time, so a
  // picked host waits a cycle while either is checked.
  logic next_hidden;
  logic flush_block;
  logic precut_only;

  assign next_hidden = rule || hold_young_i;
  assign flush_block = start_i || (capturing_i && (drain_q == DRAIN_FLUSH));
  assign precut_only = capturing_i &&
      ((drain_q == DRAIN_PRECUT) || (drain_q == DRAIN_PASS) || (drain_q == DRAIN_WALK));

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      host_ok_o[h] = !(next_hidden && host_pick_i[h]) &&
          (!rule || (!head_busy[h] && !commit_match[h] && !winner_match[h])) &&
          (!hold_young_i || head_old[h]) && !flush_block && (!precut_only || head_precut[h]);
    end
  end

  // evictions never follow one another, so only the line and the flush hold them here
  assign evict_ok_o = (!rule || (!victim_busy && !victim_commit_match && !victim_winner_match)) &&
      !flush_block;

  assign strict_o = rule;
  // an eviction picked in the cycle after the walk's done is logged already
  assign logged_o = capturing_i && !start_i && !stop_i && (drain_d == DRAIN_DONE);

endmodule
