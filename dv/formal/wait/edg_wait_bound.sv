module edg_wait_bound
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 2,
    localparam int unsigned REQUESTERS = NUM_HOSTS + 1,
    localparam int unsigned FIRST_REQUESTERS = NUM_HOSTS + 2,
    localparam int unsigned DEFICIT_W = WEIGHT_W + 1,
    localparam int unsigned OWED_RUN = 8,
    localparam int unsigned OWED_RUN_W = $clog2(OWED_RUN + 1)
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [FIRST_REQUESTERS-1:0]                pick_candidate,
    input logic [FIRST_REQUESTERS-1:0]                first_class_q,
    input logic [FIRST_REQUESTERS-1:0]                pick,
    input logic                                       pick_valid,
    input logic                                       round_pick,
    input logic                                       owed_pick,
    input logic [      OWED_RUN_W-1:0]                owed_run,
    input logic                                       owed_paused,
    input logic [      REQUESTERS-1:0][ WEIGHT_W-1:0] weight,
    input logic [      REQUESTERS-1:0][DEFICIT_W-1:0] deficit,
    input logic [      REQUESTERS-1:0]                turn_pointer,
    input logic                                       turn_active,
    input logic [FIRST_REQUESTERS-1:0]                first_pointer
);

  localparam int unsigned COUNT_W = WEIGHT_W + 4;
  localparam int unsigned WAIT_W = COUNT_W + 4;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [WAIT_W-1:0] wait_t;

  function automatic int unsigned index_of(input logic [FIRST_REQUESTERS-1:0] onehot);
    int unsigned index;
    index = 0;
    for (int unsigned r = 0; r < FIRST_REQUESTERS; r++) begin
      if (onehot[r]) index = r;
    end
    return index;
  endfunction

  // q lies in the cyclic range from start up to, not including, stop
  function automatic logic in_range(input int unsigned start, input int unsigned stop,
                                    input int unsigned q);
    if (start <= stop) return (q >= start) && (q < stop);
    return (q >= start) || (q < stop);
  endfunction

  function automatic count_t quanta(input logic [WEIGHT_W-1:0] w);
    return (w == '0) ? '0 : {count_t'(w), 1'b0} - 1'b1;
  endfunction

  // pointers
  int unsigned turn_index;
  int unsigned first_index;

  assign turn_index  = index_of(FIRST_REQUESTERS'(turn_pointer));
  assign first_index = index_of(first_pointer);

  // grants a requester can still take before the pointer passes it
  count_t [REQUESTERS-1:0] remaining;

  always_comb begin
    for (int unsigned q = 0; q < REQUESTERS; q++) begin
      count_t topped;
      topped = count_t'(deficit[q]) + count_t'(weight[q]);
      if (weight[q] == '0) begin
        remaining[q] = '0;
      end else if ((q == turn_index) && turn_active && (deficit[q] != '0)) begin
        remaining[q] = count_t'(deficit[q]);
      end else begin
        remaining[q] = (topped < quanta(weight[q])) ? topped : quanta(weight[q]);
      end
    end
  end

  // The grants ahead of r are those the requesters from the turn pointer up to r can still take
  // before the pointer reaches r. Each deficit-round grant to another lowers their sum by at least
  // one, which is the induction step of the bound. Owed grants leave the rounds alone, and the
  // pause allows at most OWED_RUN of them after each deficit-round grant and before the first.
  count_t [      REQUESTERS-1:0] second_bound;
  wait_t  [      REQUESTERS-1:0] whole_bound;
  count_t [      REQUESTERS-1:0] ahead;
  logic   [      REQUESTERS-1:0] second_waiting;
  logic   [FIRST_REQUESTERS-1:0] first_waiting;

  always_comb begin
    for (int unsigned r = 0; r < FIRST_REQUESTERS; r++) begin
      first_waiting[r] = pick_candidate[r] && first_class_q[r];
    end
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      second_bound[r] = '0;
      ahead[r] = '0;
      for (int unsigned q = 0; q < REQUESTERS; q++) begin
        if (q != r) begin
          second_bound[r] = second_bound[r] + quanta(weight[q]);
          if (in_range(turn_index, r, q)) ahead[r] = ahead[r] + remaining[q];
        end
      end
      second_waiting[r] = pick_candidate[r] && !first_class_q[r] && (weight[r] != '0);
      whole_bound[r] = wait_t'(second_bound[r]) +
          wait_t'(OWED_RUN) * (wait_t'(second_bound[r]) + 1'b1);
    end
  end

  // grants to others while a requester stays a candidate of its class
  count_t [      REQUESTERS-1:0] second_wait_q;
  wait_t  [      REQUESTERS-1:0] owed_wait_q;
  wait_t  [      REQUESTERS-1:0] whole_wait_q;
  count_t [FIRST_REQUESTERS-1:0] first_wait_q;

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      if (!rst_n || !second_waiting[r] || pick[r]) begin
        second_wait_q[r] <= '0;
        owed_wait_q[r]   <= '0;
        whole_wait_q[r]  <= '0;
      end else begin
        if (round_pick) second_wait_q[r] <= second_wait_q[r] + 1'b1;
        if (owed_pick) owed_wait_q[r] <= owed_wait_q[r] + 1'b1;
        if (round_pick || owed_pick) whole_wait_q[r] <= whole_wait_q[r] + 1'b1;
      end
    end
    for (int unsigned r = 0; r < FIRST_REQUESTERS; r++) begin
      if (!rst_n || !first_waiting[r] || pick[r]) begin
        first_wait_q[r] <= '0;
      end else if (pick_valid) begin
        first_wait_q[r] <= first_wait_q[r] + 1'b1;
      end
    end
  end

  // lemmas on the pointers, for induction
  always_comb begin
    if (rst_n) begin
      a_turn_onehot : assert ($countones(turn_pointer) == 1);
      a_first_onehot : assert ($countones(first_pointer) == 1);
      a_turn_deficit : assert (!turn_active || (deficit[turn_index] != '0));

      // the owed pause
      a_owed_run : assert (owed_run <= OWED_RUN_W'(OWED_RUN));
      a_owed_paused : assert (owed_paused == (owed_run == OWED_RUN_W'(OWED_RUN)));
    end
  end

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_requester
    always_comb begin
      if (rst_n) begin
        // weighted deficit round robin
        a_second_wait : assert (second_wait_q[r] <= second_bound[r]);

        // every second-class grant to others, owed grants included
        a_whole_wait : assert (whole_wait_q[r] <= whole_bound[r]);

        // lemmas for induction
        a_deficit_capped :
        assert ((count_t'(deficit[r]) + 1'b1 <= quanta(weight[r])) || (deficit[r] == '0));
        a_second_ahead : assert (second_wait_q[r] + ahead[r] <= second_bound[r]);
        a_whole_sum : assert (whole_wait_q[r] == wait_t'(second_wait_q[r]) + owed_wait_q[r]);
        a_owed_share :
        assert (owed_wait_q[r] <=
                wait_t'(OWED_RUN) * wait_t'(second_wait_q[r]) + wait_t'(owed_run));

        // the waits and their bounds are reached
        c_second_bound :
        cover (second_waiting[r] && pick[r] && (second_wait_q[r] != '0) &&
                                (second_wait_q[r] == second_bound[r]));
        c_second_long :
        cover (second_waiting[r] && pick[r] && (second_wait_q[r] >= count_t'(4)) &&
                               (second_wait_q[r] == second_bound[r]));
        c_whole_bound :
        cover (second_waiting[r] && pick[r] && (second_bound[r] != '0) &&
                               (whole_wait_q[r] == whole_bound[r]));
      end
    end
  end

  // the eviction requester takes part in the first-class round only
  for (genvar r = 0; r < FIRST_REQUESTERS; r++) begin : g_first
    localparam int unsigned INDEX = r;

    logic [COUNT_W-1:0] first_distance;

    assign first_distance = count_t'((INDEX + FIRST_REQUESTERS - first_index) % FIRST_REQUESTERS);

    always_comb begin
      if (rst_n) begin
        // round robin among first-class candidates
        a_first_wait : assert (first_wait_q[r] <= count_t'(FIRST_REQUESTERS - 1));

        // lemma for induction
        a_first_ahead : assert (first_wait_q[r] + first_distance <= count_t'(FIRST_REQUESTERS - 1));

        c_first_bound :
        cover (first_waiting[r] && pick[r] && (first_wait_q[r] == count_t'(FIRST_REQUESTERS - 1)));
      end
    end
  end

endmodule

bind edg_arbiter edg_wait_bound #(
    .NUM_HOSTS(NUM_HOSTS)
) u_wait_bound (
    .clk           (clk),
    .rst_n         (rst_n),
    .pick_candidate(pick_candidate),
    .first_class_q (first_class_q),
    .pick          (pick),
    .pick_valid    (pick_valid),
    .round_pick    (second_pick && !owed_valid),
    .owed_pick     (second_pick && owed_valid),
    .owed_run      (owed_run_q),
    .owed_paused   (owed_paused_q),
    .weight        (requester_weight),
    .deficit       (u_dwrr.deficit_q),
    .turn_pointer  (u_dwrr.turn_pointer_q),
    .turn_active   (u_dwrr.turn_active_q),
    .first_pointer (u_first_rr.priority_q)
);
