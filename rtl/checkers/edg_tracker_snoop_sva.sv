module edg_tracker_snoop_index_sva
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS = 8,
    parameter  int unsigned TRACKERS  = 192,
    localparam int unsigned ENTRY_W   = (TRACKERS > 1) ? $clog2(TRACKERS) : 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input filter_plan_t            filter_tracker_plan_i,
    input answer_t [NUM_HOSTS-1:0] ingress_tracker_answer_i
);

  default clocking @(posedge clk);
  endclocking
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // plan entry and owner
  a_plan_index :
  assert property (filter_tracker_plan_i.valid |->
      32'(filter_tracker_plan_i.entry[ENTRY_W-1:0]) < TRACKERS);
  a_plan_owner_index :
  assert property (filter_tracker_plan_i.valid && filter_tracker_plan_i.owner_valid |->
      32'(filter_tracker_plan_i.owner) < NUM_HOSTS);

  // answer entries
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    a_answer_index :
    assert property (ingress_tracker_answer_i[h].valid |->
        32'(ingress_tracker_answer_i[h].entry[ENTRY_W-1:0]) < TRACKERS);
  end

endmodule

bind edg_tracker_snoop edg_tracker_snoop_index_sva #(
    .NUM_HOSTS(NUM_HOSTS),
    .TRACKERS (TRACKERS)
) u_tracker_snoop_index_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .filter_tracker_plan_i   (filter_tracker_plan_i),
    .ingress_tracker_answer_i(ingress_tracker_answer_i)
);
