module tb_edg_response
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 2,
    parameter int unsigned NUM_CHANNELS = 2
);

  localparam int unsigned CYCLE_LIMIT = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;

  // test knobs
  int unsigned send_percent;
  int unsigned snoop_percent;
  int unsigned error_percent;
  int unsigned credit_percent;
  int unsigned credit_limit;
  int target_host;
  int target_channel;
  int unsigned extra_credits[NUM_HOSTS];
  logic [NUM_HOSTS-1:0] fatal;
  logic [NUM_HOSTS-1:0] active;
  logic [TIMEOUT_W-1:0] timeout;
  int unsigned responses_left;

  // dut ports
  response_t [NUM_CHANNELS-1:0] channel_response_q;
  logic [NUM_CHANNELS-1:0][HOST_ID_W-1:0] channel_host_q;
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] channel_credit;
  error_response_t [NUM_HOSTS-1:0] error_head_q;
  logic [NUM_HOSTS-1:0] error_pop;
  tag_release_t [NUM_HOSTS-1:0] release_tag;
  logic [NUM_HOSTS-1:0] credit_overflow;
  logic [NUM_HOSTS-1:0] response_timeout;
  load_class_e [NUM_HOSTS-1:0] load_class_q;
  logic [NUM_HOSTS-1:0] rsp_credit_q;
  logic [NUM_HOSTS-1:0] rsp_valid;
  logic [NUM_HOSTS-1:0][RSP_OPCODE_W-1:0] rsp_opcode;
  logic [NUM_HOSTS-1:0][TAG_W-1:0] rsp_tag;
  logic [NUM_HOSTS-1:0][DATA_W-1:0] rsp_data;
  logic [NUM_HOSTS-1:0] rsp_poison;
  logic [NUM_HOSTS-1:0][ERROR_W-1:0] rsp_error;
  logic [NUM_HOSTS-1:0][HOST_LINE_W-1:0] rsp_line;
  logic [NUM_HOSTS-1:0][SNOOP_ID_W-1:0] rsp_snoop_id;
  logic [NUM_HOSTS-1:0][LOAD_CLASS_W-1:0] rsp_load_class;
  host_event_t [NUM_HOSTS-1:0] host_event;
  snoop_sent_t [NUM_HOSTS-1:0] snoop_sent;
  logic [NUM_HOSTS-1:0] snoop_held;
  logic [NUM_CHANNELS-1:0][HOST_ID_W:0] channel_snoops;

  edg_response #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .COHERENT    (1'b1)
  ) dut (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .tracker_response_i                (channel_response_q),
      .tracker_response_host_i           (channel_host_q),
      .response_tracker_credit_o         (channel_credit),
      .ingress_response_error_i          (error_head_q),
      .response_ingress_error_pop_o      (error_pop),
      .response_ingress_release_o        (release_tag),
      .ingress_fatal_i                   (fatal),
      .ingress_active_i                  (active),
      .response_ingress_credit_overflow_o(credit_overflow),
      .response_ingress_timeout_o        (response_timeout),
      .response_ingress_snoop_o          (snoop_sent),
      .response_ingress_snoop_held_o     (snoop_held),
      .qos_response_load_class_i         (load_class_q),
      .regs_response_timeout_i           (timeout),
      .host_pool_rsp_credit_i            (rsp_credit_q),
      .pool_host_rsp_valid_o             (rsp_valid),
      .pool_host_rsp_opcode_o            (rsp_opcode),
      .pool_host_rsp_tag_o               (rsp_tag),
      .pool_host_rsp_data_o              (rsp_data),
      .pool_host_rsp_poison_o            (rsp_poison),
      .pool_host_rsp_error_o             (rsp_error),
      .pool_host_rsp_line_o              (rsp_line),
      .pool_host_rsp_snoop_id_o          (rsp_snoop_id),
      .pool_host_rsp_load_class_o        (rsp_load_class),
      .response_regs_event_o             (host_event),
      .response_regs_snoops_o            (channel_snoops)
  );

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // every response sent toward a host, by tag
  typedef struct {
    logic              busy;
    rsp_opcode_e       opcode;
    error_e            error;
    logic              poison;
    logic [DATA_W-1:0] data;
  } expect_t;

  expect_t expected[NUM_HOSTS][TAGS];

  // every message that a channel staged for a host, in staging order
  typedef struct {
    logic                    snoop;
    logic [TAG_W-1:0]        tag;
    rsp_opcode_e             opcode;
    logic [HOST_LINE_W-1:0]  line;
    logic [TRACKER_ID_W-1:0] entry;
    snoop_answer_t           answer;
  } message_t;

  message_t staged[NUM_CHANNELS][NUM_HOSTS][$];
  int unsigned snoops_staged = 0;
  int unsigned snoops_received = 0;
  int unsigned snoops_dropped = 0;
  int unsigned snoops_counted[NUM_CHANNELS];
  int unsigned snoops_at_port[NUM_CHANNELS];
  int unsigned outstanding[NUM_HOSTS];
  int unsigned staging_credit[NUM_CHANNELS][NUM_HOSTS];
  error_response_t error_queue[NUM_HOSTS][$];
  int unsigned sent_total = 0;
  int unsigned total_snoops = 0;
  int unsigned total_sent = 0;
  int unsigned received_total = 0;
  int unsigned released_total = 0;
  int unsigned dropped_total = 0;

  function automatic logic [DATA_W-1:0] random_line_data();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [TAG_W-1:0] free_tag(int unsigned host);
    logic [TAG_W-1:0] tag;
    do tag = TAG_W'($urandom); while (expected[host][tag].busy);
    return tag;
  endfunction

  // channel models: one response per cycle each, within the staging credits
  always @(posedge clk) begin
    if (!rst_n) begin
      channel_response_q <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++)
      for (int h = 0; h < NUM_HOSTS; h++) staging_credit[c][h] = STAGING_DEPTH;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int h = 0; h < NUM_HOSTS; h++) begin
          if (channel_credit[c][h]) staging_credit[c][h]++;
          check(staging_credit[c][h] <= STAGING_DEPTH, "staging credit beyond the depth");
        end
        channel_response_q[c].valid <= 1'b0;
        if (responses_left > 0 && $urandom_range(
                99
            ) < send_percent && (target_channel < 0 || target_channel == c)) begin
          int unsigned host;
          host = (target_host < 0) ? $urandom_range(NUM_HOSTS - 1) : target_host;
          if (staging_credit[c][host] > 0 && $urandom_range(99) < snoop_percent) begin
            message_t snoop;
            snoop.snoop = 1'b1;
            snoop.tag = '0;
            snoop.opcode = ($urandom_range(1) != 0) ? RSP_SNP_DATA : RSP_SNP_INV;
            snoop.line = {4'($urandom), 32'($urandom)};
            snoop.entry = TRACKER_ID_W'($urandom);
            snoop.answer = 3'($urandom);
            staging_credit[c][host]--;
            responses_left--;
            snoops_staged++;
            staged[c][host].push_back(snoop);
            // fields that a snoop does not use carry noise
            channel_response_q[c].valid <= 1'b1;
            channel_response_q[c].opcode <= snoop.opcode;
            channel_response_q[c].tag <= TAG_W'($urandom);
            channel_response_q[c].error <= error_e'($urandom_range(5));
            channel_response_q[c].poison <= 1'($urandom);
            channel_response_q[c].data <= random_line_data();
            channel_response_q[c].line <= snoop.line;
            channel_response_q[c].snoop_entry <= snoop.entry;
            channel_response_q[c].answer <= snoop.answer;
            channel_host_q[c] <= HOST_ID_W'(host);
          end else if (staging_credit[c][host] > 0 && outstanding[host] < MAX_OUTSTANDING) begin
            logic [TAG_W-1:0] tag;
            message_t response;
            int unsigned kind;
            tag  = free_tag(host);
            kind = $urandom_range(2);
            staging_credit[c][host]--;
            outstanding[host]++;
            responses_left--;
            sent_total++;
            expected[host][tag].busy   = 1'b1;
            expected[host][tag].opcode = (kind == 0) ? RSP_DATA : (kind == 1) ? RSP_CMP : RSP_ERR;
            expected[host][tag].error  = (kind == 2) ? ERR_SLVERR : ERR_NONE;
            expected[host][tag].poison = (kind == 0) ? 1'($urandom) : 1'b0;
            expected[host][tag].data   = random_line_data();
            channel_response_q[c].valid <= 1'b1;
            channel_response_q[c].opcode <= expected[host][tag].opcode;
            channel_response_q[c].tag <= tag;
            channel_response_q[c].error <= expected[host][tag].error;
            channel_response_q[c].poison <= expected[host][tag].poison;
            channel_response_q[c].data <= expected[host][tag].data;
            channel_response_q[c].line <= {4'($urandom), 32'($urandom)};
            channel_response_q[c].snoop_entry <= TRACKER_ID_W'($urandom);
            channel_response_q[c].answer <= 3'($urandom);
            channel_host_q[c] <= HOST_ID_W'(host);
            response = '{
                snoop: 1'b0,
                tag: tag,
                opcode: expected[host][tag].opcode,
                line: '0,
                entry: '0,
                answer: '0
            };
            staged[c][host].push_back(response);
          end
        end
      end
    end
  end

  // ingress error queues, heads prefetched
  always @(posedge clk) begin
    if (!rst_n) begin
      error_head_q <= '0;
    end else begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (error_pop[h]) void'(error_queue[h].pop_front());
        if (responses_left > 0 && $urandom_range(
                99
            ) < error_percent && outstanding[h] < MAX_OUTSTANDING) begin
          error_response_t entry;
          entry.valid = 1'b1;
          entry.tag = free_tag(h);
          entry.error = ($urandom_range(1) != 0) ? ERR_UNMAPPED : ERR_TRACE;
          expected[h][entry.tag] = '{
              busy: 1'b1,
              opcode: RSP_ERR,
              error: entry.error,
              poison: 1'b0,
              data: '0
          };
          outstanding[h]++;
          responses_left--;
          sent_total++;
          error_queue[h].push_back(entry);
        end
        error_head_q[h] <= (error_queue[h].size() > 0) ? error_queue[h][0] : '0;
      end
    end
  end

  // host ports: response credits, response and release checks
  int unsigned held[NUM_HOSTS];
  load_class_e load_class_sent[NUM_HOSTS];
  int unsigned released_by_fatal[NUM_HOSTS];
  int unsigned event_responses = 0;
  int unsigned event_errors = 0;
  int unsigned model_errors = 0;
  logic [NUM_HOSTS-1:0] fatal_before = '0;
  logic inject_credit = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_credit_q <= '0;
      load_class_q <= '0;
    end else begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        int popped_channel;
        message_t popped;

        if (!active[h]) held[h] = 0;

        // A staging credit comes back in the cycle in which the popped message
        // is at the port, or would be had it not been dropped.
        popped_channel = -1;
        popped = '{snoop: 1'b0, tag: '0, opcode: RSP_DATA, line: '0, entry: '0, answer: '0};
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (channel_credit[c][h]) begin
            check(popped_channel < 0, "two staging pops of one host in a cycle");
            check(staged[c][h].size() > 0, "staging pop of an empty queue");
            popped_channel = c;
            if (staged[c][h].size() > 0) popped = staged[c][h].pop_front();
          end
        end

        if (rsp_valid[h]) begin
          check(!fatal_before[h], "message to a fatal host");
          check(active[h], "message while the port is inactive");
          check(held[h] > 0, "message without a credit");
          if (held[h] > 0) held[h]--;
          check(rsp_load_class[h] == load_class_sent[h], "load class");
        end

        check(snoop_sent[h].valid == (rsp_valid[h] && popped_channel >= 0 && popped.snoop),
              "snoop sent with a snoop at the port");

        if (popped_channel >= 0 && popped.snoop) begin
          check(!release_tag[h].valid, "snoop released a tag");
          if (rsp_valid[h]) begin
            check(rsp_opcode[h] == popped.opcode, "snoop opcode");
            check(rsp_line[h] == popped.line, "snoop line");
            check(rsp_snoop_id[h] == {CHANNEL_ID_W'(popped_channel), popped.entry}, "snoop ID");
            check(snoop_sent[h].channel == CHANNEL_ID_W'(popped_channel), "snoop sent channel");
            check(snoop_sent[h].entry == popped.entry, "snoop sent entry");
            check(snoop_sent[h].answer == popped.answer, "snoop sent answer");
            snoops_received++;
            snoops_at_port[popped_channel]++;
          end else begin
            check(fatal_before[h] || !active[h], "snoop dropped for a live host");
            snoops_dropped++;
          end
        end else if (rsp_valid[h]) begin
          logic [TAG_W-1:0] tag;
          tag = rsp_tag[h];
          check(rsp_line[h] == '0 && rsp_snoop_id[h] == '0, "snoop fields of a response");
          if (popped_channel >= 0) begin
            check(tag == popped.tag, "response out of its staging order");
          end else begin
            check(rsp_opcode[h] == RSP_ERR, "response from no staging queue");
          end
          check(expected[h][tag].busy, $sformatf("host %0d: response for idle tag %0d", h, tag));
          check(rsp_opcode[h] == expected[h][tag].opcode, "response opcode");
          if (expected[h][tag].opcode == RSP_DATA) begin
            check(rsp_data[h] == expected[h][tag].data, "response data");
            check(rsp_poison[h] == expected[h][tag].poison, "response poison");
          end
          if (expected[h][tag].opcode == RSP_ERR) begin
            check(rsp_error[h] == expected[h][tag].error, "response error code");
            model_errors++;
          end
          received_total++;
        end else if (popped_channel >= 0) begin
          check(release_tag[h].valid && release_tag[h].tag == popped.tag,
                "dropped response without its release");
        end

        if (release_tag[h].valid) begin
          logic [TAG_W-1:0] tag;
          tag = release_tag[h].tag;
          check(expected[h][tag].busy, "release of an idle tag");
          check(rsp_valid[h] || fatal_before[h] || !active[h], "release without a response");
          check(!rsp_valid[h] || rsp_tag[h] == tag, "release of another tag");
          check(!rsp_valid[h] || !snoop_sent[h].valid, "release with a snoop");
          expected[h][tag].busy = 1'b0;
          outstanding[h]--;
          released_total++;
          if (!rsp_valid[h]) dropped_total++;
        end

        event_responses += int'(host_event[h].response);
        event_errors += int'(host_event[h].error);
        check(!host_event[h].request, "request event from the response unit");

        // the load class of a response is the one offered in its send cycle
        load_class_sent[h] = load_class_q[h];
        load_class_q[h] <= load_class_e'($urandom_range(3));

        rsp_credit_q[h] <= (h == 0) && inject_credit;
        if (active[h] && !fatal[h] && held[h] < credit_limit && $urandom_range(
                99
            ) < credit_percent) begin
          rsp_credit_q[h] <= 1'b1;
          held[h]++;
        end else if (active[h] && extra_credits[h] > 0) begin
          rsp_credit_q[h] <= 1'b1;
          held[h]++;
          extra_credits[h]--;
        end
      end
      fatal_before = fatal;
      for (int c = 0; c < NUM_CHANNELS; c++) snoops_counted[c] += int'(channel_snoops[c]);
    end
  end

  // The wait begins in the cycle after the response enters staging, and the
  // timeout is raised in the cycle after the wait has lasted the limit.
  logic timeout_watch = 1'b0;
  int unsigned first_wait = 0;
  int unsigned first_timeout = 0;

  always @(posedge clk) begin
    if (timeout_watch) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (first_wait == 0 && channel_response_q[c].valid) first_wait = cycle + 1;
      end
      if (first_timeout == 0 && response_timeout != '0) first_timeout = cycle;
    end
  end

  // A staged snoop holds its host from the cycle after its push up to its pop. At the
  // falling edge the queues hold the messages driven this cycle, which the design has not
  // pushed yet, and the head whose pop the credit of this cycle returns.
  int unsigned held_checked = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        int held_count;
        held_count = 0;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          for (int i = 0; i < staged[c][h].size(); i++) held_count += int'(staged[c][h][i].snoop);
          if (channel_credit[c][h] && staged[c][h].size() > 0 && staged[c][h][0].snoop) begin
            held_count--;
          end
          if (channel_response_q[c].valid && channel_host_q[c] == HOST_ID_W'(h) &&
              channel_response_q[c].opcode inside {RSP_SNP_INV, RSP_SNP_DATA}) begin
            held_count--;
          end
        end
        check(snoop_held[h] == (held_count > 0), $sformatf(
              "host %0d: snoop held %0b with %0d snoops staged", h, snoop_held[h], held_count));
        if (held_count > 0 && fatal[h]) held_checked++;
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int unsigned staged_messages();
    int unsigned count = 0;
    for (int c = 0; c < NUM_CHANNELS; c++)
    for (int h = 0; h < NUM_HOSTS; h++) count += staged[c][h].size();
    return count;
  endfunction

  task automatic drain(input string name, input int unsigned count);
    int unsigned start;
    start = cycle;
    responses_left = count;
    while (responses_left > 0 || released_total != sent_total || staged_messages() != 0) begin
      @(posedge clk);
      if (cycle - start > CYCLE_LIMIT) begin
        $error("%s: watchdog, %0d of %0d released", name, released_total, sent_total);
        errors++;
        return;
      end
    end
    repeat (5) @(posedge clk);
    $display("%s: %0d responses in %0d cycles", name, count, cycle - start);
  endtask

  // The port goes inactive first, which must clear every credit the pool
  // holds, or the message goes out and the timeout is missed.
  task automatic timeout_case(input string name, input int unsigned snoops);
    timeout = TIMEOUT_W'(50);
    credit_percent = 0;
    repeat (2) @(posedge clk);
    active <= '0;
    @(posedge clk);
    active <= '1;
    error_percent  = 0;
    send_percent   = 100;
    snoop_percent  = snoops;
    first_wait     = 0;
    first_timeout  = 0;
    responses_left = 1;
    timeout_watch  = 1'b1;
    repeat (200) @(posedge clk);
    check(first_wait != 0 && first_timeout - first_wait == 50, $sformatf(
          "%s: timeout %0d cycles after the wait began", name, first_timeout - first_wait));
    timeout_watch  = 1'b0;
    credit_percent = 100;
    drain(name, 0);
  endtask

  task automatic final_checks();
    check(received_total + dropped_total == sent_total, "every response sent or dropped");
    check(event_responses == received_total, "response events");
    check(event_errors == model_errors, "error events");
    check(snoops_received + snoops_dropped == snoops_staged, "every snoop sent or dropped");
    check(held_checked > 0, "no staged snoop of a fatal host seen");
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check(snoops_counted[c] == snoops_at_port[c], $sformatf(
            "channel %0d: %0d snoops counted, %0d at the port",
            c,
            snoops_counted[c],
            snoops_at_port[c]
            ));
    end
  endtask

  // testbench state is dropped with the design's at a reset
  task automatic clear_models();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int t = 0; t < TAGS; t++) expected[h][t].busy = 1'b0;
      outstanding[h] = 0;
      held[h] = 0;
      error_queue[h].delete();
      for (int c = 0; c < NUM_CHANNELS; c++) staged[c][h].delete();
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      snoops_counted[c] = 0;
      snoops_at_port[c] = 0;
    end
    total_snoops += snoops_staged;
    snoops_staged   = 0;
    snoops_received = 0;
    snoops_dropped  = 0;
    total_sent += sent_total;
    sent_total = 0;
    received_total = 0;
    released_total = 0;
    dropped_total = 0;
    event_responses = 0;
    event_errors = 0;
    model_errors = 0;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    send_percent = 0;
    snoop_percent = 0;
    target_host = -1;
    target_channel = -1;
    error_percent = 0;
    credit_percent = 100;
    credit_limit = RSP_CREDIT_MAX;
    fatal = '0;
    active = '0;
    timeout = '0;
    responses_left = 0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      held[h] = 0;
      outstanding[h] = 0;
      extra_credits[h] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    active <= '1;
    repeat (2) @(posedge clk);

    // full rate with every credit, a quarter of the messages snoops
    send_percent  = 100;
    snoop_percent = 25;
    error_percent = 20;
    drain("full rate", 4000);
    check(snoops_received > 500, "too few snoops at full rate");

    // few response credits, the host throttles
    send_percent   = 60;
    credit_percent = 20;
    credit_limit   = 4;
    drain("throttled", 2000);

    // response credit overflow: the 129th credit held
    credit_percent = 100;
    credit_limit   = RSP_CREDIT_MAX;
    repeat (RSP_CREDIT_MAX + 5) @(posedge clk);
    check(credit_overflow == '0, "overflow at 128 credits");
    @(negedge clk) inject_credit = 1'b1;
    @(negedge clk) inject_credit = 1'b0;
    @(posedge clk);
    #1 check(credit_overflow[0], "no overflow at the 129th credit");

    // response timeout, for a waiting response and for a waiting snoop
    timeout_case("response timeout", 0);
    timeout_case("snoop timeout", 100);
    timeout = '0;

    // Snoops spend response credits. Three snoops wait on one staging queue
    // and leave one per credit.
    begin
      int unsigned snoops_before;
      credit_percent = 0;
      repeat (2) @(posedge clk);
      active <= '0;
      @(posedge clk);
      active <= '1;
      repeat (2) @(posedge clk);
      snoops_before = snoops_received;
      target_host = 0;
      target_channel = 0;
      snoop_percent = 100;
      send_percent = 100;
      error_percent = 0;
      responses_left = 3;
      repeat (20) @(posedge clk);
      check(staged_messages() == 3, "three snoops staged");
      check(snoops_received == snoops_before, "snoop sent without a credit");
      extra_credits[0] = 2;
      repeat (20) @(posedge clk);
      check(snoops_received == snoops_before + 2, "two credits, two snoops");
      extra_credits[0] = 1;
      repeat (20) @(posedge clk);
      check(snoops_received == snoops_before + 3, "third snoop after the third credit");

      // responses and snoops of one queue leave in their staging order
      snoop_percent  = 50;
      responses_left = 24;
      repeat (40) @(posedge clk);
      extra_credits[0] = 24;
      drain("snoops and responses of one queue", 0);
      target_host = -1;
      target_channel = -1;
      snoop_percent = 25;
    end

    // a host goes fatal while its responses stream out at full rate
    timeout = '0;
    credit_percent = 100;
    send_percent = 100;
    error_percent = 10;
    responses_left = 1000000;
    repeat (300) @(posedge clk);
    fatal[1]  <= 1'b1;
    active[1] <= 1'b0;
    repeat (50) @(posedge clk);
    responses_left = 0;
    drain("fatal under traffic", 0);
    fatal[1]  <= 1'b0;
    active[1] <= 1'b1;
    timeout = TIMEOUT_W'(50);
    credit_percent = 0;
    repeat (2) @(posedge clk);

    // fatal host: everything of host 0 is dropped and released
    fatal[0]  <= 1'b1;
    active[0] <= 1'b0;
    credit_percent = 50;
    send_percent   = 80;
    error_percent  = 20;
    begin
      int unsigned dropped_before;
      dropped_before = snoops_dropped;
      drain("fatal host 0", 2000);
      check(snoops_dropped > dropped_before + 100, "too few snoops dropped for the fatal host");
    end
    fatal[0]  <= 1'b0;
    active[0] <= 1'b1;
    timeout = '0;
    drain("restart", 500);
    final_checks();

    // reset in mid-traffic, then a full run from the cleared state
    credit_percent = 80;
    send_percent   = 100;
    error_percent  = 10;
    responses_left = 1000000;
    repeat (200) @(posedge clk);
    responses_left = 0;
    rst_n  <= 1'b0;
    active <= '0;
    repeat (3) @(posedge clk);
    clear_models();
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    active <= '1;
    drain("after reset", 2000);
    final_checks();

    $display("tb_edg_response: %0d responses, %0d snoops, %0d checks, %0d errors",
             total_sent + sent_total, total_snoops + snoops_staged, checks, errors);
    if (errors != 0) $fatal(1, "tb_edg_response FAILED");
    $display("tb_edg_response PASSED");
    $finish;
  end

endmodule
