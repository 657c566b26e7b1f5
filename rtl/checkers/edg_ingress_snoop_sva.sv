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
