module edg_qos_account
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned NUM_CHANNELS = 4
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic   [   NUM_HOSTS-1:0][WEIGHT_W-1:0] weight_i,
    input  grant_t [NUM_CHANNELS-1:0]               grant_i,
    output logic   [   NUM_HOSTS-1:0]               satisfied_o,
    output logic   [   NUM_HOSTS-1:0]               owed_o
);

  // A level rises by its host's weight for every second-class host grant of the pool and falls
  // by the weight sum for each of the host's own, so it stays above zero while the host gets less
  // than its weighted fraction. The change of each level is summed in the cycle after the pick and
  // entered in the next, so the flags are seen three cycles after the pick. The limit of five
  // weight sums per channel covers the up to NUM_CHANNELS grants per cycle that a host takes
  // meanwhile, and a smaller limit would forgive it some of them.
  localparam int unsigned HOST_GRANTS_W = $clog2(NUM_CHANNELS + 1);
  localparam int unsigned WEIGHT_SUM_W = WEIGHT_W + $clog2(NUM_HOSTS + 1);
  localparam int unsigned TERM_W = WEIGHT_SUM_W + 1;
  localparam int unsigned DELTA_W = WEIGHT_SUM_W + HOST_GRANTS_W + 1;
  localparam int unsigned LIMIT_SCALE = 5 * NUM_CHANNELS;
  localparam int unsigned LIMIT_W = WEIGHT_SUM_W + $clog2(LIMIT_SCALE + 1);
  localparam int unsigned ACCOUNT_W = LIMIT_W + 1;
  localparam int unsigned STEP_W = ACCOUNT_W + 1;

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [ACCOUNT_W-1:0] level_t;
  typedef logic signed [STEP_W-1:0] step_t;

  // weight sums
  logic   [   NUM_HOSTS-1:0] satisfied_q;
  logic   [WEIGHT_SUM_W-1:0] weight_total;
  logic   [WEIGHT_SUM_W-1:0] weight_open;
  logic   [WEIGHT_SUM_W-1:0] weight_total_q;
  logic   [WEIGHT_SUM_W-1:0] weight_open_q;
  level_t                    limit_q;

  always_comb begin
    weight_total = '0;
    weight_open  = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      weight_total = weight_total + WEIGHT_SUM_W'(weight_i[h]);
      if (!satisfied_q[h]) begin
        weight_open = weight_open + WEIGHT_SUM_W'(weight_i[h]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_total_q <= '0;
      weight_open_q  <= '0;
      limit_q        <= '0;
    end else begin
      weight_total_q <= weight_total;
      weight_open_q  <= weight_open;
      limit_q        <= level_t'(weight_total_q) * level_t'(LIMIT_SCALE);
    end
  end

  // second-class host grants of every channel
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] host_grant;
  logic [NUM_CHANNELS-1:0]                second_grant;
  logic [NUM_CHANNELS-1:0]                open_grant;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      second_grant[c] = 1'b0;
      open_grant[c]   = 1'b0;
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        host_grant[c][h] = grant_i[c].valid && !grant_i[c].first_class &&
            (grant_i[c].requester == REQUESTER_ID_W'(h));
        second_grant[c] = second_grant[c] || host_grant[c][h];
        open_grant[c] = open_grant[c] || (host_grant[c][h] && !satisfied_q[h]);
      end
    end
  end

  function automatic level_t level_clamp(input step_t value, input level_t limit);
    if (value > step_t'(limit)) return limit;
    if (value < -step_t'(limit)) return -limit;
    return level_t'(value);
  endfunction

  // plain and open levels
  level_t [NUM_HOSTS-1:0] plain_level_q;
  level_t [NUM_HOSTS-1:0] open_level_q;
  logic   [NUM_HOSTS-1:0] owed_q;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    term_t  weight;
    term_t  plain_own;
    term_t  open_own;
    term_t  plain_term;
    term_t  open_term;
    delta_t plain_delta;
    delta_t open_delta;
    delta_t plain_delta_q;
    delta_t open_delta_q;
    logic   open_host_q;
    step_t  plain_step;
    step_t  open_step;
    logic   open_entered;
    level_t plain_next;
    level_t open_next;

    // change of the levels, summed over the channels
    assign weight    = term_t'({1'b0, weight_i[h]});
    assign plain_own = weight - term_t'({1'b0, weight_total_q});
    assign open_own  = weight - term_t'({1'b0, weight_open_q});

    always_comb begin
      plain_delta = '0;
      open_delta  = '0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        plain_term  = host_grant[c][h] ? plain_own : weight;
        open_term   = host_grant[c][h] ? open_own : weight;
        plain_delta = plain_delta + (second_grant[c] ? delta_t'(plain_term) : delta_t'(0));
        open_delta  = open_delta + (open_grant[c] ? delta_t'(open_term) : delta_t'(0));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        plain_delta_q <= '0;
        open_delta_q  <= '0;
        open_host_q   <= 1'b0;
      end else begin
        plain_delta_q <= plain_delta;
        open_delta_q  <= open_delta;
        open_host_q   <= !satisfied_q[h];
      end
    end

    // A host that was satisfied when its change was summed is left out of the open sums, so its
    // open level stays at 0 for that entry.
    assign plain_step   = step_t'(plain_level_q[h]) + step_t'(plain_delta_q);
    assign open_step    = step_t'(open_level_q[h]) + step_t'(open_delta_q);
    assign open_entered = open_host_q && !satisfied_q[h];
    assign plain_next   = level_clamp(plain_step, limit_q);
    assign open_next    = open_entered ? level_clamp(open_step, limit_q) : level_t'(0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        plain_level_q[h] <= '0;
        open_level_q[h]  <= '0;
        satisfied_q[h]   <= 1'b0;
        owed_q[h]        <= 1'b0;
      end else begin
        plain_level_q[h] <= plain_next;
        open_level_q[h]  <= open_next;
        satisfied_q[h]   <= plain_next > level_t'(0);
        owed_q[h]        <= (plain_next > level_t'(0)) || (open_next > level_t'(0));
      end
    end
  end

  assign satisfied_o = satisfied_q;
  assign owed_o      = owed_q;

endmodule
