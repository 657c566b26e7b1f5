module edg_tracker_slots
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned TRACKERS  = 192
) (
    input logic clk,
    input logic rst_n,

    // commits granted and planned, and the owner that each entry's plan named
    input logic [ TRACKERS-1:0] sequencer_slots_grant_i,
    input logic [ TRACKERS-1:0] sequencer_slots_plan_i,
    input logic                 sequencer_slots_plan_need_i,
    input logic [HOST_ID_W-1:0] sequencer_slots_plan_owner_i,
    input logic [HOST_ID_W-1:0] sequencer_slots_owner_i     [TRACKERS],

    // entries whose slot leaves in this cycle
    input logic [TRACKERS-1:0] sequencer_slots_release_i,

    // per entry: waiting for a slot, holding one, and which
    output logic [TRACKERS-1:0] slots_sequencer_wait_o,
    output logic [TRACKERS-1:0] slots_sequencer_held_o,
    output logic [TRACKERS-1:0] slots_sequencer_index_o
);

  localparam int unsigned TICKET_W = TRACKER_COUNT_W;

  typedef logic [TRACKERS-1:0] entry_vector_t;

  entry_vector_t wait_q;
  entry_vector_t held_q;
  entry_vector_t index_q;
  logic [TICKET_W-1:0] ticket_q[TRACKERS];

  // Slots are given in commit order. Each plan that needs a slot draws the next ticket of its
  // owner, and the owner serves its tickets in turn while one of its two slots is free.
  logic [NUM_HOSTS-1:0][TICKET_W-1:0] ticket_next_q;
  logic [NUM_HOSTS-1:0][TICKET_W-1:0] ticket_serve_q;
  logic [NUM_HOSTS-1:0][OWNER_SLOTS-1:0] busy_q;
  logic [NUM_HOSTS-1:0][OWNER_SLOTS-1:0] release_slot;
  logic [NUM_HOSTS-1:0] free;
  logic [NUM_HOSTS-1:0] pick;
  logic [NUM_HOSTS-1:0] granted;
  logic [NUM_HOSTS-1:0] plan_granted;
  entry_vector_t [NUM_HOSTS-1:0] grant_hit;
  entry_vector_t release_hit;
  logic plan_grant;
  logic plan_index;

  assign release_hit = held_q & sequencer_slots_release_i;

  // A plan whose ticket is the next to be served takes a free slot at once. The snoops read only
  // the registered slots, so this keeps a commit without a wait from losing a cycle. No entry of
  // the owner waits then, so no other grant of the owner falls in the same cycle.
  assign plan_grant = plan_granted != '0;
  assign plan_index = (plan_granted & pick) != '0;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    localparam int unsigned HOST = h;

    assign free[h] = !(&busy_q[h]);
    assign pick[h] = busy_q[h][0];

    always_comb begin
      for (int unsigned e = 0; e < TRACKERS; e++) begin
        grant_hit[h][e] = free[h] && wait_q[e] &&
            (sequencer_slots_owner_i[e] == HOST_ID_W'(HOST)) && (ticket_q[e] == ticket_serve_q[h]);
      end
    end

    assign granted[h] = grant_hit[h] != '0;
    assign plan_granted[h] = sequencer_slots_plan_need_i && free[h] &&
        (sequencer_slots_plan_owner_i == HOST_ID_W'(HOST)) &&
        (ticket_next_q[h] == ticket_serve_q[h]);

    always_comb begin
      release_slot[h] = '0;
      for (int unsigned e = 0; e < TRACKERS; e++) begin
        if (release_hit[e] && sequencer_slots_owner_i[e] == HOST_ID_W'(HOST)) begin
          release_slot[h][index_q[e]] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ticket_next_q[h]  <= '0;
        ticket_serve_q[h] <= '0;
        busy_q[h]         <= '0;
      end else begin
        if (sequencer_slots_plan_need_i && sequencer_slots_plan_owner_i == HOST_ID_W'(HOST)) begin
          ticket_next_q[h] <= ticket_next_q[h] + 1'b1;
        end
        if (granted[h] || plan_granted[h]) ticket_serve_q[h] <= ticket_serve_q[h] + 1'b1;
        if (granted[h] || plan_granted[h] || release_slot[h] != '0) begin
          busy_q[h] <= (busy_q[h] & ~release_slot[h]) |
              (granted[h] || plan_granted[h] ? (OWNER_SLOTS'(1) << pick[h]) : '0);
        end
      end
    end
  end

  entry_vector_t grant_any;
  entry_vector_t grant_index;

  always_comb begin
    grant_any   = '0;
    grant_index = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      grant_any = grant_any | grant_hit[h];
      if (pick[h]) grant_index = grant_index | grant_hit[h];
    end
  end

  // entry state, a later event of the cycle taking precedence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q  <= '0;
      held_q  <= '0;
      index_q <= '0;
    end else begin
      for (int unsigned e = 0; e < TRACKERS; e++) begin
        if (sequencer_slots_grant_i[e]) begin
          wait_q[e] <= 1'b0;
          held_q[e] <= 1'b0;
        end
        if (sequencer_slots_plan_i[e]) begin
          wait_q[e] <= sequencer_slots_plan_need_i && !plan_grant;
          if (plan_grant) begin
            held_q[e]  <= 1'b1;
            index_q[e] <= plan_index;
          end
        end
        if (grant_any[e]) begin
          wait_q[e]  <= 1'b0;
          held_q[e]  <= 1'b1;
          index_q[e] <= grant_index[e];
        end
        if (release_hit[e]) held_q[e] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < TRACKERS; e++) begin
      if (sequencer_slots_plan_i[e]) ticket_q[e] <= ticket_next_q[sequencer_slots_plan_owner_i];
    end
  end

  assign slots_sequencer_wait_o = wait_q;
  assign slots_sequencer_held_o = held_q;
  assign slots_sequencer_index_o = index_q;

endmodule
