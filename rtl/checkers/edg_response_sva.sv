module edg_response_sva
  import edg_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4
) (
    input logic clk,
    input logic rst_n,

    // staging
    input logic [NUM_CHANNELS-1:0] stage_push,
    input response_t [NUM_CHANNELS-1:0] tracker_response_i,
    input logic [NUM_CHANNELS-1:0] stage_pop,
    input logic [NUM_CHANNELS-1:0] response_tracker_credit_o,

    // error queue and release
    input logic                     ingress_error_valid,
    input logic         [TAG_W-1:0] ingress_error_tag,
    input logic                     response_ingress_error_pop_o,
    input tag_release_t             response_ingress_release_o,
    input logic                     ingress_fatal_i,
    input logic                     ingress_active_i,

    // response credits
    input logic [RSP_CREDIT_W-1:0] credit_q,
    input logic                    credit_take,
    input logic                    send,
    input logic                    host_pool_rsp_credit_i,
    input logic                    pool_host_rsp_valid_o,
    input logic [       TAG_W-1:0] pool_host_rsp_tag_o,
    input logic                    response_ingress_credit_overflow_o,

    // snoops
    input logic        [RSP_OPCODE_W-1:0] pool_host_rsp_opcode_o,
    input logic        [ HOST_LINE_W-1:0] pool_host_rsp_line_o,
    input logic        [  SNOOP_ID_W-1:0] pool_host_rsp_snoop_id_o,
    input snoop_sent_t                    response_ingress_snoop_o,
    input host_event_t                    response_regs_event_o
);

  localparam int unsigned OCCUPANCY_W = $clog2(STAGING_DEPTH + 1) + 1;

  function automatic logic snoop_opcode(input logic [RSP_OPCODE_W-1:0] opcode);
    return (opcode == RSP_SNP_INV) || (opcode == RSP_SNP_DATA);
  endfunction

  default clocking cb @(posedge clk);
  endclocking
  // verilator lint_off SYNCASYNCNET
  // the checker samples the asynchronous reset to disable its properties
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // staging occupancy
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_stage
    logic [OCCUPANCY_W-1:0] occupancy_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) occupancy_q <= '0;
      else occupancy_q <= occupancy_q + OCCUPANCY_W'(stage_push[c]) - OCCUPANCY_W'(stage_pop[c]);
    end

    a_no_pop_empty :
    assert property (stage_pop[c] |-> occupancy_q != '0);
    a_no_overflow :
    assert property (stage_push[c] && !stage_pop[c] |-> occupancy_q < OCCUPANCY_W'(STAGING_DEPTH));
    a_credit_per_pop :
    assert property (stage_pop[c] |=> response_tracker_credit_o[c]);
    a_pop_per_credit :
    assert property (response_tracker_credit_o[c] |-> $past(stage_pop[c]));
  end

  // credits held by the pool as seen at the port
  int held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= 0;
    else if (!ingress_active_i) held_q <= 0;
    else held_q <= held_q + int'(host_pool_rsp_credit_i) - int'(pool_host_rsp_valid_o);
  end

  a_credit_bound :
  assert property (credit_q <= RSP_CREDIT_W'(RSP_CREDIT_MAX));
  a_take_with_credit :
  assert property (credit_take |-> credit_q != '0);
  a_port_with_credit :
  assert property (pool_host_rsp_valid_o |-> held_q >= 1);
  a_fatal_drops :
  assert property (ingress_fatal_i |=> !pool_host_rsp_valid_o);
  a_inactive_silent :
  assert property (!ingress_active_i && !ingress_fatal_i |-> !send);
  a_port_only_active :
  assert property (pool_host_rsp_valid_o |-> ingress_active_i);
  a_overflow_at_full :
  assert property (ingress_active_i && host_pool_rsp_credit_i && held_q == RSP_CREDIT_MAX
                   |=> response_ingress_credit_overflow_o);

  // tags and the error queue
  logic port_snoop;

  assign port_snoop = pool_host_rsp_valid_o && snoop_opcode(pool_host_rsp_opcode_o);

  a_release_with_response :
  assert property (pool_host_rsp_valid_o && !port_snoop |->
      response_ingress_release_o.valid && response_ingress_release_o.tag == pool_host_rsp_tag_o);
  a_snoop_releases_no_tag :
  assert property (port_snoop |-> !response_ingress_release_o.valid);

  // snoops at the port
  a_snoop_sent_at_port :
  assert property (response_ingress_snoop_o.valid == port_snoop);
  a_snoop_sent_fields :
  assert property (port_snoop |->
      {response_ingress_snoop_o.channel, response_ingress_snoop_o.entry} ==
      pool_host_rsp_snoop_id_o);
  a_response_snoop_fields_zero :
  assert property (pool_host_rsp_valid_o && !port_snoop |->
      pool_host_rsp_line_o == '0 && pool_host_rsp_snoop_id_o == '0);
  a_snoop_not_counted :
  assert property (response_regs_event_o.response == (pool_host_rsp_valid_o && !port_snoop));
  a_snoop_never_error :
  assert property (port_snoop |-> !response_regs_event_o.error);
  a_error_pop_valid :
  assert property (response_ingress_error_pop_o |-> ingress_error_valid);

  // A tag is answered from its staging push or error pop to its release, once at a time, so a
  // request is never answered twice.
  logic [TAGS-1:0] answering_q;
  logic [TAGS-1:0] answer_set;
  logic [NUM_CHANNELS-1:0] push_fresh;
  logic push_apart;

  always_comb begin
    answer_set = '0;
    push_apart = 1'b1;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      push_fresh[c] = !stage_push[c] || snoop_opcode(tracker_response_i[c].opcode) ||
          !answering_q[tracker_response_i[c].tag];
      if (stage_push[c] && !snoop_opcode(tracker_response_i[c].opcode)) begin
        if (answer_set[tracker_response_i[c].tag]) push_apart = 1'b0;
        answer_set[tracker_response_i[c].tag] = 1'b1;
      end
    end
    if (response_ingress_error_pop_o) begin
      if (answer_set[ingress_error_tag]) push_apart = 1'b0;
      answer_set[ingress_error_tag] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answering_q <= '0;
    end else begin
      answering_q <= (answering_q & ~(response_ingress_release_o.valid ?
          (TAGS'(1) << response_ingress_release_o.tag) : '0)) | answer_set;
    end
  end

  a_push_tag_unique :
  assert property (&push_fresh);
  a_answer_apart :
  assert property (push_apart);
  a_error_tag_unique :
  assert property (response_ingress_error_pop_o |-> !answering_q[ingress_error_tag]);
  a_release_answering :
  assert property (response_ingress_release_o.valid |->
      answering_q[response_ingress_release_o.tag]);

  // Each channel's staged items are kept in push order. An item popped with a send leaves the
  // port in the next cycle unless the host has just become fatal, so a snoop leaves once with
  // the fields it was staged with and a response with its tag.
  typedef struct packed {
    logic                    snoop;
    rsp_opcode_e             opcode;
    logic [TAG_W-1:0]        tag;
    logic [HOST_LINE_W-1:0]  line;
    logic [TRACKER_ID_W-1:0] entry;
    snoop_answer_t           answer;
  } staged_item_t;

  localparam int unsigned ITEMS = STAGING_DEPTH + 1;

  staged_item_t [NUM_CHANNELS-1:0] popped_item;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_items
    staged_item_t items_q[ITEMS];
    int unsigned count_q;
    int unsigned kept;
    logic popping;
    staged_item_t pushed_item;

    assign pushed_item = '{
        snoop: snoop_opcode(tracker_response_i[c].opcode),
        opcode: tracker_response_i[c].opcode,
        tag: tracker_response_i[c].tag,
        line: tracker_response_i[c].line,
        entry: tracker_response_i[c].snoop_entry,
        answer: tracker_response_i[c].answer
    };
    assign popped_item[c] = items_q[0];
    assign popping = stage_pop[c] && (count_q != 0);
    assign kept = count_q - 32'(popping);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= 0;
      end else begin
        if (popping) begin
          for (int unsigned i = 0; i + 1 < ITEMS; i++) items_q[i] <= items_q[i+1];
        end
        if (stage_push[c] && (kept < ITEMS)) items_q[kept] <= pushed_item;
        count_q <= kept + 32'(stage_push[c]);
      end
    end
  end

  // the item moving to the port register
  logic moved_q;
  logic moved_sent_q;
  logic [CHANNEL_ID_W-1:0] moved_channel_q;
  staged_item_t moved_item_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moved_q <= 1'b0;
      moved_sent_q <= 1'b0;
    end else begin
      moved_q <= |stage_pop;
      moved_sent_q <= send;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (stage_pop[c]) begin
          moved_channel_q <= CHANNEL_ID_W'(c);
          moved_item_q <= popped_item[c];
        end
      end
    end
  end

  a_staged_snoop_leaves :
  assert property (moved_q && moved_sent_q && moved_item_q.snoop && ingress_active_i |->
      port_snoop && (pool_host_rsp_opcode_o == moved_item_q.opcode) &&
      (pool_host_rsp_snoop_id_o == {moved_channel_q, moved_item_q.entry}) &&
      (pool_host_rsp_line_o == moved_item_q.line) &&
      (response_ingress_snoop_o.answer == moved_item_q.answer));
  a_staged_response_leaves :
  assert property (moved_q && moved_sent_q && !moved_item_q.snoop && ingress_active_i |->
      pool_host_rsp_valid_o && !port_snoop && (pool_host_rsp_tag_o == moved_item_q.tag));
  a_staged_snoop_dropped_fatal :
  assert property (moved_q && moved_item_q.snoop && !port_snoop |->
      ingress_fatal_i || $past(ingress_fatal_i));
  a_snoop_was_staged :
  assert property (port_snoop |-> moved_q && moved_sent_q && moved_item_q.snoop);

  // an overflow report always follows a credit pulse, also in the first cycle after reset
  a_overflow_after_pulse :
  assert property (response_ingress_credit_overflow_o |-> $past(host_pool_rsp_credit_i));

endmodule

bind edg_response_host edg_response_sva #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_response_sva (
    .clk                               (clk),
    .rst_n                             (rst_n),
    .stage_push                        (stage_push),
    .tracker_response_i                (tracker_response_i),
    .stage_pop                         (stage_pop),
    .response_tracker_credit_o         (response_tracker_credit_o),
    .ingress_error_valid               (ingress_response_error_i.valid),
    .ingress_error_tag                 (ingress_response_error_i.tag),
    .response_ingress_error_pop_o      (response_ingress_error_pop_o),
    .response_ingress_release_o        (response_ingress_release_o),
    .ingress_fatal_i                   (ingress_fatal_i),
    .ingress_active_i                  (ingress_active_i),
    .credit_q                          (credit_q),
    .credit_take                       (credit_take),
    .send                              (send),
    .host_pool_rsp_credit_i            (host_pool_rsp_credit_i),
    .pool_host_rsp_valid_o             (pool_host_rsp_valid_o),
    .pool_host_rsp_tag_o               (pool_host_rsp_tag_o),
    .response_ingress_credit_overflow_o(response_ingress_credit_overflow_o),
    .pool_host_rsp_opcode_o            (pool_host_rsp_opcode_o),
    .pool_host_rsp_line_o              (pool_host_rsp_line_o),
    .pool_host_rsp_snoop_id_o          (pool_host_rsp_snoop_id_o),
    .response_ingress_snoop_o          (response_ingress_snoop_o),
    .response_regs_event_o             (response_regs_event_o)
);
