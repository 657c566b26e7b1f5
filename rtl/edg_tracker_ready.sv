module edg_tracker_ready
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS = 8,
    parameter  int unsigned TRACKERS  = 192,
    localparam int unsigned ENTRY_W   = (TRACKERS > 1) ? $clog2(TRACKERS) : 1
) (
    input logic clk,
    input logic rst_n,

    // entries completed at memory, r side then b side
    input logic [1:0]                complete_ready_push_i,
    input logic [1:0][  ENTRY_W-1:0] complete_ready_entry_i,
    input logic [1:0][HOST_ID_W-1:0] complete_ready_host_i,

    // read-data buffer read port
    output logic                 ready_buffer_read_o,
    output logic   [ENTRY_W-1:0] ready_buffer_address_o,
    input  rdata_t               buffer_ready_data_i,

    // entry fields and status of the moved entry
    output logic    [ENTRY_W-1:0] move_entries_index_o,
    input  logic    [  TAG_W-1:0] entries_move_tag_i,
    input  opcode_e               entries_move_opcode_i,
    input  error_e                complete_move_error_i,

    // entry release
    output logic                 move_entries_free_o,
    output logic [  ENTRY_W-1:0] move_entries_free_entry_o,
    output logic [HOST_ID_W-1:0] move_entries_free_host_o,

    // staging queues
    output response_t                 tracker_response_o,
    output logic      [HOST_ID_W-1:0] tracker_response_host_o,
    input  logic      [NUM_HOSTS-1:0] response_tracker_credit_i
);

  localparam int unsigned SIDE_R = 0;
  localparam int unsigned SIDE_B = 1;
  localparam int unsigned STAGING_CREDIT_W = $clog2(STAGING_DEPTH + 1);

  // Lists linked through the entries. The second entry of each list is held
  // in its own register, so a pop loads the head without reading the links
  // behind the host pick.
  logic [ENTRY_W-1:0] next_q[TRACKERS];
  logic [NUM_HOSTS-1:0][ENTRY_W-1:0] head_q;
  logic [NUM_HOSTS-1:0][ENTRY_W-1:0] second_q;
  logic [NUM_HOSTS-1:0][ENTRY_W-1:0] tail_q;
  logic [NUM_HOSTS-1:0] listed_q;
  logic [NUM_HOSTS-1:0] deep_q;

  // host pick
  logic [NUM_HOSTS-1:0][STAGING_CREDIT_W-1:0] credit_q;
  logic [NUM_HOSTS-1:0] credit_nonzero_q;
  logic [NUM_HOSTS-1:0] pick_request;
  logic [NUM_HOSTS-1:0] pick_grant;
  logic pick_valid;
  logic [ENTRY_W-1:0] pick_entry;
  logic [HOST_ID_W-1:0] pick_host;

  // A credit pulse is usable in the cycle it arrives, which shortens the
  // staging loop by one cycle.
  assign pick_request = listed_q & (credit_nonzero_q | response_tracker_credit_i);

  edg_rr_arbiter #(
      .WIDTH(NUM_HOSTS)
  ) u_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .request_i    (pick_request),
      .advance_i    (1'b1),
      .grant_o      (pick_grant),
      .grant_valid_o(pick_valid)
  );

  always_comb begin
    pick_entry = '0;
    pick_host  = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (pick_grant[h]) begin
        pick_entry = pick_entry | head_q[h];
        pick_host  = pick_host | HOST_ID_W'(h);
      end
    end
  end

  // credits
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_credit
    logic [STAGING_CREDIT_W-1:0] credit_d;

    assign credit_d = credit_q[h] + STAGING_CREDIT_W'(response_tracker_credit_i[h]) -
        STAGING_CREDIT_W'(pick_grant[h]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q[h] <= STAGING_CREDIT_W'(STAGING_DEPTH);
        credit_nonzero_q[h] <= 1'b1;
      end else if (pick_grant[h] || response_tracker_credit_i[h]) begin
        credit_q[h] <= credit_d;
        credit_nonzero_q[h] <= (credit_d != '0);
      end
    end
  end

  // list update: pop the picked head, then append up to two entries
  logic [NUM_HOSTS-1:0] host_push_r;
  logic [NUM_HOSTS-1:0] host_push_b;
  logic [NUM_HOSTS-1:0] host_pop;
  logic [NUM_HOSTS-1:0] host_keeps;
  logic [1:0] link_write;
  logic [1:0][ENTRY_W-1:0] link_address;
  logic [1:0][ENTRY_W-1:0] link_data;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_list
    localparam int unsigned HOST = h;

    logic [ENTRY_W-1:0] first_entry;
    logic [ENTRY_W-1:0] last_entry;
    logic appended;
    logic appended_both;
    logic [ENTRY_W-1:0] third_entry;
    logic third_valid;
    logic [ENTRY_W-1:0] kept_first;
    logic kept_first_valid;
    logic [ENTRY_W-1:0] kept_second;
    logic kept_second_valid;

    assign host_push_r[h] = complete_ready_push_i[SIDE_R] &&
        (complete_ready_host_i[SIDE_R] == HOST_ID_W'(HOST));
    assign host_push_b[h] = complete_ready_push_i[SIDE_B] &&
        (complete_ready_host_i[SIDE_B] == HOST_ID_W'(HOST));
    assign host_pop[h] = pick_grant[h];
    assign appended = host_push_r[h] || host_push_b[h];
    assign appended_both = host_push_r[h] && host_push_b[h];
    assign first_entry = host_push_r[h] ? complete_ready_entry_i[SIDE_R] :
        complete_ready_entry_i[SIDE_B];
    assign last_entry = host_push_b[h] ? complete_ready_entry_i[SIDE_B] :
        complete_ready_entry_i[SIDE_R];

    // The third entry is read from the second register alone, so this read
    // runs beside the host pick. A link written this cycle behind the tail is
    // never needed here, because the third entry then does not exist.
    assign third_entry = next_q[second_q[h]];
    assign third_valid = deep_q[h] && (second_q[h] != tail_q[h]);

    // first two entries that stay after the pop
    always_comb begin
      if (host_pop[h]) begin
        kept_first = second_q[h];
        kept_first_valid = deep_q[h];
        kept_second = third_entry;
        kept_second_valid = third_valid;
      end else begin
        kept_first = head_q[h];
        kept_first_valid = listed_q[h];
        kept_second = second_q[h];
        kept_second_valid = deep_q[h];
      end
    end

    assign host_keeps[h] = kept_first_valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        listed_q[h] <= 1'b0;
        deep_q[h]   <= 1'b0;
      end else if (appended || host_pop[h]) begin
        listed_q[h] <= appended || kept_first_valid;
        deep_q[h]   <= kept_second_valid || (kept_first_valid && appended) || appended_both;
      end
    end

    always_ff @(posedge clk) begin
      if (appended) tail_q[h] <= last_entry;
      if (appended || host_pop[h]) begin
        head_q[h] <= kept_first_valid ? kept_first : first_entry;
        if (kept_first_valid) second_q[h] <= kept_second_valid ? kept_second : first_entry;
        else second_q[h] <= last_entry;
      end
    end
  end

  // Two links at most per cycle: the r push behind its list tail, and the
  // b push behind the r push when both go to one host, else behind its tail.
  logic [ENTRY_W-1:0] tail_r;
  logic [ENTRY_W-1:0] tail_b;

  always_comb begin
    tail_r = '0;
    tail_b = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (host_push_r[h]) tail_r = tail_r | tail_q[h];
      if (host_push_b[h]) tail_b = tail_b | tail_q[h];
    end
  end

  always_comb begin
    link_write[SIDE_R] = |(host_push_r & host_keeps);
    link_address[SIDE_R] = tail_r;
    link_data[SIDE_R] = complete_ready_entry_i[SIDE_R];
    if (|(host_push_r & host_push_b)) begin
      link_write[SIDE_B]   = 1'b1;
      link_address[SIDE_B] = complete_ready_entry_i[SIDE_R];
    end else begin
      link_write[SIDE_B]   = |(host_push_b & host_keeps);
      link_address[SIDE_B] = tail_b;
    end
    link_data[SIDE_B] = complete_ready_entry_i[SIDE_B];
  end

  always_ff @(posedge clk) begin
    for (int unsigned side = 0; side < 2; side++) begin
      if (link_write[side]) next_q[link_address[side]] <= link_data[side];
    end
  end

  // m1, buffer read and entry fields
  logic move1_valid_q;
  logic [ENTRY_W-1:0] move1_entry_q;
  logic [HOST_ID_W-1:0] move1_host_q;

  assign ready_buffer_read_o = pick_valid;
  assign ready_buffer_address_o = pick_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) move1_valid_q <= 1'b0;
    else move1_valid_q <= pick_valid;
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      move1_entry_q <= pick_entry;
      move1_host_q  <= pick_host;
    end
  end

  assign move_entries_index_o = move1_entry_q;
  assign move_entries_free_o = move1_valid_q;
  assign move_entries_free_entry_o = move1_entry_q;
  assign move_entries_free_host_o = move1_host_q;

  // m2, registered response
  logic response_valid_q;
  rsp_opcode_e response_opcode_q;
  logic [TAG_W-1:0] response_tag_q;
  error_e response_error_q;
  rdata_t response_data_q;
  logic [HOST_ID_W-1:0] response_host_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) response_valid_q <= 1'b0;
    else response_valid_q <= move1_valid_q;
  end

  always_ff @(posedge clk) begin
    if (move1_valid_q) begin
      response_host_q <= move1_host_q;
      response_tag_q <= entries_move_tag_i;
      response_error_q <= complete_move_error_i;
      response_data_q.data <= buffer_ready_data_i.data;
      response_data_q.poison <= 1'b0;
      if (complete_move_error_i != ERR_NONE) begin
        response_opcode_q <= RSP_ERR;
      end else if (entries_move_opcode_i == OP_RD) begin
        response_opcode_q <= RSP_DATA;
        response_data_q.poison <= buffer_ready_data_i.poison;
      end else begin
        response_opcode_q <= RSP_CMP;
      end
    end
  end

  assign tracker_response_o.valid = response_valid_q;
  assign tracker_response_o.opcode = response_opcode_q;
  assign tracker_response_o.tag = response_tag_q;
  assign tracker_response_o.error = response_error_q;
  assign tracker_response_o.poison = response_data_q.poison;
  assign tracker_response_o.data = response_data_q.data;
  assign tracker_response_host_o = response_host_q;

endmodule
