module edg_filter_walk
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS   = 8,
    parameter  int unsigned FILTER_SETS = 1024,
    localparam int unsigned SET_W       = (FILTER_SETS > 1) ? $clog2(FILTER_SETS) : 1
) (
    input logic        clk,
    input logic        rst_n,
    input walk_start_t walk_filter_start_i,
    input logic        replay_filter_active_i,

    // filter state
    input logic clearing_i,
    input logic empty_q_i,
    input logic room_i,
    input logic busy_any_i,
    input logic busy_extent_i,

    // steps in the pipeline
    input logic step_last_set_f2_i,
    input logic step_advance_f2_i,
    input logic step_ends_f2_i,
    input logic step_ends_f3_i,

    output logic                             walk_step_o,
    output walk_reason_e                     walk_reason_o,
    output logic         [    HOST_ID_W-1:0] walk_host_o,
    output logic         [POOL_EXTENT_W-1:0] walk_extent_o,
    output logic         [        SET_W-1:0] walk_set_o,
    output logic                             walk_last_set_o,
    output walk_slot_t                       filter_arbiter_walk_o,
    output walk_done_t                       filter_walk_done_o,
    output walk_status_t                     filter_walk_status_o
);

  // release, one fatal walk per host, capture and replay
  localparam int unsigned SOURCES = NUM_HOSTS + 3;
  localparam int unsigned DEPTH = SOURCES;
  localparam int unsigned QUEUE_COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    walk_reason_e             reason;
    logic [HOST_ID_W-1:0]     host;
    logic [POOL_EXTENT_W-1:0] extent;
  } walk_t;

  typedef enum logic [1:0] {
    PHASE_IDLE   = 2'd0,
    PHASE_CHECK  = 2'd1,
    PHASE_STEP   = 2'd2,
    PHASE_PASSED = 2'd3
  } phase_e;

  walk_t                           queue_q           [  DEPTH];
  walk_t                           queue_d           [  DEPTH];
  logic        [QUEUE_COUNT_W-1:0] count_q;
  logic        [QUEUE_COUNT_W-1:0] count_d;
  logic        [      SOURCES-1:0] arrive_valid;
  walk_t                           arrive            [SOURCES];
  logic                            release_pending_q;
  logic        [POOL_EXTENT_W-1:0] release_extent_q;
  phase_e                          phase_q;
  phase_e                          phase_d;
  logic                            step_q;
  logic                            ended_q;
  logic        [        SET_W-1:0] set_q;
  logic                            last_set_q;
  logic                            head_valid;
  logic                            retire;
  logic                            done_now;
  logic                            passed_clear;
  walk_done_t                      done_q;
  walk_start_t                     start_q;
  logic                            replay_active_q;

  // starts and the replay state are registered, because they come from other units
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q         <= '0;
      replay_active_q <= 1'b0;
    end else begin
      start_q         <= walk_filter_start_i;
      replay_active_q <= replay_filter_active_i;
    end
  end

  // walks that become ready in this cycle, in the order they are queued
  always_comb begin
    for (int unsigned k = 0; k < SOURCES; k++) arrive[k] = '0;
    arrive_valid = '0;
    arrive_valid[0] = (release_pending_q || start_q.coherent_release) && !replay_active_q;
    arrive[0].reason = WALK_RELEASE;
    arrive[0].extent = release_pending_q ? release_extent_q : start_q.extent;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      arrive_valid[1+h]  = start_q.fatal[h];
      arrive[1+h].reason = WALK_FATAL;
      arrive[1+h].host   = HOST_ID_W'(h);
    end
    arrive_valid[NUM_HOSTS+1]  = start_q.capture;
    arrive[NUM_HOSTS+1].reason = WALK_CAPTURE;
    arrive_valid[NUM_HOSTS+2]  = start_q.replay;
    arrive[NUM_HOSTS+2].reason = WALK_REPLAY;
  end

  assign head_valid = (count_q != '0) || (arrive_valid != '0);

  // The filter's emptiness as of the lookup in F1 of the head's first cycle is registered and
  // judged in the next, because it takes the line count change of the op in F2. A fatal walk is
  // done once it has passed every set, the others once their victims are gone.
  always_comb begin
    passed_clear = (queue_q[0].reason == WALK_RELEASE) ? !busy_extent_i : !busy_any_i;
    phase_d      = phase_q;
    done_now     = 1'b0;
    unique case (phase_q)
      PHASE_IDLE: begin
        if (head_valid && !clearing_i) phase_d = PHASE_CHECK;
      end
      PHASE_CHECK: begin
        if (!empty_q_i) begin
          phase_d = PHASE_STEP;
        end else if (queue_q[0].reason == WALK_FATAL) begin
          done_now = 1'b1;
          phase_d  = PHASE_IDLE;
        end else begin
          phase_d = PHASE_PASSED;
        end
      end
      PHASE_STEP: begin
        if (step_ends_f3_i) begin
          if (queue_q[0].reason == WALK_FATAL) begin
            done_now = 1'b1;
            phase_d  = PHASE_IDLE;
          end else begin
            phase_d = PHASE_PASSED;
          end
        end
      end
      PHASE_PASSED: begin
        if (passed_clear) begin
          done_now = 1'b1;
          phase_d  = PHASE_IDLE;
        end
      end
      default: phase_d = PHASE_IDLE;
    endcase
    retire = done_now;
  end

  // The queue with the arrivals behind it is formed with and without the retired head, and the
  // retire picks one, because it comes late in the cycle.
  always_comb begin
    int unsigned kept;
    int unsigned shifted;
    walk_t       kept_queue   [DEPTH];
    walk_t       shifted_queue[DEPTH];
    kept    = 32'(count_q);
    shifted = (count_q != '0) ? 32'(count_q) - 1 : 0;
    for (int unsigned p = 0; p < DEPTH; p++) begin
      kept_queue[p]    = queue_q[p];
      shifted_queue[p] = queue_q[(p+1)%DEPTH];
    end
    for (int unsigned k = 0; k < SOURCES; k++) begin
      if (arrive_valid[k]) begin
        if (kept < DEPTH) kept_queue[kept] = arrive[k];
        if (shifted < DEPTH) shifted_queue[shifted] = arrive[k];
        kept    = kept + 1;
        shifted = shifted + 1;
      end
    end
    for (int unsigned p = 0; p < DEPTH; p++) queue_d[p] = retire ? shifted_queue[p] : kept_queue[p];
    count_d = QUEUE_COUNT_W'(retire ? shifted : kept);
  end

  // A step is asked for every other cycle. On the last set the walk waits for F2 to tell
  // whether the set holds a further line, because its end must be known before the request.
  assign walk_step_o = (phase_q == PHASE_STEP) && !step_q && !ended_q && !step_last_set_f2_i &&
      room_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q           <= '0;
      release_pending_q <= 1'b0;
      release_extent_q  <= '0;
      phase_q           <= PHASE_IDLE;
      step_q            <= 1'b0;
      ended_q           <= 1'b0;
      set_q             <= '0;
      last_set_q        <= 1'(FILTER_SETS == 1);
      done_q            <= '0;
      for (int unsigned p = 0; p < DEPTH; p++) queue_q[p] <= '0;
    end else begin
      count_q           <= count_d;
      release_pending_q <= (release_pending_q || start_q.coherent_release) && replay_active_q;
      if (start_q.coherent_release) release_extent_q <= start_q.extent;
      for (int unsigned p = 0; p < DEPTH; p++) queue_q[p] <= queue_d[p];
      phase_q <= phase_d;
      step_q  <= walk_step_o;
      // the last-set flag is kept beside the set, to keep its compare off the step request
      if (phase_q == PHASE_IDLE) begin
        ended_q    <= 1'b0;
        set_q      <= '0;
        last_set_q <= 1'(FILTER_SETS == 1);
      end else begin
        if (step_ends_f2_i) ended_q <= 1'b1;
        if (step_advance_f2_i) begin
          set_q      <= set_q + 1'b1;
          last_set_q <= (set_q + 1'b1) == SET_W'(FILTER_SETS - 1);
        end
      end
      done_q.valid  <= done_now;
      done_q.reason <= done_now ? queue_q[0].reason : WALK_NONE;
      done_q.host   <= done_now ? queue_q[0].host : '0;
    end
  end

  assign walk_reason_o                 = queue_q[0].reason;
  assign walk_host_o                   = queue_q[0].host;
  assign walk_extent_o                 = queue_q[0].extent;
  assign walk_set_o                    = set_q;
  assign walk_last_set_o               = last_set_q;

  assign filter_arbiter_walk_o.walking = phase_q == PHASE_STEP;
  assign filter_arbiter_walk_o.step    = walk_step_o;
  assign filter_walk_done_o            = done_q;

  always_comb begin
    filter_walk_status_o = '0;
    if (count_q != '0) begin
      filter_walk_status_o.busy   = 1'b1;
      filter_walk_status_o.reason = queue_q[0].reason;
      filter_walk_status_o.host   = queue_q[0].host;
    end else if (release_pending_q) begin
      filter_walk_status_o.busy   = 1'b1;
      filter_walk_status_o.reason = WALK_RELEASE;
    end
  end

endmodule
