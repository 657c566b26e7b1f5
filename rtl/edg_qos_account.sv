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
  // than its weighted fraction. The limit of the levels is four weight sums per channel, because
  // up to NUM_CHANNELS grants of one host enter in a cycle and the flags are seen two cycles late,
  // and a smaller limit would forgive a host the grants it took in that time.
  localparam int unsigned HOST_GRANTS_W = $clog2(NUM_CHANNELS + 1);
  localparam int unsigned TOTAL_W = $clog2(NUM_HOSTS * NUM_CHANNELS + 1);
  localparam int unsigned WEIGHT_SUM_W = WEIGHT_W + $clog2(NUM_HOSTS + 1);
  localparam int unsigned LIMIT_SCALE = 4 * NUM_CHANNELS;
  localparam int unsigned LIMIT_W = WEIGHT_SUM_W + $clog2(LIMIT_SCALE + 1);
  localparam int unsigned ACCOUNT_W = LIMIT_W + 1;
  localparam int unsigned STEP_W = ACCOUNT_W + 2;

  typedef logic signed [ACCOUNT_W-1:0] level_t;
  typedef logic signed [STEP_W-1:0] step_t;

  // second-class host grants of every channel
  logic [NUM_HOSTS-1:0][HOST_GRANTS_W-1:0] host_grants;
  logic [  TOTAL_W-1:0]              grants;
  logic [  TOTAL_W-1:0]              open_grants;

  // sums and flags
  logic [NUM_HOSTS-1:0]              satisfied_q;
  logic [WEIGHT_SUM_W-1:0]           weight_total;
  logic [WEIGHT_SUM_W-1:0]           weight_open;
  logic [WEIGHT_SUM_W-1:0]           weight_total_q;
  logic [WEIGHT_SUM_W-1:0]           weight_open_q;
  level_t                            limit_q;

  always_comb begin
    grants       = '0;
    open_grants  = '0;
    weight_total = '0;
    weight_open  = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      host_grants[h] = '0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        host_grants[h] = host_grants[h] + HOST_GRANTS_W'(grant_i[c].valid && !grant_i[c].first_class &&
                                                   (grant_i[c].requester == REQUESTER_ID_W'(h)));
      end
      grants = grants + TOTAL_W'(host_grants[h]);
      weight_total = weight_total + WEIGHT_SUM_W'(weight_i[h]);
      if (!satisfied_q[h]) begin
        open_grants = open_grants + TOTAL_W'(host_grants[h]);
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
    step_t  weight;
    step_t  plain_step;
    step_t  open_step;
    level_t plain_next;
    level_t open_next;

    assign weight = step_t'({1'b0, weight_i[h]});
    assign plain_step = step_t'(plain_level_q[h]) + weight * step_t'({1'b0, grants}) -
        step_t'({1'b0, weight_total_q}) * step_t'({1'b0, host_grants[h]});
    assign open_step = step_t'(open_level_q[h]) + weight * step_t'({1'b0, open_grants}) -
        step_t'({1'b0, weight_open_q}) * step_t'({1'b0, host_grants[h]});
    assign plain_next = level_clamp(plain_step, limit_q);
    assign open_next = satisfied_q[h] ? level_t'(0) : level_clamp(open_step, limit_q);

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
