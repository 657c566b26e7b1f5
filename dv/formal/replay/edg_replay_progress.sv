module edg_replay_progress
  import edg_pkg::*;
#(
    parameter  int unsigned STALL_LIMIT = 3,
    localparam int unsigned WAIT_W      = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              start,
    input logic                              active,
    input logic              [TIMEOUT_W-1:0] timeout,
    input log_line_t                         log_line,
    input logic                              log_pop,
    input logic                              gate_active,
    input logic                              gate_valid,
    input logic                              grant,
    input logic                              diverge,
    input divergence_cause_e                 divergence_cause,
    input logic                              run,
    input logic                              present_valid_q,
    input logic                              present_commit,
    input logic                              present_load,
    input logic                              unpack_valid,
    input logic                              done_set,
    input logic                              raise,
    input logic              [TIMEOUT_W-1:0] wait_q,
    input logic                              timeout_q,
    input logic                              diverge_q,
    input logic                              diverged_q
);

  logic [WAIT_W-1:0] record_wait_q;
  logic [WAIT_W-1:0] stall_q;
  logic              stalled;

  // cycles the presented record has waited without a grant
  always_ff @(posedge clk) begin
    if (!rst_n || start || !active || present_load) begin
      record_wait_q <= '0;
    end else if (gate_valid && !grant) begin
      record_wait_q <= record_wait_q + 1'b1;
    end
  end

  // cycles the gate has been closed without a record while the log offers one
  assign stalled = gate_active && !gate_valid && !start && !log_pop && !present_load &&
      (log_line.valid || unpack_valid || present_valid_q || !run);

  always_ff @(posedge clk) begin
    if (!rst_n || !stalled) begin
      stall_q <= '0;
    end else begin
      stall_q <= stall_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_record_wait : assert (record_wait_q <= WAIT_W'(timeout) + 1'b1);
      a_stall : assert (stall_q <= WAIT_W'(STALL_LIMIT));

      // lemmas for induction
      a_wait_count :
      assert (!present_commit || !run || (wait_q == TIMEOUT_W'(record_wait_q) + 1'b1));
      a_wait_timeout : assert (!(present_commit && run && (wait_q > timeout)) || timeout_q);
      a_diverged_reported : assert (!(diverged_q && active && !start) || diverge_q);

      c_record_granted : cover (gate_valid && grant && (record_wait_q != '0));
      c_record_timeout :
      cover (raise && timeout_q && (record_wait_q == WAIT_W'(timeout)) &&
                                (timeout != TIMEOUT_W'(1)));
      c_record_wait_limit : cover (record_wait_q == WAIT_W'(timeout) + 1'b1);
      c_stall_limit : cover (stall_q == WAIT_W'(STALL_LIMIT));
      c_done : cover (done_set && (record_wait_q != '0));
      c_diverge_timeout : cover (diverge && (divergence_cause == DIVERGE_TIMEOUT));
      c_diverge_marked_line : cover (diverge && (divergence_cause == DIVERGE_LOG_ERROR));
      c_line_skipped : cover (log_pop && present_commit && !present_load);
    end
  end

endmodule

bind edg_replay_sequencer edg_replay_progress u_replay_progress (
    .clk             (clk),
    .rst_n           (rst_n),
    .start           (start),
    .active          (active),
    .timeout         (regs_replay_timeout_i),
    .log_line        (log_replay_line_i),
    .log_pop         (replay_log_pop_o),
    .gate_active     (replay_arbiter_active_o),
    .gate_valid      (replay_arbiter_valid_o),
    .grant           (arbiter_replay_grant_i),
    .diverge         (replay_control_state_o.diverge),
    .divergence_cause(replay_control_state_o.divergence.cause),
    .run             (run),
    .present_valid_q (present_valid_q),
    .present_commit  (present_commit),
    .present_load    (present_load),
    .unpack_valid    (unpack_valid),
    .done_set        (done_set),
    .raise           (raise),
    .wait_q          (wait_q),
    .timeout_q       (timeout_q),
    .diverge_q       (diverge_q),
    .diverged_q      (diverged_q)
);
