module edg_qos_bucket
  import edg_pkg::*;
#(
    parameter int unsigned DEBIT_W    = 1,
    parameter bit          NEEDS_RATE = 1'b0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic        [ RATE_W-1:0] config_rate_i,
    input  logic        [DEPTH_W-1:0] config_depth_i,
    input  logic        [DEBIT_W-1:0] debit_i,
    output logic                      ok_o,
    output logic                      rate_active_o,
    output logic signed [LEVEL_W-1:0] level_o
);

  localparam logic signed [LEVEL_W-1:0] ONE_LINE = LEVEL_W'(1) <<< RATE_FRAC_W;

  // configuration stage
  logic signed [LEVEL_W-1:0] rate_q;
  logic signed [LEVEL_W-1:0] cap_q;
  logic signed [LEVEL_W-1:0] threshold_q;
  logic                      rate_active_q;
  logic signed [LEVEL_W-1:0] config_rate;
  logic signed [LEVEL_W-1:0] config_cap;

  assign config_rate = $signed(LEVEL_W'(config_rate_i));
  assign config_cap  = $signed(LEVEL_W'(config_depth_i)) <<< RATE_FRAC_W;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q        <= '0;
      cap_q         <= '0;
      threshold_q   <= '0;
      rate_active_q <= 1'b0;
    end else begin
      rate_q        <= config_rate;
      cap_q         <= config_cap;
      threshold_q   <= config_cap - config_rate;
      rate_active_q <= (config_rate_i != '0);
    end
  end

  // level update
  // the refill add, the cap compare and the capped value are computed side by side, so the
  // loop holds one carry chain
  logic signed [LEVEL_W-1:0] level_q;
  logic signed [LEVEL_W-1:0] debit;
  logic signed [LEVEL_W-1:0] refill;
  logic signed [LEVEL_W-1:0] capped;
  logic signed [LEVEL_W-1:0] level_next;
  logic                      over_cap;
  logic                      ok_next;
  logic                      ok_q;
  logic                      rate_seen_q;

  // The bucket starts full. Its depth is configuration, not a constant, so the
  // first cycle out of reset loads it.
  logic                      fill_q;

  assign debit      = $signed(LEVEL_W'(debit_i)) <<< RATE_FRAC_W;
  assign refill     = level_q + rate_q - debit;
  assign capped     = cap_q - debit;
  assign over_cap   = level_q > threshold_q;
  assign level_next = fill_q ? config_cap : (over_cap ? capped : refill);
  assign ok_next    = (level_next >= ONE_LINE) && (!NEEDS_RATE || rate_active_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q      <= 1'b1;
      level_q     <= '0;
      ok_q        <= 1'b0;
      rate_seen_q <= 1'b0;
    end else begin
      fill_q      <= 1'b0;
      level_q     <= level_next;
      ok_q        <= ok_next;
      rate_seen_q <= rate_active_q;
    end
  end

  assign ok_o          = ok_q;
  assign rate_active_o = rate_seen_q;
  assign level_o       = level_q;

endmodule
