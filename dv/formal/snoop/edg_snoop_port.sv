module edg_snoop_port
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = 2,
    parameter  int unsigned TRACKERS     = 4,
    parameter  int unsigned HOST_ID      = 0,
    localparam int unsigned SNOOPS       = NUM_CHANNELS * TRACKERS,
    localparam int unsigned INDEX_W      = $clog2(SNOOPS)
) (
    input logic clk,
    input logic rst_n,

    // host port, free: any request or answer in any cycle
    input logic                   req_valid_i,
    input logic [   OPCODE_W-1:0] req_opcode_i,
    input logic [      TAG_W-1:0] req_tag_i,
    input logic [HOST_LINE_W-1:0] req_line_i,
    input logic [ SNOOP_ID_W-1:0] req_snoop_id_i,
    input logic                   link_up_i,

    // registers and the rest of the pool, free
    input host_config_t                          host_config_i,
    input logic                                  restart_i,
    input logic            [    TIMEOUT_W-1:0]   snoop_timeout_i,
    input extent_result_t                        extent_result_i,
    input logic                                  extent_stall_i,
    input logic                                  extent_write_pending_i,
    input logic                                  init_done_i,
    input logic            [ NUM_CHANNELS-1:0]   pop_i,
    input wdata_read_t     [ NUM_CHANNELS-1:0]   wdata_read_i,
    input logic                                  error_pop_i,
    input tag_release_t                          release_i,
    input logic                                  credit_overflow_i,
    input logic                                  rsp_timeout_i,
    input walk_done_t      [ NUM_CHANNELS-1:0]   walk_done_i,
    input logic                                  snoop_held_i,

    // snoops at the port
    input snoop_sent_t snoop_i
);

  function automatic logic in_range(input logic [SNOOP_ID_W-1:0] id);
    return (32'(id[SNOOP_ID_W-1-:CHANNEL_ID_W]) < NUM_CHANNELS) &&
        (32'(id[TRACKER_ID_W-1:0]) < TRACKERS);
  endfunction

  function automatic logic [INDEX_W-1:0] index_of(input logic [SNOOP_ID_W-1:0] id);
    return INDEX_W'(32'(id[SNOOP_ID_W-1-:CHANNEL_ID_W]) * TRACKERS + 32'(id[TRACKER_ID_W-1:0]));
  endfunction

  answer_t answer;
  host_state_t state;
  logic active;
  logic fatal;

  // verilator lint_off PINCONNECTEMPTY
  edg_ingress #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .HOST_ID     (HOST_ID),
      .TRACKERS    (TRACKERS),
      .COHERENT    (1'b1)
  ) u_ingress (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .host_pool_req_valid_i             (req_valid_i),
      .host_pool_req_opcode_i            (req_opcode_i),
      .host_pool_req_tag_i               (req_tag_i),
      .host_pool_req_line_i              (req_line_i),
      .host_pool_req_mask_i              ('0),
      .host_pool_req_data_i              ('0),
      .host_pool_req_poison_i            (1'b0),
      .host_pool_req_snoop_id_i          (req_snoop_id_i),
      .pool_host_read_credit_o           (),
      .pool_host_write_credit_o          (),
      .host_pool_link_up_i               (link_up_i),
      .pool_host_active_o                (active),
      .regs_ingress_config_i             (host_config_i),
      .regs_ingress_trace_base_i         ('0),
      .regs_ingress_restart_i            (restart_i),
      .regs_ingress_time_i               ('0),
      .regs_ingress_snoop_timeout_i      (snoop_timeout_i),
      .ingress_extent_lookup_o           (),
      .extent_ingress_result_i           (extent_result_i),
      .ingress_extent_drop_o             (),
      .extent_ingress_write_pending_i    (extent_write_pending_i),
      .extent_ingress_stall_i            (extent_stall_i),
      .ingress_extent_idle_o             (),
      .extent_ingress_init_done_i        (init_done_i),
      .ingress_arbiter_head_o            (),
      .arbiter_ingress_pop_i             (pop_i),
      .trace_ingress_arm_i               ('0),
      .ingress_trace_trigger_o           (),
      .tracker_ingress_wdata_read_i      (wdata_read_i),
      .ingress_tracker_wdata_o           (),
      .ingress_response_error_o          (),
      .response_ingress_error_pop_i      (error_pop_i),
      .response_ingress_release_i        (release_i),
      .response_ingress_credit_overflow_i(credit_overflow_i),
      .response_ingress_timeout_i        (rsp_timeout_i),
      .ingress_fatal_o                   (fatal),
      .ingress_qos_backpressed_o         (),
      .ingress_regs_state_o              (state),
      .ingress_regs_request_o            (),
      .response_ingress_snoop_i          (snoop_i),
      .ingress_tracker_answer_o          (answer),
      .ingress_filter_fatal_walk_o       (),
      .filter_ingress_walk_done_i        (walk_done_i),
      .response_ingress_snoop_held_i     (snoop_held_i)
  );
  // verilator lint_on PINCONNECTEMPTY

  // events at the port
  logic send;
  logic [INDEX_W-1:0] send_index;
  logic at_port;
  logic answer_at_port;
  logic [INDEX_W-1:0] port_index;
  logic deliver;
  logic [INDEX_W-1:0] deliver_index;

  assign send           = snoop_i.valid;
  assign send_index     = index_of({snoop_i.channel, snoop_i.entry});
  assign at_port        = req_valid_i && active;
  assign answer_at_port = at_port && opcode_answer(req_opcode_i);
  assign port_index     = index_of(req_snoop_id_i);
  assign deliver        = answer.valid;
  assign deliver_index  = index_of({answer.channel, answer.entry});

  // the pool's view: awaited from the send until delivered, or counted when the host is fatal
  logic [SNOOPS-1:0] awaited_q;
  logic [SNOOPS-1:0] outstanding_q;
  logic [SNOOPS-1:0] expects_data_q;

  always_ff @(posedge clk) begin
    for (int unsigned x = 0; x < SNOOPS; x++) begin
      if (!rst_n || fatal) begin
        awaited_q[x]     <= 1'b0;
        outstanding_q[x] <= 1'b0;
      end else begin
        if (deliver && (deliver_index == INDEX_W'(x))) awaited_q[x] <= 1'b0;
        if (answer_at_port && in_range(req_snoop_id_i) && (port_index == INDEX_W'(x))) begin
          outstanding_q[x] <= 1'b0;
        end
        if (send && (send_index == INDEX_W'(x))) begin
          awaited_q[x]     <= 1'b1;
          outstanding_q[x] <= 1'b1;
        end
      end
      if (send && (send_index == INDEX_W'(x))) expects_data_q[x] <= snoop_i.answer.expects_data;
    end
  end

  // the pool names only snoop IDs of the build, one snoop per ID until its answer is taken
  always_comb begin
    if (rst_n && send) begin
      assume (in_range({snoop_i.channel, snoop_i.entry}));
      assume (!awaited_q[send_index]);
    end
  end

  // the message at I1 and what the port knew of its snoop at I0
  logic i1_answer_q;
  logic i1_data_q;
  logic i1_outstanding_q;
  logic i1_expects_data_q;
  logic [INDEX_W-1:0] i1_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      i1_answer_q <= 1'b0;
    end else begin
      i1_answer_q <= answer_at_port;
    end
    i1_data_q         <= req_opcode_i == OPCODE_W'(OP_SNP_DATA_ACK);
    i1_outstanding_q  <= in_range(req_snoop_id_i) && outstanding_q[port_index];
    i1_expects_data_q <= expects_data_q[port_index];
    i1_index_q        <= port_index;
  end

  logic i1_live;
  logic fatal_q;
  logic expect_take_q;
  logic expect_unexpected_q;
  logic expect_kind_q;
  logic expect_data_q;
  logic [INDEX_W-1:0] expect_index_q;

  assign i1_live = i1_answer_q && !fatal;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_take_q       <= 1'b0;
      expect_unexpected_q <= 1'b0;
      expect_kind_q       <= 1'b0;
    end else begin
      expect_take_q       <= i1_live && i1_outstanding_q && (i1_data_q == i1_expects_data_q);
      expect_unexpected_q <= i1_live && !i1_outstanding_q;
      expect_kind_q       <= i1_live && i1_outstanding_q && (i1_data_q != i1_expects_data_q);
    end
    expect_data_q  <= i1_data_q;
    expect_index_q <= i1_index_q;
    fatal_q <= rst_n && fatal;
  end

  always_comb begin
    if (rst_n) begin
      // an answer is delivered only to a snoop that awaits it, once, with the kind it expects
      a_deliver_awaited : assert (!deliver || (in_range({answer.channel, answer.entry}) &&
                                              awaited_q[deliver_index]));
      a_deliver_kind : assert (!deliver || (answer.data == expects_data_q[deliver_index]));

      // an answer of the right kind to an outstanding snoop is taken in the next cycle
      a_take : assert (!expect_take_q || (deliver && (deliver_index == expect_index_q) &&
                                          (answer.data == expect_data_q)));
      a_deliver_expected : assert (!deliver || expect_take_q);

      // cause 8 before cause 9
      a_unexpected : assert (!expect_unexpected_q ||
                             (fatal && (state.cause == FATAL_UNEXPECTED_ANSWER)));
      a_kind : assert (!expect_kind_q || (fatal && (state.cause == FATAL_ANSWER_KIND)));

      // a fatal host keeps no snoop outstanding
      a_fatal_flush : assert (!(fatal && fatal_q) || (u_ingress.g_snoop.u_snoop.outstanding_q == '0));
    end
  end

  // reached: answers with and without data, a host made fatal with a snoop outstanding
  always_comb begin
    if (rst_n) begin
      c_answer_data : cover (deliver && answer.data);
      c_answer_plain : cover (deliver && !answer.data);
      c_fatal_outstanding : cover (fatal && !fatal_q && (outstanding_q != '0));
      c_unexpected : cover (expect_unexpected_q && fatal);
      c_kind : cover (expect_kind_q && fatal);
    end
  end

endmodule
