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
    endgroup

    fatal_cover fatals = new();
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
  end

`endif

endmodule
