module edg_response
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter bit COHERENT = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // from the channels
    input  response_t [NUM_CHANNELS-1:0]                tracker_response_i,
    input  logic      [NUM_CHANNELS-1:0][HOST_ID_W-1:0] tracker_response_host_i,
    output logic      [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] response_tracker_credit_o,

    // from the ingress units
    input  error_response_t [NUM_HOSTS-1:0] ingress_response_error_i,
    output logic            [NUM_HOSTS-1:0] response_ingress_error_pop_o,
    output tag_release_t    [NUM_HOSTS-1:0] response_ingress_release_o,
    input  logic            [NUM_HOSTS-1:0] ingress_fatal_i,
    input  logic            [NUM_HOSTS-1:0] ingress_active_i,
    output logic            [NUM_HOSTS-1:0] response_ingress_credit_overflow_o,
    output logic            [NUM_HOSTS-1:0] response_ingress_timeout_o,
    output snoop_sent_t     [NUM_HOSTS-1:0] response_ingress_snoop_o,
    output logic            [NUM_HOSTS-1:0] response_ingress_snoop_held_o,

    input load_class_e [NUM_HOSTS-1:0] qos_response_load_class_i,
    input logic        [TIMEOUT_W-1:0] regs_response_timeout_i,

    // host ports
    input  logic [NUM_HOSTS-1:0]                   host_pool_rsp_credit_i,
    output logic [NUM_HOSTS-1:0]                   pool_host_rsp_valid_o,
    output logic [NUM_HOSTS-1:0][RSP_OPCODE_W-1:0] pool_host_rsp_opcode_o,
    output logic [NUM_HOSTS-1:0][       TAG_W-1:0] pool_host_rsp_tag_o,
    output logic [NUM_HOSTS-1:0][      DATA_W-1:0] pool_host_rsp_data_o,
    output logic [NUM_HOSTS-1:0]                   pool_host_rsp_poison_o,
    output logic [NUM_HOSTS-1:0][     ERROR_W-1:0] pool_host_rsp_error_o,
    output logic [NUM_HOSTS-1:0][ HOST_LINE_W-1:0] pool_host_rsp_line_o,
    output logic [NUM_HOSTS-1:0][  SNOOP_ID_W-1:0] pool_host_rsp_snoop_id_o,
    output logic [NUM_HOSTS-1:0][LOAD_CLASS_W-1:0] pool_host_rsp_load_class_o,

    output host_event_t [NUM_HOSTS-1:0] response_regs_event_o,
    output logic [NUM_CHANNELS-1:0][HOST_ID_W:0] response_regs_snoops_o
);

  logic [NUM_HOSTS-1:0][NUM_CHANNELS-1:0] host_credit;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    edg_response_host #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .HOST_ID     (h),
        .COHERENT    (COHERENT)
    ) u_host (
        .clk                               (clk),
        .rst_n                             (rst_n),
        .tracker_response_i                (tracker_response_i),
        .tracker_response_host_i           (tracker_response_host_i),
        .response_tracker_credit_o         (host_credit[h]),
        .ingress_response_error_i          (ingress_response_error_i[h]),
        .response_ingress_error_pop_o      (response_ingress_error_pop_o[h]),
        .response_ingress_release_o        (response_ingress_release_o[h]),
        .ingress_fatal_i                   (ingress_fatal_i[h]),
        .ingress_active_i                  (ingress_active_i[h]),
        .response_ingress_credit_overflow_o(response_ingress_credit_overflow_o[h]),
        .response_ingress_timeout_o        (response_ingress_timeout_o[h]),
        .response_ingress_snoop_o          (response_ingress_snoop_o[h]),
        .response_ingress_snoop_held_o     (response_ingress_snoop_held_o[h]),
        .qos_response_load_class_i         (qos_response_load_class_i[h]),
        .regs_response_timeout_i           (regs_response_timeout_i),
        .host_pool_rsp_credit_i            (host_pool_rsp_credit_i[h]),
        .pool_host_rsp_valid_o             (pool_host_rsp_valid_o[h]),
        .pool_host_rsp_opcode_o            (pool_host_rsp_opcode_o[h]),
        .pool_host_rsp_tag_o               (pool_host_rsp_tag_o[h]),
        .pool_host_rsp_data_o              (pool_host_rsp_data_o[h]),
        .pool_host_rsp_poison_o            (pool_host_rsp_poison_o[h]),
        .pool_host_rsp_error_o             (pool_host_rsp_error_o[h]),
        .pool_host_rsp_line_o              (pool_host_rsp_line_o[h]),
        .pool_host_rsp_snoop_id_o          (pool_host_rsp_snoop_id_o[h]),
        .pool_host_rsp_load_class_o        (pool_host_rsp_load_class_o[h]),
        .response_regs_event_o             (response_regs_event_o[h])
    );

    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_credit
      assign response_tracker_credit_o[c][h] = host_credit[h][c];
    end
  end

  // snoops sent per channel
  logic [NUM_CHANNELS-1:0][HOST_ID_W:0] snoops_sent;
  logic [NUM_CHANNELS-1:0][HOST_ID_W:0] snoops_q;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      snoops_sent[c] = '0;
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        if (response_ingress_snoop_o[h].valid &&
            (response_ingress_snoop_o[h].channel == CHANNEL_ID_W'(c))) begin
          snoops_sent[c] = snoops_sent[c] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) snoops_q <= '0;
    else snoops_q <= snoops_sent;
  end

  assign response_regs_snoops_o = snoops_q;

endmodule
