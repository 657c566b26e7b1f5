module edg_response_host
  import edg_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned HOST_ID = 0,
    parameter bit COHERENT = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // staging pushes from the channels
    input  response_t [NUM_CHANNELS-1:0]                tracker_response_i,
    input  logic      [NUM_CHANNELS-1:0][HOST_ID_W-1:0] tracker_response_host_i,
    output logic      [NUM_CHANNELS-1:0]                response_tracker_credit_o,

    // ingress of this host
    input  error_response_t ingress_response_error_i,
    output logic            response_ingress_error_pop_o,
    output tag_release_t    response_ingress_release_o,
    input  logic            ingress_fatal_i,
    input  logic            ingress_active_i,
    output logic            response_ingress_credit_overflow_o,
    output logic            response_ingress_timeout_o,
    output snoop_sent_t     response_ingress_snoop_o,
    output logic            response_ingress_snoop_held_o,

    input load_class_e                 qos_response_load_class_i,
    input logic        [TIMEOUT_W-1:0] regs_response_timeout_i,

    // host port
    input  logic                    host_pool_rsp_credit_i,
    output logic                    pool_host_rsp_valid_o,
    output logic [RSP_OPCODE_W-1:0] pool_host_rsp_opcode_o,
    output logic [       TAG_W-1:0] pool_host_rsp_tag_o,
    output logic [      DATA_W-1:0] pool_host_rsp_data_o,
    output logic                    pool_host_rsp_poison_o,
    output logic [     ERROR_W-1:0] pool_host_rsp_error_o,
    output logic [ HOST_LINE_W-1:0] pool_host_rsp_line_o,
    output logic [  SNOOP_ID_W-1:0] pool_host_rsp_snoop_id_o,
    output logic [LOAD_CLASS_W-1:0] pool_host_rsp_load_class_o,

    output host_event_t response_regs_event_o
);

  localparam int unsigned SOURCES = NUM_CHANNELS + 1;
  localparam int unsigned ERROR_SOURCE = NUM_CHANNELS;
  localparam logic [RSP_CREDIT_W-1:0] CREDIT_FULL = RSP_CREDIT_W'(RSP_CREDIT_MAX);
  localparam logic [TIMEOUT_W-1:0] WAIT_MAX = '1;
  localparam int unsigned ANSWER_W = $bits(snoop_answer_t);

  typedef struct packed {
    rsp_opcode_e       opcode;
    logic [TAG_W-1:0]  tag;
    error_e            error;
    logic              poison;
    logic [DATA_W-1:0] data;
  } staged_t;

  function automatic logic is_snoop(input rsp_opcode_e opcode);
    return COHERENT && ((opcode == RSP_SNP_INV) || (opcode == RSP_SNP_DATA));
  endfunction

  // staging, one queue per channel
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGING_DEPTH + 1);

  logic [NUM_CHANNELS-1:0] stage_push;
  logic [NUM_CHANNELS-1:0] stage_pop;
  logic [NUM_CHANNELS-1:0] stage_remains;
  logic [NUM_CHANNELS-1:0] stage_next;
  logic [NUM_CHANNELS-1:0] stage_snoops;
  staged_t [NUM_CHANNELS-1:0] stage_head;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_stage
    staged_t push_data;
    logic [STAGE_COUNT_W-1:0] count;

    assign stage_push[c] = tracker_response_i[c].valid &&
        (tracker_response_host_i[c] == HOST_ID_W'(HOST_ID));
    assign push_data.opcode = tracker_response_i[c].opcode;
    assign push_data.error = tracker_response_i[c].error;
    assign push_data.poison = tracker_response_i[c].poison;

    // A staged snoop carries its entry in the tag and its line and answer in
    // the low data bits, which a snoop does not use otherwise.
    always_comb begin
      push_data.tag  = tracker_response_i[c].tag;
      push_data.data = tracker_response_i[c].data;
      if (is_snoop(tracker_response_i[c].opcode)) begin
        push_data.tag = tracker_response_i[c].snoop_entry;
        push_data.data[HOST_LINE_W-1:0] = tracker_response_i[c].line;
        push_data.data[HOST_LINE_W+:ANSWER_W] = tracker_response_i[c].answer;
      end
    end

    edg_fifo #(
        .WIDTH($bits(staged_t)),
        .DEPTH(STAGING_DEPTH)
    ) u_staging (
        .clk        (clk),
        .rst_n      (rst_n),
        .push_i     (stage_push[c]),
        .push_data_i(push_data),
        .pop_i      (stage_pop[c]),
        .head_o     (stage_head[c]),
        // verilator lint_off PINCONNECTEMPTY
        // the count tells emptiness, and the channel's credits bound it
        .empty_o    (),
        .full_o     (),
        // verilator lint_on PINCONNECTEMPTY
        .count_o    (count)
    );

    assign stage_remains[c] = count > STAGE_COUNT_W'(stage_pop[c]);
    assign stage_next[c] = stage_push[c] || stage_remains[c];

    // snoops staged, counted up to the cycle in which they pop
    logic [STAGE_COUNT_W-1:0] snoop_count_q;
    logic snoop_push;
    logic snoop_pop;

    assign snoop_push = stage_push[c] && is_snoop(tracker_response_i[c].opcode);
    assign snoop_pop  = stage_pop[c] && is_snoop(stage_head[c].opcode);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) snoop_count_q <= '0;
      else if (snoop_push != snoop_pop) snoop_count_q <= snoop_push ? snoop_count_q + 1'b1 :
          snoop_count_q - 1'b1;
    end

    assign stage_snoops[c] = snoop_count_q != '0;
  end

  // A staged snoop holds a restart of the host, so it is dropped and never sent after one.
  assign response_ingress_snoop_held_o = |stage_snoops;

  // response credits, taken when a response is picked
  logic [RSP_CREDIT_W-1:0] credit_q;
  logic credit_nonzero_q;
  logic credit_pulse;
  logic credit_take;
  logic [RSP_CREDIT_W-1:0] credit_d;

  assign credit_pulse = host_pool_rsp_credit_i && ingress_active_i;

  always_comb begin
    credit_d = credit_q;
    if (credit_pulse && credit_q != CREDIT_FULL) credit_d = credit_d + 1'b1;
    if (credit_take) credit_d = credit_d - 1'b1;
    if (!ingress_active_i) credit_d = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
      credit_nonzero_q <= 1'b0;
    end else begin
      credit_q <= credit_d;
      credit_nonzero_q <= (credit_d != '0);
    end
  end

  // The overflow is judged on the credits held at the start of the cycle, so a
  // pulse at 128 overflows even when a response leaves in the same cycle.
  logic [RSP_CREDIT_W-1:0] held_q;
  logic [RSP_CREDIT_W-1:0] held_kept;
  logic rsp_valid_q;
  logic rsp_sent;

  assign held_kept = held_q - RSP_CREDIT_W'(rsp_sent);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      response_ingress_credit_overflow_o <= 1'b0;
    end else begin
      if (!ingress_active_i) held_q <= '0;
      else if (credit_pulse && held_q != CREDIT_FULL) held_q <= held_kept + 1'b1;
      else held_q <= held_kept;
      response_ingress_credit_overflow_o <= credit_pulse && (held_q == CREDIT_FULL);
    end
  end

  // The source is picked a cycle ahead from what each source will hold, so
  // the port stage is only the source mux. An error head that pops now is not
  // picked again until the next head shows. Responses of a fatal host are
  // picked without a credit and dropped, so their tags and staging slots
  // still come back.
  logic [SOURCES-1:0] select_q;
  logic [SOURCES-1:0] source_remains;
  logic [SOURCES-1:0] source_next;
  logic [SOURCES-1:0] pick_grant;
  logic pick_valid;
  logic can_pick;
  logic moving;
  logic send;

  assign source_remains = {
    ingress_response_error_i.valid && !select_q[ERROR_SOURCE], stage_remains
  };
  assign source_next = {ingress_response_error_i.valid && !select_q[ERROR_SOURCE], stage_next};
  assign can_pick = ingress_fatal_i || credit_nonzero_q;

  edg_rr_arbiter #(
      .WIDTH(SOURCES)
  ) u_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .request_i    (source_next & {SOURCES{can_pick}}),
      .advance_i    (1'b1),
      .grant_o      (pick_grant),
      .grant_valid_o(pick_valid)
  );

  assign credit_take = pick_valid && !ingress_fatal_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) select_q <= '0;
    else select_q <= pick_valid ? pick_grant : '0;
  end

  assign moving = |select_q;
  assign send = moving && !ingress_fatal_i;
  assign stage_pop = select_q[NUM_CHANNELS-1:0];
  assign response_ingress_error_pop_o = select_q[ERROR_SOURCE];

  // source mux
  staged_t picked;
  logic [CHANNEL_ID_W-1:0] picked_channel;
  logic picked_snoop;

  always_comb begin
    picked = '0;
    picked_channel = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (select_q[c]) begin
        picked = picked | stage_head[c];
        picked_channel = picked_channel | CHANNEL_ID_W'(c);
      end
    end
    if (select_q[ERROR_SOURCE]) begin
      picked.opcode = RSP_ERR;
      picked.tag = ingress_response_error_i.tag;
      picked.error = ingress_response_error_i.error;
    end
  end

  assign picked_snoop = is_snoop(picked.opcode);

  // port registers
  staged_t rsp_q;
  load_class_e load_class_q;
  logic release_valid_q;
  logic [TAG_W-1:0] release_tag_q;
  logic [NUM_CHANNELS-1:0] credit_return_q;
  host_event_t event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      release_valid_q <= 1'b0;
      credit_return_q <= '0;
      event_q <= '0;
    end else begin
      rsp_valid_q <= send;
      release_valid_q <= moving && !picked_snoop;
      credit_return_q <= stage_pop;
      // requests are counted by the ingress, so event_q.request stays low
      event_q.response <= send && !picked_snoop;
      event_q.error <= send && (picked.opcode == RSP_ERR);
      if (send && picked.opcode == RSP_ERR) begin
        event_q.error_code <= picked.error;
        event_q.error_tag  <= picked.tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (moving) release_tag_q <= picked.tag;
    if (send) begin
      rsp_q.opcode <= picked.opcode;
      rsp_q.tag <= picked_snoop ? '0 : picked.tag;
      rsp_q.error <= picked.error;
      rsp_q.poison <= picked.poison;
      load_class_q <= qos_response_load_class_i;
    end
    if (send && picked.opcode == RSP_DATA) rsp_q.data <= picked.data;
  end

  // The port register is loaded before the fatal cycle is known, so a response that would
  // leave in the cycle active falls is dropped here.
  assign rsp_sent = rsp_valid_q && ingress_active_i;

  assign pool_host_rsp_valid_o = rsp_sent;
  assign pool_host_rsp_opcode_o = rsp_q.opcode;
  assign pool_host_rsp_tag_o = rsp_q.tag;
  assign pool_host_rsp_data_o = rsp_q.data;
  assign pool_host_rsp_poison_o = rsp_q.poison;
  assign pool_host_rsp_error_o = rsp_q.error;
  assign pool_host_rsp_load_class_o = load_class_q;
  assign response_ingress_release_o.valid = release_valid_q;
  assign response_ingress_release_o.tag = release_tag_q;
  assign response_tracker_credit_o = credit_return_q;

  // snoop fields, 0 on responses
  logic snoop_valid_q;
  logic [HOST_LINE_W-1:0] snoop_line_q;
  logic [SNOOP_ID_W-1:0] snoop_id_q;
  snoop_answer_t snoop_answer_q;

  if (COHERENT) begin : g_snoop
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) snoop_valid_q <= 1'b0;
      else snoop_valid_q <= send && picked_snoop;
    end

    always_ff @(posedge clk) begin
      if (send) begin
        snoop_line_q <= '0;
        snoop_id_q   <= '0;
        if (picked_snoop) begin
          snoop_line_q <= picked.data[HOST_LINE_W-1:0];
          snoop_id_q <= {picked_channel, picked.tag};
          snoop_answer_q <= picked.data[HOST_LINE_W+:ANSWER_W];
        end
      end
    end
  end else begin : g_no_snoop
    assign snoop_valid_q = 1'b0;
    assign snoop_line_q = '0;
    assign snoop_id_q = '0;
    assign snoop_answer_q = '0;
  end

  assign pool_host_rsp_line_o = snoop_line_q;
  assign pool_host_rsp_snoop_id_o = snoop_id_q;
  assign response_ingress_snoop_o.valid = snoop_valid_q && rsp_sent;
  assign response_ingress_snoop_o.channel = snoop_id_q[SNOOP_ID_W-1:TRACKER_ID_W];
  assign response_ingress_snoop_o.entry = snoop_id_q[TRACKER_ID_W-1:0];
  assign response_ingress_snoop_o.answer = snoop_answer_q;

  always_comb begin
    response_regs_event_o = event_q;
    response_regs_event_o.response = event_q.response && ingress_active_i;
    response_regs_event_o.error = event_q.error && ingress_active_i;
  end

  // response timeout
  logic [TIMEOUT_W-1:0] wait_q;
  logic [TIMEOUT_W-1:0] wait_limit_q;
  logic timeout_enabled_q;
  logic waiting;

  assign waiting = ingress_active_i && !ingress_fatal_i && (|source_remains) && !credit_nonzero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
      wait_limit_q <= '0;
      timeout_enabled_q <= 1'b0;
      response_ingress_timeout_o <= 1'b0;
    end else begin
      wait_limit_q <= regs_response_timeout_i - 1'b1;
      timeout_enabled_q <= (regs_response_timeout_i != '0);
      response_ingress_timeout_o <= waiting && timeout_enabled_q && (wait_q >= wait_limit_q);
      if (!waiting) wait_q <= '0;
      else if (wait_q != WAIT_MAX) wait_q <= wait_q + 1'b1;
    end
  end

endmodule
