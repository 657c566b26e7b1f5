module edg_qos
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned NUM_CHANNELS = 4
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  host_config_t [   NUM_HOSTS-1:0]                regs_qos_config_i,
    input  grant_t       [NUM_CHANNELS-1:0]                arbiter_qos_grant_i,
    input  logic         [   NUM_HOSTS-1:0]                ingress_qos_backpressed_i,
    output logic         [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] qos_arbiter_min_ok_o,
    output logic         [   NUM_HOSTS-1:0]                qos_arbiter_max_ok_o,
    output load_class_e  [   NUM_HOSTS-1:0]                qos_response_load_class_o,
    output logic         [   NUM_HOSTS-1:0]                qos_arbiter_satisfied_o,
    output logic         [   NUM_HOSTS-1:0]                qos_arbiter_owed_o
);

  localparam int unsigned GRANT_COUNT_W = $clog2(NUM_CHANNELS + 1);

  // bucket floors, in lines below zero
  // A min bucket is debited for second-class grants too. It stops four lines below zero, which
  // covers the picks made before a debit is seen, even where a COMMIT lowers the depth meanwhile,
  // so a host is not kept second class to repay service beyond its minimum.
  localparam int unsigned MAX_DEBT_LINES = 65536;
  localparam int unsigned MIN_DEBT_LINES = 4;

  // grant decode
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] channel_grant;
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] channel_grant_q;
  logic [NUM_HOSTS-1:0][GRANT_COUNT_W-1:0] grant_count;
  logic [NUM_HOSTS-1:0][GRANT_COUNT_W-1:0] grant_count_q;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        channel_grant[c][h] = arbiter_qos_grant_i[c].valid
                           && (arbiter_qos_grant_i[c].requester == REQUESTER_ID_W'(h));
      end
    end
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      grant_count[h] = '0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        grant_count[h] = grant_count[h] + GRANT_COUNT_W'(channel_grant[c][h]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      channel_grant_q <= '0;
      grant_count_q   <= '0;
    end else begin
      channel_grant_q <= channel_grant;
      grant_count_q   <= grant_count;
    end
  end

  // buckets
  logic        [   NUM_HOSTS-1:0]                max_ok;
  logic        [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] min_ok;
  logic        [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] min_active;
  // levels are read only by the checker and the unit bench
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [     LEVEL_W-1:0]                max_level  [   NUM_HOSTS];
  logic signed [     LEVEL_W-1:0]                min_level  [NUM_CHANNELS] [NUM_HOSTS];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    edg_qos_bucket #(
        .DEBIT_W   (GRANT_COUNT_W),
        .DEBT_LINES(MAX_DEBT_LINES),
        .NEEDS_RATE(1'b0)
    ) u_max (
        .clk           (clk),
        .rst_n         (rst_n),
        .config_rate_i (regs_qos_config_i[h].max_rate),
        .config_depth_i(regs_qos_config_i[h].max_depth),
        .debit_i       (grant_count_q[h]),
        .ok_o          (max_ok[h]),
        // verilator lint_off PINCONNECTEMPTY
        // only the min buckets' rate flags feed the load class
        .rate_active_o (),
        // verilator lint_on PINCONNECTEMPTY
        .level_o       (max_level[h])
    );

    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
      edg_qos_bucket #(
          .DEBIT_W   (1),
          .DEBT_LINES(MIN_DEBT_LINES),
          .NEEDS_RATE(1'b1)
      ) u_min (
          .clk           (clk),
          .rst_n         (rst_n),
          .config_rate_i (regs_qos_config_i[h].min_rate[c]),
          .config_depth_i(regs_qos_config_i[h].min_depth),
          .debit_i       (channel_grant_q[c][h]),
          .ok_o          (min_ok[c][h]),
          .rate_active_o (min_active[c][h]),
          .level_o       (min_level[c][h])
      );
    end
  end

  assign qos_arbiter_max_ok_o = max_ok;
  assign qos_arbiter_min_ok_o = min_ok;

  // share account of the pool
  logic [NUM_HOSTS-1:0][WEIGHT_W-1:0] weight;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) weight[h] = regs_qos_config_i[h].weight;
  end

  edg_qos_account #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_account (
      .clk        (clk),
      .rst_n      (rst_n),
      .weight_i   (weight),
      .grant_i    (arbiter_qos_grant_i),
      .satisfied_o(qos_arbiter_satisfied_o),
      .owed_o     (qos_arbiter_owed_o)
  );

  // load class
  load_class_e [NUM_HOSTS-1:0] load_class_q;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_class
    logic any_min;
    logic all_min_met;
    load_class_e load_class;

    always_comb begin
      any_min     = 1'b0;
      all_min_met = 1'b1;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        any_min = any_min || min_active[c][h];
        if (min_active[c][h] && !min_ok[c][h]) all_min_met = 1'b0;
      end
    end

    always_comb begin
      if (ingress_qos_backpressed_i[h]) load_class = LOAD_BACKPRESSED;
      else if (!max_ok[h]) load_class = LOAD_CAPPED;
      else if (any_min && all_min_met) load_class = LOAD_BELOW_MIN;
      else load_class = LOAD_BETWEEN;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) load_class_q[h] <= LOAD_BETWEEN;
      else load_class_q[h] <= load_class;
    end
  end

  assign qos_response_load_class_o = load_class_q;

endmodule
