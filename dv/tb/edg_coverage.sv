module edg_coverage
  import edg_pkg::*;
#(
    parameter int NUM_HOSTS = 8,
    parameter int NUM_CHANNELS = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_HOSTS-1:0] active
);

  // a netlist keeps none of the internal names sampled here
`ifndef EDG_GATE_LEVEL

  // host state
  host_state_t [NUM_HOSTS-1:0] host_state;
  logic [NUM_HOSTS-1:0] host_busy;
  logic [NUM_HOSTS-1:0] fatal_q;
  logic [NUM_HOSTS-1:0][NUM_CHANNELS-1:0] queue_push;
  header_t [NUM_HOSTS-1:0][NUM_CHANNELS-1:0] queue_header;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    logic fatal_rise;
    logic others_busy;

    assign host_state[h] = tb_edg.dut.g_ingress[h].u_ingress.ingress_regs_state_o;
    assign host_busy[h] = host_state[h].outstanding != '0;
    assign queue_push[h] = tb_edg.dut.g_ingress[h].u_ingress.queue_push;
    assign queue_header[h] = tb_edg.dut.g_ingress[h].u_ingress.queue_header;
    assign fatal_rise = rst_n && host_state[h].fatal && !fatal_q[h];
    assign others_busy = (host_busy & ~(NUM_HOSTS'(1) << h)) != '0;

    // the port goes fatal while the pool carries other traffic
    covergroup fatal_cover @(posedge clk);
      cause: coverpoint host_state[h].cause iff (fatal_rise && others_busy) {
        bins credit = {FATAL_CREDIT};
        bins opcode = {FATAL_OPCODE};
        bins tag_busy = {FATAL_TAG_BUSY};
        bins outstanding = {FATAL_OUTSTANDING};
        bins response_credit = {FATAL_RSP_CREDIT};
        bins link_down = {FATAL_LINK_DOWN};
        bins response_timeout = {FATAL_RSP_TIMEOUT};
      }
      own_requests: coverpoint host_busy[h] iff (fatal_rise) {bins outstanding = {1'b1};}
      snoop_cause: coverpoint host_state[h].cause iff (fatal_rise) {
        bins unexpected_answer = {FATAL_UNEXPECTED_ANSWER};
        bins answer_kind = {FATAL_ANSWER_KIND};
        bins snoop_timeout = {FATAL_SNOOP_TIMEOUT};
      }
    endgroup

    fatal_cover fatals = new();

    // snoops at the port and answers that passed their checks
    snoop_sent_t snoop_sent;
    logic [1:0] snoop_kind;
    logic answer_taken;
    logic [1:0] answer_kind;

    assign snoop_sent = tb_edg.dut.g_ingress[h].u_ingress.response_ingress_snoop_i;
    assign snoop_kind = {tb_edg.dut.pool_host_rsp_opcode_o[h] == RSP_SNP_DATA,
                         snoop_sent.answer.expects_data};
    assign answer_taken = tb_edg.dut.g_ingress[h].u_ingress.answer_pass_i1;
    assign answer_kind = {tb_edg.dut.g_ingress[h].u_ingress.answer_data_i1,
                          tb_edg.dut.g_ingress[h].u_ingress.wdata_i1_q.poison};

    covergroup snoop_cover @(posedge clk);
      kind: coverpoint snoop_kind iff (rst_n && snoop_sent.valid) {
        bins invalidate_holder = {2'b00};
        bins invalidate_owner = {2'b01};
        bins data = {2'b11};
      }
      answer: coverpoint answer_kind iff (rst_n && answer_taken) {
        bins ack = {2'b00, 2'b01};
        bins data_ack = {2'b10};
        bins data_ack_poison = {2'b11};
      }
    endgroup

    snoop_cover snoops = new();
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fatal_q <= '0;
    else for (int h = 0; h < NUM_HOSTS; h++) fatal_q[h] <= host_state[h].fatal;
  end

  // two hosts' writes to one line enqueued together, so they met at the port in one cycle
  logic same_cycle_writes;

  always_comb begin
    same_cycle_writes = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++)
    for (int a = 0; a < NUM_HOSTS; a++)
    for (int b = a + 1; b < NUM_HOSTS; b++)
    if (queue_push[a][c] && queue_push[b][c] && queue_header[a][c].opcode != OP_RD &&
        queue_header[b][c].opcode != OP_RD && queue_header[a][c].line == queue_header[b][c].line &&
        queue_header[a][c].arrival == queue_header[b][c].arrival)
      same_cycle_writes = 1'b1;
  end

  covergroup same_line_cover @(posedge clk);
    writes: coverpoint same_cycle_writes iff (rst_n) {bins two_hosts = {1'b1};}
  endgroup

  same_line_cover same_line = new();

  // release map write while an owner has requests outstanding
  logic release_write;
  logic release_in_flight;

  assign release_write = tb_edg.dut.u_extent_table.map_write &&
      tb_edg.dut.u_extent_table.cmd_q == EXT_CMD_RELEASE;
  assign release_in_flight = (tb_edg.dut.u_extent_table.owners_q & host_busy) != '0;

  covergroup release_cover @(posedge clk);
    in_flight: coverpoint release_in_flight iff (rst_n && release_write) {
      bins outstanding = {1'b1};
    }
  endgroup

  release_cover releases = new();

  // time base wrap
  logic [TIME_W-1:0] time_base;
  logic [TIME_W-1:0] time_base_q;
  logic capturing;
  logic time_wrap;

  assign time_base = tb_edg.dut.u_trace_control.regs_trace_time_i;
  assign capturing = tb_edg.dut.u_trace_control.trace_regs_status_o.capturing;
  assign time_wrap = time_base_q == '1 && time_base == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) time_base_q <= '0;
    else time_base_q <= time_base;
  end

  covergroup time_wrap_cover @(posedge clk);
    capture: coverpoint capturing iff (rst_n && time_wrap) {
      bins idle = {1'b0};
      bins capturing = {1'b1};
    }
  endgroup

  time_wrap_cover time_wraps = new();

  // rows of the outcome table
  localparam int ROW_NONE = 0;
  localparam int ROW_RD_ABSENT_OR_SHARED = 1;
  localparam int ROW_RD_OWNED_OTHER = 2;
  localparam int ROW_RD_OWNED_SELF = 3;
  localparam int ROW_WR = 4;
  localparam int ROW_WRM = 8;
  localparam int ROW_RDS = 12;
  localparam int ROW_RDO = 16;
  localparam int ROW_WB_OWNED_SELF = 20;
  localparam int ROW_WB_SHARED_HOLDER = 21;
  localparam int ROW_WB_OTHER = 22;
  localparam int ROW_EVC_HOLDER = 23;
  localparam int ROW_EVC_OTHER = 24;
  localparam int ROW_EVICTION_ABSENT = 25;
  localparam int ROW_EVICTION_SHARED = 26;
  localparam int ROW_EVICTION_OWNED = 27;

  // WR, WRM, RDS and RDO take four rows each: absent, shared, owned by another, owned by self
  function automatic int outcome_row(logic eviction, opcode_e opcode, logic held, logic owned,
                                     logic self_holds);
    int state;
    state = !held ? 0 : !owned ? 1 : !self_holds ? 2 : 3;
    if (eviction) begin
      return !held ? ROW_EVICTION_ABSENT : owned ? ROW_EVICTION_OWNED : ROW_EVICTION_SHARED;
    end
    unique case (opcode)
      OP_RD: return state == 2 ? ROW_RD_OWNED_OTHER : state == 3 ? ROW_RD_OWNED_SELF :
          ROW_RD_ABSENT_OR_SHARED;
      OP_WR: return ROW_WR + state;
      OP_WRM: return ROW_WRM + state;
      OP_RDS: return ROW_RDS + state;
      OP_RDO: return ROW_RDO + state;
      OP_WB: return state == 3 ? ROW_WB_OWNED_SELF : (held && self_holds) ? ROW_WB_SHARED_HOLDER :
          ROW_WB_OTHER;
      OP_EVC: return (held && self_holds) ? ROW_EVC_HOLDER : ROW_EVC_OTHER;
      default: return ROW_NONE;
    endcase
  endfunction

  // walk steps and review cases, gathered over channels and hosts
  logic [NUM_CHANNELS-1:0] victim_taken_next;
  logic [NUM_CHANNELS-1:0] owner_slot_wait_strict;
  logic [NUM_HOSTS-1:0] writeback_releasing;
  logic [NUM_CHANNELS-1:0] fatal_commit_caches;
  logic [NUM_CHANNELS-1:0] capture_walk_owned;
  logic [NUM_CHANNELS-1:0] slot_hold_beside_grant;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_release_host
    assign writeback_releasing[h] = tb_edg.dut.g_ingress[h].u_ingress.request_valid_i3_q &&
        tb_edg.dut.g_ingress[h].u_ingress.releasing_pass_i3 &&
        tb_edg.dut.g_ingress[h].u_ingress.request_i3_q.opcode == OP_WB &&
        tb_edg.dut.g_ingress[h].u_ingress.decode_i3.error == ERR_NONE;
  end

  covergroup review_cover @(posedge clk);
    dr27: coverpoint (victim_taken_next != '0) iff (rst_n) {bins raised = {1'b1};}
    dr28: coverpoint (owner_slot_wait_strict != '0) iff (rst_n) {bins raised = {1'b1};}
    dr29: coverpoint (writeback_releasing != '0) iff (rst_n) {bins raised = {1'b1};}
    dr30: coverpoint (fatal_commit_caches != '0) iff (rst_n) {bins raised = {1'b1};}
    dr31: coverpoint (capture_walk_owned != '0) iff (rst_n) {bins raised = {1'b1};}
    dr32: coverpoint (slot_hold_beside_grant != '0) iff (rst_n) {bins raised = {1'b1};}
  endgroup

  review_cover review = new();

  // replay progress, cleared by each start
  logic [NUM_CHANNELS-1:0] replay_grant;
  logic replay_start;
  logic replayed_q;

  assign replay_start = tb_edg.dut.g_channel[0].u_replay_sequencer.replay_sequencer_command_i.start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) replayed_q <= 1'b0;
    else if (replay_start) replayed_q <= 1'b0;
    else if (replay_grant != '0) replayed_q <= 1'b1;
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    replay_channel_state_t replay_state;
    divergence_cause_e cause;
    logic diverged;
    trace_counters_t counters;
    logic [COUNT_W-1:0] dropped_q;
    logic dropped;
    logic held;
    logic [NUM_HOSTS-1:0] head_valid;
    logic saturated;

    assign replay_state = tb_edg.dut.g_channel[c].u_replay_sequencer.replay_control_state_o;
    assign replay_grant[c] = tb_edg.dut.g_channel[c].u_replay_sequencer.arbiter_replay_grant_i;
    assign cause = replay_state.divergence.cause;
    assign diverged = rst_n && replay_state.diverge && replayed_q;
    assign counters = tb_edg.dut.g_channel[c].u_trace_logger.log_regs_counters_o;
    assign held = tb_edg.dut.g_channel[c].u_trace_logger.log_arbiter_hold_o;
    assign dropped = counters.dropped > dropped_q;

    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_head
      assign head_valid[h] = tb_edg.dut.g_channel[c].u_arbiter.ingress_arbiter_head_i[h].valid;
    end

    // every active host has a request waiting on the channel
    assign saturated = active != '0 && (head_valid & active) == active;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) dropped_q <= '0;
      else dropped_q <= counters.dropped;
    end

    covergroup divergence_cover @(posedge clk);
      mismatch: coverpoint cause iff (diverged) {bins raised = {DIVERGE_MISMATCH};}
      timeout: coverpoint cause iff (diverged) {bins raised = {DIVERGE_TIMEOUT};}
      gap: coverpoint cause iff (diverged) {bins raised = {DIVERGE_GAP};}
      host: coverpoint cause iff (diverged) {bins raised = {DIVERGE_HOST};}
      log_error: coverpoint cause iff (diverged) {bins raised = {DIVERGE_LOG_ERROR};}
    endgroup

    covergroup ring_full_cover @(posedge clk);
      lossless_hold: coverpoint held iff (rst_n && saturated) {bins held = {1'b1};}
      best_effort_drop: coverpoint dropped iff (rst_n && saturated) {bins dropped = {1'b1};}
    endgroup

    divergence_cover divergences = new();
    ring_full_cover ring_full = new();

    // filter lookup in F2: the line as the filter finds it, and the snoops the table gives
    logic lookup_valid;
    logic lookup_eviction;
    logic step_valid;
    logic [HOST_ID_W-1:0] lookup_host;
    logic [NUM_HOSTS-1:0] self_bit;
    logic [NUM_HOSTS-1:0] holders;
    logic owned;
    logic [NUM_HOSTS-1:0] fatal;
    int row;
    snoop_e [NUM_HOSTS-1:0] snoops_expected;
    logic lands_expected;
    logic row_clean;

    assign lookup_valid = tb_edg.dut.g_channel[c].g_filter.u_filter.lookup_f2_q.valid &&
        tb_edg.dut.g_channel[c].g_filter.u_filter.lookup_f2_q.kind != 2'd2;
    assign lookup_eviction = tb_edg.dut.g_channel[c].g_filter.u_filter.lookup_f2_q.kind == 2'd1;
    assign step_valid = tb_edg.dut.g_channel[c].g_filter.u_filter.lookup_f2_q.valid &&
        tb_edg.dut.g_channel[c].g_filter.u_filter.lookup_f2_q.kind == 2'd2 &&
        tb_edg.dut.g_channel[c].g_filter.u_filter.lookup_f2_q.slot_valid;
    assign lookup_host = tb_edg.dut.g_channel[c].g_filter.u_filter.lookup_f2_q.host;
    assign self_bit = lookup_eviction ? '0 : NUM_HOSTS'(1) << lookup_host;
    assign fatal = tb_edg.dut.g_channel[c].g_filter.u_filter.fatal_f2_q;

    // an eviction and a line found only in the victim buffer take the buffer's entry
    always_comb begin
      holders = '0;
      owned = 1'b0;
      if (lookup_eviction || (!tb_edg.dut.g_channel[c].g_filter.u_filter.way_found_f2 &&
                              tb_edg.dut.g_channel[c].g_filter.u_filter.slot_found_f2)) begin
        holders = tb_edg.dut.g_channel[c].g_filter.u_filter.slot_holders_f2;
        owned = tb_edg.dut.g_channel[c].g_filter.u_filter.slot_owned_f2;
      end else begin
        for (int w = 0; w < tb_edg.dut.g_channel[c].g_filter.u_filter.FILTER_WAYS; w++) begin
          if (tb_edg.dut.g_channel[c].g_filter.u_filter.way_hit_f2[w]) begin
            holders = holders | tb_edg.dut.g_channel[c].g_filter.u_filter.word_f2.ways[w].holders;
            owned = owned | tb_edg.dut.g_channel[c].g_filter.u_filter.word_f2.ways[w].owned;
          end
        end
      end
      owned = owned && holders != '0;
    end

    always_comb begin
      opcode_e opcode;
      logic data;
      logic invalidate;
      opcode = tb_edg.dut.g_channel[c].g_filter.u_filter.lookup_f2_q.opcode;
      row = outcome_row(lookup_eviction, opcode, holders != '0, owned, (holders & self_bit) != '0);
      data = !lookup_eviction && (opcode == OP_RD || opcode == OP_RDS) && owned &&
          (holders & self_bit) == '0;
      invalidate = lookup_eviction || ((opcode == OP_WR || opcode == OP_WRM || opcode == OP_RDO) &&
          !(owned && (holders & self_bit) != '0));
      for (int h = 0; h < NUM_HOSTS; h++) begin
        snoops_expected[h] = SNOOP_NONE;
        if (holders[h] && !self_bit[h]) snoops_expected[h] = data ? SNOOP_DATA :
            invalidate ? SNOOP_INV : SNOOP_NONE;
      end
      lands_expected = !lookup_eviction && opcode == OP_WB && owned && (holders & self_bit) != '0;
      // a fatal requester or holder changes the outcome
      row_clean = lookup_valid && row != ROW_NONE && (fatal & (holders | self_bit)) == '0;
    end

    // the row is counted when the plan leaves F3 with the snoops of the table
    int row_q;
    logic row_clean_q;
    snoop_e [NUM_HOSTS-1:0] snoops_expected_q;
    logic lands_expected_q;
    filter_plan_t plan;
    logic plan_as_table;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_q <= ROW_NONE;
        row_clean_q <= 1'b0;
        snoops_expected_q <= '0;
        lands_expected_q <= 1'b0;
      end else begin
        row_q <= row;
        row_clean_q <= row_clean;
        snoops_expected_q <= snoops_expected;
        lands_expected_q <= lands_expected;
      end
    end

    assign plan = tb_edg.dut.g_channel[c].g_filter.u_filter.filter_tracker_plan_o;

    always_comb begin
      plan_as_table = plan.valid && row_clean_q && plan.lands == lands_expected_q;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (plan.snoop[h] != snoops_expected_q[h]) plan_as_table = 1'b0;
      end
    end

    covergroup outcome_cover @(posedge clk);
      row: coverpoint row_q iff (rst_n && plan_as_table) {
        bins rd_absent_or_shared = {ROW_RD_ABSENT_OR_SHARED};
        bins rd_owned_other = {ROW_RD_OWNED_OTHER};
        bins rd_owned_self = {ROW_RD_OWNED_SELF};
        bins wr_absent = {ROW_WR};
        bins wr_shared = {ROW_WR + 1};
        bins wr_owned_other = {ROW_WR + 2};
        bins wr_owned_self = {ROW_WR + 3};
        bins wrm_absent = {ROW_WRM};
        bins wrm_shared = {ROW_WRM + 1};
        bins wrm_owned_other = {ROW_WRM + 2};
        bins wrm_owned_self = {ROW_WRM + 3};
        bins rds_absent = {ROW_RDS};
        bins rds_shared = {ROW_RDS + 1};
        bins rds_owned_other = {ROW_RDS + 2};
        bins rds_owned_self = {ROW_RDS + 3};
        bins rdo_absent = {ROW_RDO};
        bins rdo_shared = {ROW_RDO + 1};
        bins rdo_owned_other = {ROW_RDO + 2};
        bins rdo_owned_self = {ROW_RDO + 3};
        bins wb_owned_self = {ROW_WB_OWNED_SELF};
        bins wb_shared_holder = {ROW_WB_SHARED_HOLDER};
        bins wb_other = {ROW_WB_OTHER};
        bins evc_holder = {ROW_EVC_HOLDER};
        bins evc_other = {ROW_EVC_OTHER};
        bins eviction_absent = {ROW_EVICTION_ABSENT};
        bins eviction_shared = {ROW_EVICTION_SHARED};
        bins eviction_owned = {ROW_EVICTION_OWNED};
      }
    endgroup

    outcome_cover outcomes = new();

    // walks: a step of each reason, and a walk that finds the filter empty
    walk_reason_e walk_reason;
    logic walk_empty;

    assign walk_reason = tb_edg.dut.g_channel[c].g_filter.u_filter.walk_reason;
    assign walk_empty = tb_edg.dut.g_channel[c].g_filter.u_filter.u_walk.phase_q == 2'd1 &&
        tb_edg.dut.g_channel[c].g_filter.u_filter.empty_q;

    covergroup walk_cover @(posedge clk);
      step: coverpoint walk_reason iff (rst_n && step_valid) {
        bins coherent_release = {WALK_RELEASE};
        bins fatal_host = {WALK_FATAL};
        bins capture_start = {WALK_CAPTURE};
        bins replay_start = {WALK_REPLAY};
      }
      empty: coverpoint walk_empty iff (rst_n) {bins ended = {1'b1};}
    endgroup

    walk_cover walks = new();

    // review cases: a request to a victim line one or two cycles after the miss that made it,
    // which finds the victim by the forward of its insert into F2 or into F1
    logic victim_in_f1;
    logic victim_taken_q;

    assign victim_in_f1 = tb_edg.dut.g_channel[c].g_filter.u_filter.commit_f1 &&
        tb_edg.dut.g_channel[c].g_filter.u_filter.insert_f3_q &&
        tb_edg.dut.g_channel[c].g_filter.u_filter.insert_line_f3_q ==
        tb_edg.dut.g_channel[c].g_filter.u_filter.line_f1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) victim_taken_q <= 1'b0;
      else victim_taken_q <= victim_in_f1 ||
          (lookup_valid && !lookup_eviction &&
           tb_edg.dut.g_channel[c].g_filter.u_filter.insert_f3_q &&
           tb_edg.dut.g_channel[c].g_filter.u_filter.insert_line_f3_q ==
           tb_edg.dut.g_channel[c].g_filter.u_filter.lookup_f2_q.line);
    end

    assign victim_taken_next[c] = victim_taken_q;

    // a commit under strict issue waiting for an owner slot
    assign owner_slot_wait_strict[c] =
        (tb_edg.dut.g_channel[c].u_tracker.g_snoop.u_snoop.slot_wait &
         tb_edg.dut.g_channel[c].u_tracker.g_snoop.u_snoop.strict_q) != '0;

    // an RDS or RDO of a fatal host at the filter
    assign fatal_commit_caches[c] = lookup_valid && !lookup_eviction && (fatal & self_bit) != '0 &&
        (tb_edg.dut.g_channel[c].g_filter.u_filter.lookup_f2_q.opcode == OP_RDS ||
         tb_edg.dut.g_channel[c].g_filter.u_filter.lookup_f2_q.opcode == OP_RDO);

    // the capture's start walk taking an owned line
    assign capture_walk_owned[c] = step_valid && walk_reason == WALK_CAPTURE &&
        tb_edg.dut.g_channel[c].g_filter.u_filter.victim_f2 &&
        tb_edg.dut.g_channel[c].g_filter.u_filter.victim_owned_f2;

    // an RDS or RDO head held for its host's victim slots while another host's coherent head
    // is picked
    always_comb begin
      logic slot_held;
      logic picked;
      slot_held = 1'b0;
      picked = 1'b0;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (tb_edg.dut.g_channel[c].u_arbiter.head_caches[h] &&
            !tb_edg.dut.g_channel[c].u_arbiter.slot_ok[h]) begin
          slot_held = 1'b1;
        end else if (tb_edg.dut.g_channel[c].u_arbiter.host_pick[h] &&
                     tb_edg.dut.g_channel[c].u_arbiter.head_coherent[h]) begin
          picked = 1'b1;
        end
      end
      slot_hold_beside_grant[c] = slot_held && picked;
    end
  end

`endif

endmodule
