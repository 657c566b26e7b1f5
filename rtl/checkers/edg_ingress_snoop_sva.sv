module edg_ingress_snoop_sva
  import edg_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned TRACKERS = 192,
    parameter int unsigned SNOOP_COUNT_W = 10
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       flush_i,
    input logic                                       set,
    input logic                                       clear,
    input logic [CHANNEL_ID_W-1:0]                    set_channel,
    input logic [TRACKER_ID_W-1:0]                    set_entry,
    input logic [CHANNEL_ID_W-1:0]                    clear_channel,
    input logic [TRACKER_ID_W-1:0]                    clear_entry,
    input logic [NUM_CHANNELS-1:0][     TRACKERS-1:0] outstanding_q,
    input logic [             1:0][SNOOP_COUNT_W-1:0] count_q,
    input logic                                       boundary,
    input logic                                       timeout_o
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // set and clear never meet on one snoop
  a_set_clear_apart :
  assert property (set && clear |-> (set_channel != clear_channel) || (set_entry != clear_entry));
  a_set_free :
  assert property (set |-> !outstanding_q[set_channel][set_entry]);
  a_clear_outstanding :
  assert property (clear |-> outstanding_q[clear_channel][clear_entry]);
  a_set_in_range :
  assert property (set |-> (32'(set_channel) < NUM_CHANNELS) && (32'(set_entry) < TRACKERS));

  // the two period counts hold every outstanding snoop
  a_counts :
  assert property (32'(count_q[0]) + 32'(count_q[1]) == $countones(outstanding_q));
  a_flush_empties :
  assert property (flush_i |=> outstanding_q == '0);
  a_timeout_at_boundary :
  assert property (timeout_o |-> $past(boundary));

endmodule

bind edg_ingress_snoop edg_ingress_snoop_sva #(
    .NUM_CHANNELS (NUM_CHANNELS),
    .TRACKERS     (TRACKERS),
    .SNOOP_COUNT_W(SNOOP_COUNT_W)
) u_ingress_snoop_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush_i      (flush_i),
    .set          (set),
    .clear        (clear),
    .set_channel  (set_i.channel),
    .set_entry    (set_i.entry),
    .clear_channel(channel_i1),
    .clear_entry  (entry_i1),
    .outstanding_q(outstanding_q),
    .count_q      (count_q),
    .boundary     (boundary),
    .timeout_o    (timeout_o)
);

module edg_ingress_answer_sva
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = 4,
    parameter  int unsigned TRACKERS     = 192,
    parameter  bit          COHERENT     = 1'b1,
    localparam int unsigned SNOOPS       = NUM_CHANNELS * TRACKERS,
    localparam int unsigned INDEX_W      = (SNOOPS > 1) ? $clog2(SNOOPS) : 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  active_q,
    input logic                  fatal_q,
    input fatal_e                cause_q,
    input logic                  host_pool_req_valid_i,
    input logic [  OPCODE_W-1:0] host_pool_req_opcode_i,
    input logic [SNOOP_ID_W-1:0] host_pool_req_snoop_id_i,
    input snoop_sent_t           response_ingress_snoop_i,
    input answer_t               ingress_tracker_answer_o
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic in_range(input logic [SNOOP_ID_W-1:0] id);
    return (32'(id[SNOOP_ID_W-1-:CHANNEL_ID_W]) < NUM_CHANNELS) &&
        (32'(id[TRACKER_ID_W-1:0]) < TRACKERS);
  endfunction

  function automatic logic [INDEX_W-1:0] index_of(input logic [SNOOP_ID_W-1:0] id);
    return INDEX_W'(32'(id[SNOOP_ID_W-1-:CHANNEL_ID_W]) * TRACKERS + 32'(id[TRACKER_ID_W-1:0]));
  endfunction

  // the pool's view of each snoop ID at the port
  logic [SNOOP_ID_W-1:0] send_id;
  logic [SNOOP_ID_W-1:0] deliver_id;
  logic send;
  logic answer_at_port;
  logic [SNOOPS-1:0] awaited_q;
  logic [SNOOPS-1:0] outstanding_q;
  logic [SNOOPS-1:0] expects_data_q;

  assign send_id = {response_ingress_snoop_i.channel, response_ingress_snoop_i.entry};
  assign deliver_id = {ingress_tracker_answer_o.channel, ingress_tracker_answer_o.entry};
  assign send = COHERENT && response_ingress_snoop_i.valid && in_range(send_id);
  assign answer_at_port = host_pool_req_valid_i && active_q && opcode_answer(host_pool_req_opcode_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaited_q     <= '0;
      outstanding_q <= '0;
    end else if (fatal_q) begin
      awaited_q     <= '0;
      outstanding_q <= '0;
    end else begin
      if (ingress_tracker_answer_o.valid && in_range(deliver_id)) begin
        awaited_q[index_of(deliver_id)] <= 1'b0;
      end
      if (answer_at_port && in_range(host_pool_req_snoop_id_i)) begin
        outstanding_q[index_of(host_pool_req_snoop_id_i)] <= 1'b0;
      end
      if (send) begin
        awaited_q[index_of(send_id)]     <= 1'b1;
        outstanding_q[index_of(send_id)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send) expects_data_q[index_of(send_id)] <= response_ingress_snoop_i.answer.expects_data;
  end

  // what the port knew of the answer's snoop when the answer was at the port
  logic i1_answer_q;
  logic i1_data_q;
  logic i1_outstanding_q;
  logic i1_expects_data_q;
  logic [SNOOP_ID_W-1:0] i1_id_q;
  logic i1_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) i1_answer_q <= 1'b0;
    else i1_answer_q <= answer_at_port;
  end

  always_ff @(posedge clk) begin
    i1_data_q <= host_pool_req_opcode_i == OPCODE_W'(OP_SNP_DATA_ACK);
    i1_outstanding_q <= in_range(host_pool_req_snoop_id_i) &&
        outstanding_q[index_of(host_pool_req_snoop_id_i)];
    i1_expects_data_q <= in_range(host_pool_req_snoop_id_i) &&
        expects_data_q[index_of(host_pool_req_snoop_id_i)];
    i1_id_q <= host_pool_req_snoop_id_i;
  end

  assign i1_live = i1_answer_q && !fatal_q;

  // an answer naming no outstanding snoop is cause 8, one of the wrong kind cause 9
  a_answer_unexpected :
  assert property (i1_live && !i1_outstanding_q |=> fatal_q && cause_q == FATAL_UNEXPECTED_ANSWER);
  a_answer_wrong_kind :
  assert property (i1_live && i1_outstanding_q && (i1_data_q != i1_expects_data_q) |=>
      fatal_q && cause_q == FATAL_ANSWER_KIND);

  // the right answer is taken once, for the snoop that awaits it
  a_answer_taken :
  assert property (i1_live && i1_outstanding_q && (i1_data_q == i1_expects_data_q) |=>
      ingress_tracker_answer_o.valid && deliver_id == $past(i1_id_q) &&
      ingress_tracker_answer_o.data == $past(i1_data_q));
  a_answer_awaited :
  assert property (ingress_tracker_answer_o.valid |-> in_range(deliver_id) &&
      awaited_q[index_of(deliver_id)] &&
      ingress_tracker_answer_o.data == expects_data_q[index_of(deliver_id)]);

endmodule

bind edg_ingress edg_ingress_answer_sva #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .TRACKERS    (TRACKERS),
    .COHERENT    (COHERENT)
) u_ingress_answer_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .active_q                (active_q),
    .fatal_q                 (fatal_q),
    .cause_q                 (cause_q),
    .host_pool_req_valid_i   (host_pool_req_valid_i),
    .host_pool_req_opcode_i  (host_pool_req_opcode_i),
    .host_pool_req_snoop_id_i(host_pool_req_snoop_id_i),
    .response_ingress_snoop_i(response_ingress_snoop_i),
    .ingress_tracker_answer_o(ingress_tracker_answer_o)
);
