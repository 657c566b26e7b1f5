module edg_arbiter_dwrr
  import edg_pkg::*;
#(
    parameter int unsigned REQUESTERS = 9
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [REQUESTERS-1:0]               request_i,
    input  logic [REQUESTERS-1:0]               present_i,
    input  logic [REQUESTERS-1:0][WEIGHT_W-1:0] weight_i,
    input  logic                                advance_i,
    output logic [REQUESTERS-1:0]               grant_o,
    output logic                                grant_valid_o
);

  localparam int unsigned DEFICIT_W = WEIGHT_W + 1;

  logic [REQUESTERS-1:0] weighted_request;
  logic [REQUESTERS-1:0] zero_request;

  always_comb begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      weighted_request[r] = request_i[r] && (weight_i[r] != '0);
      zero_request[r]     = request_i[r] && (weight_i[r] == '0);
    end
  end

  // turn state
  logic [  REQUESTERS-1:0]                turn_pointer_q;
  logic                                   turn_active_q;
  logic [  REQUESTERS-1:0][DEFICIT_W-1:0] deficit_q;
  logic [  REQUESTERS-1:0]                deficit_empty;
  logic [  REQUESTERS-1:0]                deficit_granted;

  // first weighted request at or after the pointer
  logic [  REQUESTERS-1:0]                masked_request;
  logic [2*REQUESTERS-1:0]                doubled_request;
  logic [2*REQUESTERS-1:0]                doubled_grant;
  logic [  REQUESTERS-1:0]                weighted_grant;
  logic                                   weighted_valid;

  always_comb begin
    masked_request  = weighted_request & ~(turn_pointer_q - 1'b1);
    doubled_request = {weighted_request, masked_request};
    doubled_grant   = doubled_request & ~(doubled_request - 1'b1);
    weighted_grant  = doubled_grant[REQUESTERS-1:0] | doubled_grant[2*REQUESTERS-1:REQUESTERS];
  end

  assign weighted_valid = |weighted_request;

  // zero weights share whatever the weighted requesters leave
  logic [REQUESTERS-1:0] zero_grant;
  logic                  zero_valid;

  edg_rr_arbiter #(
      .WIDTH(REQUESTERS)
  ) u_zero_rr (
      .clk          (clk),
      .rst_n        (rst_n),
      .request_i    (zero_request),
      .advance_i    (advance_i && !weighted_valid),
      .grant_o      (zero_grant),
      .grant_valid_o(zero_valid)
  );

  assign grant_o       = weighted_valid ? weighted_grant : zero_grant;
  assign grant_valid_o = weighted_valid || zero_valid;

  // deficit after a grant, for a turn that goes on and for a new one. A new turn adds the weight
  // to what is left of the last, capped at two quanta, so that a requester cut short again and
  // again cannot bank a long burst.
  logic [REQUESTERS-1:0][DEFICIT_W-1:0] continue_deficit;
  logic [REQUESTERS-1:0][DEFICIT_W-1:0] start_deficit;
  logic [REQUESTERS-1:0]                continue_last;
  logic [REQUESTERS-1:0]                start_last;

  always_comb begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      continue_deficit[r] = deficit_q[r] - 1'b1;
      continue_last[r]    = (deficit_q[r] == DEFICIT_W'(1'b1));
      if (deficit_q[r] < DEFICIT_W'(weight_i[r])) begin
        start_deficit[r] = deficit_q[r] + DEFICIT_W'(weight_i[r]) - 1'b1;
      end else begin
        start_deficit[r] = {weight_i[r], 1'b0} - DEFICIT_W'(2'd2);
      end
      start_last[r] = (weight_i[r] == WEIGHT_W'(1'b1));
    end
  end

  // the granted requester
  logic                  turn_continues;
  logic                  turn_last;
  logic [ DEFICIT_W-1:0] deficit_next;
  logic [REQUESTERS-1:0] turn_pointer_next;

  always_comb begin
    turn_continues = turn_active_q && ((weighted_grant & turn_pointer_q & ~deficit_empty) != '0);
    turn_last      = 1'b0;
    deficit_next   = '0;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      if (weighted_grant[r]) begin
        turn_last    = turn_continues ? continue_last[r] : start_last[r];
        deficit_next = turn_continues ? continue_deficit[r] : start_deficit[r];
      end
    end
  end

  if (REQUESTERS > 1) begin : g_rotate
    assign turn_pointer_next = turn_last ?
        {weighted_grant[REQUESTERS-2:0], weighted_grant[REQUESTERS-1]} : weighted_grant;
  end else begin : g_single
    assign turn_pointer_next = weighted_grant;
  end

  // a holder whose deficit is cleared loses the rest of its turn, or it could start a fresh
  // turn in place again and again while first-class grants keep the pointer still
  logic                  holder_cleared;
  logic [REQUESTERS-1:0] holder_passed;

  assign holder_cleared = turn_active_q && ((turn_pointer_q & ~present_i) != '0);

  if (REQUESTERS > 1) begin : g_pass
    assign holder_passed = {turn_pointer_q[REQUESTERS-2:0], turn_pointer_q[REQUESTERS-1]};
  end else begin : g_stay
    assign holder_passed = turn_pointer_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_pointer_q <= REQUESTERS'(1);
      turn_active_q  <= 1'b0;
    end else if (advance_i && weighted_valid) begin
      turn_pointer_q <= turn_pointer_next;
      turn_active_q  <= !turn_last;
    end else if (holder_cleared) begin
      turn_pointer_q <= holder_passed;
      turn_active_q  <= 1'b0;
    end
  end

  // deficits, cleared while a requester has nothing queued
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_deficit
    assign deficit_empty[r]   = (deficit_q[r] == '0);
    assign deficit_granted[r] = advance_i && weighted_grant[r];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deficit_q[r] <= '0;
      end else if (deficit_granted[r]) begin
        deficit_q[r] <= deficit_next;
      end else if (!present_i[r]) begin
        deficit_q[r] <= '0;
      end
    end
  end

endmodule
