module edg_qos_sva
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned NUM_CHANNELS = 4
) (
    input logic clk,
    input logic rst_n,
    input host_config_t [NUM_HOSTS-1:0] regs_qos_config_i,
    input logic [NUM_HOSTS-1:0] ingress_qos_backpressed_i,
    input logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] qos_arbiter_min_ok_o,
    input logic [NUM_HOSTS-1:0] qos_arbiter_max_ok_o,
    input load_class_e [NUM_HOSTS-1:0] qos_response_load_class_o,
    input logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] min_active,
    input logic signed [LEVEL_W-1:0] max_level[NUM_HOSTS],
    input logic signed [LEVEL_W-1:0] min_level[NUM_CHANNELS][NUM_HOSTS]
);

  localparam logic signed [LEVEL_W-1:0] ONE_LINE = LEVEL_W'(1) <<< RATE_FRAC_W;
  // floors, 2^16 lines below zero for max buckets and four lines for min buckets
  localparam logic signed [LEVEL_W-1:0] MAX_FLOOR = -(LEVEL_W'(65536) <<< RATE_FRAC_W);
  localparam logic signed [LEVEL_W-1:0] MIN_FLOOR = -(LEVEL_W'(4) <<< RATE_FRAC_W);

  default clocking @(posedge clk);
  endclocking
  // the reset only gates the properties here, it drives no flop
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  function automatic logic signed [LEVEL_W-1:0] lines(input logic [DEPTH_W-1:0] depth);
    return $signed(LEVEL_W'(depth)) <<< RATE_FRAC_W;
  endfunction

  // level between the floor and the cap
  function automatic logic in_range(input logic signed [LEVEL_W-1:0] level,
                                    input logic signed [LEVEL_W-1:0] floor,
                                    input logic [DEPTH_W-1:0] depth);
    return (level >= floor) && (level <= lines(depth));
  endfunction

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    logic any_min;

    always_comb begin
      any_min = 1'b0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) any_min = any_min || min_active[c][h];
    end

    // max bucket
    a_max_ok_level :
    assert property (qos_arbiter_max_ok_o[h] == (max_level[h] >= ONE_LINE));
    a_max_range :
    assert property ($past(
        rst_n, 2
    ) |-> in_range(
        max_level[h], MAX_FLOOR, $past(regs_qos_config_i[h].max_depth, 2)
    ));

    // load class
    a_class_backpressed :
    assert property ($past(
        rst_n
    ) |-> (qos_response_load_class_o[h] == LOAD_BACKPRESSED) == $past(
        ingress_qos_backpressed_i[h]
    ));
    a_class_capped :
    assert property ($past(
        rst_n
    ) |-> (qos_response_load_class_o[h] == LOAD_CAPPED) |-> $past(
        !qos_arbiter_max_ok_o[h]
    ));
    a_class_below_min :
    assert property ($past(
        rst_n
    ) |-> (qos_response_load_class_o[h] == LOAD_BELOW_MIN) |-> $past(
        any_min
    ));

    // min buckets
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
      a_min_ok_level :
      assert property (
          qos_arbiter_min_ok_o[c][h] == ((min_level[c][h] >= ONE_LINE) && min_active[c][h]));
      a_min_range :
      assert property ($past(
          rst_n, 2
      ) |-> in_range(
          min_level[c][h], MIN_FLOOR, $past(regs_qos_config_i[h].min_depth, 2)
      ));
    end
  end

endmodule

bind edg_qos edg_qos_sva #(
    .NUM_HOSTS   (NUM_HOSTS),
    .NUM_CHANNELS(NUM_CHANNELS)
) u_qos_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_qos_config_i        (regs_qos_config_i),
    .ingress_qos_backpressed_i(ingress_qos_backpressed_i),
    .qos_arbiter_min_ok_o     (qos_arbiter_min_ok_o),
    .qos_arbiter_max_ok_o     (qos_arbiter_max_ok_o),
    .qos_response_load_class_o(qos_response_load_class_o),
    .min_active               (min_active),
    .max_level                (max_level),
    .min_level                (min_level)
);
