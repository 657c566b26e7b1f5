module edg_snoop_link
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS    = 2,
    parameter  int unsigned NUM_CHANNELS = 2,
    parameter  int unsigned TRACKERS     = 4,
    localparam int unsigned ENTRY_W      = (TRACKERS > 1) ? $clog2(TRACKERS) : 1,
    localparam int unsigned LIVE_W       = 6,
    localparam int unsigned PORT_INDEX_W = $clog2(COMPLETE_PORTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // completions, snoops and answers of the channels
    input logic    [NUM_CHANNELS-1:0][COMPLETE_PORTS-1:0]                complete_push_i,
    input logic    [NUM_CHANNELS-1:0][COMPLETE_PORTS-1:0][  ENTRY_W-1:0] complete_entry_i,
    input logic    [NUM_CHANNELS-1:0][COMPLETE_PORTS-1:0][HOST_ID_W-1:0] complete_host_i,
    input snoop_t  [NUM_CHANNELS-1:0][     NUM_HOSTS-1:0]                snoop_push_i,
    input logic    [NUM_CHANNELS-1:0][     NUM_HOSTS-1:0]                answer_valid_i,
    input logic    [NUM_CHANNELS-1:0][     NUM_HOSTS-1:0][  ENTRY_W-1:0] answer_entry_i,
    input rdata_t  [NUM_CHANNELS-1:0]                                    buffer_data_i,
    input opcode_e [NUM_CHANNELS-1:0]                                    move_opcode_i,
    input error_e  [NUM_CHANNELS-1:0]                                    move_error_i,
    input logic    [NUM_CHANNELS-1:0][   HOST_LINE_W-1:0]                other_line_i,

    // hosts
    input logic            [NUM_HOSTS-1:0] fatal_i,
    input logic            [NUM_HOSTS-1:0] active_i,
    input logic            [NUM_HOSTS-1:0] host_credit_i,
    input logic            [NUM_HOSTS-1:0] tags_short_i,
    input error_response_t [NUM_HOSTS-1:0] error_head_i,
    input load_class_e     [NUM_HOSTS-1:0] load_class_i,
    input logic            [TIMEOUT_W-1:0] response_timeout_i,

    // watched item
    input logic                     watch_i,
    input logic                     watch_snoop_i,
    input logic [ PORT_INDEX_W-1:0] watch_port_i,
    input logic [ CHANNEL_ID_W-1:0] pick_channel_i,
    input logic [    HOST_ID_W-1:0] pick_host_i,
    input logic [  HOST_LINE_W-1:0] pick_line_i
);

  // Channel responses carry their channel in the top tag bit and the watch mark below it.
  // Error responses of the ingress carry bit 5, which no channel response does.
  localparam int unsigned TAG_CHANNEL = TAG_W - 1;
  localparam int unsigned TAG_MARK = TAG_W - 2;
  localparam int unsigned TAG_ERROR = TAG_W - 3;

  function automatic logic snoop_opcode(input logic [RSP_OPCODE_W-1:0] opcode);
    return (opcode == RSP_SNP_INV) || (opcode == RSP_SNP_DATA);
  endfunction

  // watched stream and the watched snoop's line, chosen in the reset cycle
  logic [CHANNEL_ID_W-1:0] watch_channel;
  logic [HOST_ID_W-1:0] watch_host;
  logic [HOST_LINE_W-1:0] watch_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_channel <= pick_channel_i;
      watch_host    <= pick_host_i;
      watch_line    <= pick_line_i;
    end
  end

  // watched item state
  logic watch_live_q;
  logic watch_is_snoop_q;
  logic watch_read_q;
  logic [ENTRY_W-1:0] watch_entry_q;
  snoop_e watch_kind_q;
  snoop_answer_t watch_answer_q;
  logic [LIVE_W-1:0] ahead_q;

  // channels: ready lists
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] room;
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] ready_held;
  logic [NUM_CHANNELS-1:0][ENTRY_W-1:0] move_index;
  logic [NUM_CHANNELS-1:0][TAG_W-1:0] move_tag;
  logic [NUM_CHANNELS-1:0][HOST_LINE_W-1:0] move_line;
  logic [NUM_CHANNELS-1:0] free_valid;
  logic [NUM_CHANNELS-1:0][ENTRY_W-1:0] free_entry;
  response_t [NUM_CHANNELS-1:0] response;
  logic [NUM_CHANNELS-1:0][HOST_ID_W-1:0] response_host;
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] credit;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    logic mark;

    assign mark = watch_live_q && !watch_is_snoop_q && !watch_read_q &&
        (watch_channel == CHANNEL_ID_W'(c)) && (move_index[c] == watch_entry_q);

    always_comb begin
      move_tag[c] = '0;
      move_tag[c][TAG_CHANNEL] = 1'(c);
      move_tag[c][TAG_MARK] = mark;
    end

    assign move_line[c] = (watch_live_q && watch_is_snoop_q &&
        (watch_channel == CHANNEL_ID_W'(c)) && (move_index[c] == watch_entry_q)) ?
        watch_line : other_line_i[c];

    // verilator lint_off PINCONNECTEMPTY
    edg_tracker_ready #(
        .NUM_HOSTS(NUM_HOSTS),
        .TRACKERS (TRACKERS)
    ) u_ready (
        .clk                         (clk),
        .rst_n                       (rst_n),
        .complete_ready_push_i       (complete_push_i[c]),
        .complete_ready_entry_i      (complete_entry_i[c]),
        .complete_ready_host_i       (complete_host_i[c]),
        .sequencer_ready_snoop_i     (snoop_push_i[c]),
        .ready_sequencer_snoop_room_o(room[c]),
        .ready_buffer_read_o         (),
        .ready_buffer_address_o      (),
        .buffer_ready_data_i         (buffer_data_i[c]),
        .move_entries_index_o        (move_index[c]),
        .entries_move_tag_i          (move_tag[c]),
        .entries_move_opcode_i       (move_opcode_i[c]),
        .entries_move_line_i         (move_line[c]),
        .complete_move_error_i       (move_error_i[c]),
        .move_entries_free_o         (free_valid[c]),
        .move_entries_free_entry_o   (free_entry[c]),
        .move_entries_free_host_o    (),
        .tracker_response_o          (response[c]),
        .tracker_response_host_o     (response_host[c]),
        .response_tracker_credit_i   (credit[c]),
        .ready_snoop_held_o          (ready_held[c]),
        .ingress_tracker_tags_short_i(tags_short_i)
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  // response return
  tag_release_t [NUM_HOSTS-1:0] release_tag;
  snoop_sent_t [NUM_HOSTS-1:0] snoop_sent;
  logic [NUM_HOSTS-1:0] staged_held;
  logic [NUM_HOSTS-1:0] rsp_valid;
  logic [NUM_HOSTS-1:0][RSP_OPCODE_W-1:0] rsp_opcode;
  logic [NUM_HOSTS-1:0][TAG_W-1:0] rsp_tag;
  logic [NUM_HOSTS-1:0][HOST_LINE_W-1:0] rsp_line;
  logic [NUM_HOSTS-1:0][SNOOP_ID_W-1:0] rsp_snoop_id;

  // verilator lint_off PINCONNECTEMPTY
  edg_response #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .COHERENT    (1'b1)
  ) u_response (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .tracker_response_i                (response),
      .tracker_response_host_i           (response_host),
      .response_tracker_credit_o         (credit),
      .ingress_response_error_i          (error_head_i),
      .response_ingress_error_pop_o      (),
      .response_ingress_release_o        (release_tag),
      .ingress_fatal_i                   (fatal_i),
      .ingress_active_i                  (active_i),
      .response_ingress_credit_overflow_o(),
      .response_ingress_timeout_o        (),
      .response_ingress_snoop_o          (snoop_sent),
      .response_ingress_snoop_held_o     (staged_held),
      .qos_response_load_class_i         (load_class_i),
      .regs_response_timeout_i           (response_timeout_i),
      .host_pool_rsp_credit_i            (host_credit_i),
      .pool_host_rsp_valid_o             (rsp_valid),
      .pool_host_rsp_opcode_o            (rsp_opcode),
      .pool_host_rsp_tag_o               (rsp_tag),
      .pool_host_rsp_data_o              (),
      .pool_host_rsp_poison_o            (),
      .pool_host_rsp_error_o             (),
      .pool_host_rsp_line_o              (rsp_line),
      .pool_host_rsp_snoop_id_o          (rsp_snoop_id),
      .pool_host_rsp_load_class_o        (),
      .response_regs_event_o             (),
      .response_regs_snoops_o            ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // events per (channel, host) stream
  logic [NUM_HOSTS-1:0] port_snoop;
  logic [NUM_HOSTS-1:0][CHANNEL_ID_W-1:0] port_channel;
  logic [NUM_HOSTS-1:0][TRACKER_ID_W-1:0] port_entry;
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0][PORT_INDEX_W-1:0] responses_ready;
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] leave;
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] leave_snoop;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_port
    assign port_snoop[h] = rsp_valid[h] && snoop_opcode(rsp_opcode[h]);
    assign port_channel[h] = rsp_snoop_id[h][SNOOP_ID_W-1-:CHANNEL_ID_W];
    assign port_entry[h] = rsp_snoop_id[h][TRACKER_ID_W-1:0];
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        responses_ready[c][h] = '0;
        for (int unsigned p = 0; p < COMPLETE_PORTS; p++) begin
          if (complete_push_i[c][p] && (complete_host_i[c][p] == HOST_ID_W'(h))) begin
            responses_ready[c][h] = responses_ready[c][h] + 1'b1;
          end
        end
        leave_snoop[c][h] = port_snoop[h] && (port_channel[h] == CHANNEL_ID_W'(c));
        leave[c][h] = leave_snoop[c][h] || (rsp_valid[h] && !snoop_opcode(rsp_opcode[h]) &&
            !rsp_tag[h][TAG_ERROR] && (rsp_tag[h][TAG_CHANNEL] == 1'(c)));
      end
    end
  end

  // Items ready and not yet at the port. A fatal host drops all of them before its restart,
  // so the count starts again from zero.
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0][LIVE_W-1:0] live_q;

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        if (!rst_n || fatal_i[h]) live_q[c][h] <= '0;
        else live_q[c][h] <= live_q[c][h] + LIVE_W'(responses_ready[c][h]) +
            LIVE_W'(snoop_push_i[c][h].valid) - LIVE_W'(leave[c][h]);
      end
    end
  end

  // snoops pushed and not answered or counted, and snoops sent and not answered or counted
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0][TRACKERS-1:0] pushed_q;
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0][TRACKERS-1:0] sent_q;
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0][TRACKERS-1:0] answered;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        for (int unsigned e = 0; e < TRACKERS; e++) begin
          answered[c][h][e] = answer_valid_i[c][h] && (answer_entry_i[c][h] == ENTRY_W'(e)) &&
              sent_q[c][h][e];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        for (int unsigned e = 0; e < TRACKERS; e++) begin
          if (!rst_n || fatal_i[h]) begin
            pushed_q[c][h][e] <= 1'b0;
            sent_q[c][h][e]   <= 1'b0;
          end else begin
            if (answered[c][h][e]) begin
              pushed_q[c][h][e] <= 1'b0;
              sent_q[c][h][e]   <= 1'b0;
            end
            if (leave_snoop[c][h] && (port_entry[h] == TRACKER_ID_W'(e))) sent_q[c][h][e] <= 1'b1;
            if (snoop_push_i[c][h].valid && (snoop_push_i[c][h].entry == TRACKER_ID_W'(e))) begin
              pushed_q[c][h][e] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // entries in a ready list, from their completion to their move
  logic [NUM_CHANNELS-1:0][TRACKERS-1:0] listed_q;

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      for (int unsigned e = 0; e < TRACKERS; e++) begin
        if (!rst_n) begin
          listed_q[c][e] <= 1'b0;
        end else begin
          if (free_valid[c] && (free_entry[c] == ENTRY_W'(e))) listed_q[c][e] <= 1'b0;
          for (int unsigned p = 0; p < COMPLETE_PORTS; p++) begin
            if (complete_push_i[c][p] && (complete_entry_i[c][p] == ENTRY_W'(e))) begin
              listed_q[c][e] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // responses per host until their tag is released, which a restart waits for
  logic [NUM_HOSTS-1:0][LIVE_W-1:0] answering_q;
  logic [NUM_HOSTS-1:0][LIVE_W-1:0] host_ready;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      host_ready[h] = '0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        host_ready[h] = host_ready[h] + LIVE_W'(responses_ready[c][h]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (!rst_n) answering_q[h] <= '0;
      else answering_q[h] <= answering_q[h] + host_ready[h] -
          LIVE_W'(release_tag[h].valid && !release_tag[h].tag[TAG_ERROR]);
    end
  end

  // Snoops held from the fatal cycle on, with the walk taken as done at once, which lets a
  // restart come no later than the ingress allows.
  logic [NUM_HOSTS-1:0] held;
  logic [NUM_HOSTS-1:0] fatal_q;
  logic [NUM_HOSTS-1:0] active_q;
  logic [NUM_HOSTS-1:0] clearing;
  logic [NUM_HOSTS-1:0] clearing_held_q;
  logic [NUM_HOSTS-1:0] restart_allowed_q;

  always_comb begin
    held = staged_held;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) held = held | ready_held[c];
  end

  assign clearing = (fatal_i & ~fatal_q) | clearing_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fatal_q           <= '0;
      active_q          <= '0;
      clearing_held_q   <= '0;
      restart_allowed_q <= '0;
    end else begin
      fatal_q         <= fatal_i;
      active_q        <= active_i;
      clearing_held_q <= clearing & held;
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        restart_allowed_q[h] <= !clearing[h] && (answering_q[h] == '0) && (host_ready[h] == '0);
      end
    end
  end

  // interface of the cut
  always_comb begin
    if (rst_n) begin
      assume (32'(watch_channel) < NUM_CHANNELS);
      assume (32'(watch_host) < NUM_HOSTS);
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        // a host is active only while it is not fatal and stops being active only by becoming
        // fatal, and its restart waits for every tag and every held snoop
        assume (!(active_i[h] && fatal_i[h]));
        assume (!(active_q[h] && !active_i[h]) || fatal_i[h]);
        assume (!(fatal_q[h] && !fatal_i[h]) || restart_allowed_q[h]);
        assume (error_head_i[h].tag[TAG_ERROR]);
      end
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        for (int unsigned p = 0; p < COMPLETE_PORTS; p++) begin
          // an entry completes once per grant, into one list
          assume (!complete_push_i[c][p] || (32'(complete_host_i[c][p]) < NUM_HOSTS));
          assume (!complete_push_i[c][p] || !listed_q[c][complete_entry_i[c][p]]);
          for (int unsigned q = 0; q < p; q++) begin
            assume (!(complete_push_i[c][p] && complete_push_i[c][q] &&
                      (complete_entry_i[c][p] == complete_entry_i[c][q])));
          end
        end
        for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
          // the tracker pushes a snoop with room, to a live host, once until it is answered
          // or counted
          if (snoop_push_i[c][h].valid) begin
            assume (32'(snoop_push_i[c][h].entry) < TRACKERS);
            assume (room[c][h] && !fatal_i[h]);
            assume (snoop_push_i[c][h].kind != SNOOP_NONE);
            assume (!pushed_q[c][h][ENTRY_W'(snoop_push_i[c][h].entry)]);
          end
        end
      end
    end
  end

  // watch one item of the stream as it becomes ready, with the items ahead of it
  logic [NUM_CHANNELS-1:0][COMPLETE_PORTS-1:0] in_stream;
  logic [LIVE_W-1:0] ahead_at_watch;
  logic watch_start;
  logic watch_leave;
  logic watch_ends;
  logic watch_marked;
  logic [CHANNEL_ID_W-1:0] wc;
  logic [HOST_ID_W-1:0] wh;

  assign wc = watch_channel;
  assign wh = watch_host;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      for (int unsigned p = 0; p < COMPLETE_PORTS; p++) begin
        in_stream[c][p] = complete_push_i[c][p] && (complete_host_i[c][p] == wh);
      end
    end
    ahead_at_watch = live_q[wc][wh] - LIVE_W'(leave[wc][wh]);
    for (int unsigned p = 0; p < COMPLETE_PORTS; p++) begin
      if (in_stream[wc][p] && (watch_snoop_i || (PORT_INDEX_W'(p) < watch_port_i))) begin
        ahead_at_watch = ahead_at_watch + 1'b1;
      end
    end
  end

  assign watch_start = rst_n && watch_i && !watch_live_q && !fatal_i[wh] &&
      (watch_snoop_i ? snoop_push_i[wc][wh].valid :
                     ((32'(watch_port_i) < COMPLETE_PORTS) && in_stream[wc][watch_port_i]));
  assign watch_leave = watch_live_q && leave[wc][wh];
  assign watch_ends = watch_leave && (ahead_q == '0);
  assign watch_marked = rsp_valid[wh] && !snoop_opcode(rsp_opcode[wh]) &&
      !rsp_tag[wh][TAG_ERROR] && rsp_tag[wh][TAG_MARK];

  always_ff @(posedge clk) begin
    if (!rst_n || (watch_live_q && fatal_i[wh]) || watch_ends) begin
      watch_live_q <= 1'b0;
    end else if (watch_start) begin
      watch_live_q     <= 1'b1;
      watch_is_snoop_q <= watch_snoop_i;
      watch_read_q     <= 1'b0;
      watch_entry_q    <= watch_snoop_i ? ENTRY_W'(snoop_push_i[wc][wh].entry) :
          complete_entry_i[wc][watch_port_i];
      watch_kind_q     <= snoop_push_i[wc][wh].kind;
      watch_answer_q   <= snoop_push_i[wc][wh].answer;
      ahead_q          <= ahead_at_watch;
    end else if (watch_live_q) begin
      if (watch_leave) ahead_q <= ahead_q - 1'b1;
      if (free_valid[wc] && (free_entry[wc] == watch_entry_q)) watch_read_q <= 1'b1;
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_check
    logic [ENTRY_W-1:0] entry;

    assign entry = ENTRY_W'(port_entry[h]);

    always_comb begin
      if (rst_n) begin
        // a snoop leaves the port once per push, to a host that has not been fatal since
        a_snoop_pushed : assert (!port_snoop[h] || ((32'(port_channel[h]) < NUM_CHANNELS) &&
                                 (32'(port_entry[h]) < TRACKERS) &&
                                 pushed_q[port_channel[h]][h][entry] &&
                                 !sent_q[port_channel[h]][h][entry]));
        a_snoop_reported : assert (snoop_sent[h].valid == port_snoop[h]);
        a_snoop_id_reported : assert (!port_snoop[h] ||
                                      ({snoop_sent[h].channel, snoop_sent[h].entry} ==
                                       rsp_snoop_id[h]));
      end
    end

    // nothing leaves a stream that was not made ready
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_stream
      always_comb begin
        if (rst_n) a_leave_ready : assert (!leave[c][h] || (live_q[c][h] != '0));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // the watched item leaves after every item ahead of it and before every later one
      a_watch_order : assert (!watch_ends || (watch_is_snoop_q ? port_snoop[wh] : watch_marked));
      a_watch_mark : assert (!watch_marked || watch_ends);
      a_watch_snoop : assert (!(watch_ends && watch_is_snoop_q) ||
                              ((rsp_opcode[wh] == ((watch_kind_q == SNOOP_DATA) ?
                                                   RSP_SNP_DATA : RSP_SNP_INV)) &&
                               (rsp_snoop_id[wh] == {wc, TRACKER_ID_W'(watch_entry_q)}) &&
                               (rsp_line[wh] == watch_line) &&
                               (snoop_sent[wh].answer == watch_answer_q)));
    end
  end

  // reached: a snoop watched behind a response leaves, a watched response leaves, a watched
  // snoop is dropped
  logic behind_q;

  always_ff @(posedge clk) begin
    if (watch_start) behind_q <= ahead_at_watch != '0;
  end

  always_comb begin
    if (rst_n) begin
      c_watch_snoop : cover (watch_ends && watch_is_snoop_q && behind_q);
      c_watch_response : cover (watch_ends && !watch_is_snoop_q && behind_q);
      c_snoop_dropped : cover (fatal_i[wh] && !fatal_q[wh] && watch_live_q && watch_is_snoop_q);
    end
  end

endmodule
