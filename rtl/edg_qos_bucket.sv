module edg_qos_bucket
  import edg_pkg::*;
#(
    parameter int unsigned DEBIT_W    = 1,
    parameter int unsigned DEBT_LINES = 65536,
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

  // The floor is DEBT_LINES lines below zero. Only a level less than 2^DEBIT_W lines above it
  // can be debited past it, and there the low bits of the level are its height over the floor,
  // so the floor must be a multiple of 2^DEBIT_W lines.
  localparam logic signed [LEVEL_W-1:0] FLOOR = -($signed(LEVEL_W'(DEBT_LINES)) <<< RATE_FRAC_W);
  localparam int unsigned NEAR_W = DEBIT_W + RATE_FRAC_W;
  localparam int unsigned HEIGHT_SUM_W = ((NEAR_W > RATE_W) ? NEAR_W : RATE_W) + 1;
  localparam int unsigned HEIGHT_LINES_W = HEIGHT_SUM_W - RATE_FRAC_W;
  localparam int unsigned FLOOR_LIMIT = 1 << (LEVEL_W - RATE_FRAC_W - 2);

  if (DEBT_LINES == 0 || DEBT_LINES > FLOOR_LIMIT || DEBT_LINES % (1 << DEBIT_W) != 0) begin
    : g_bad_floor
    $error("edg_qos_bucket: DEBT_LINES must be a non-zero multiple of 2^DEBIT_W up to 2^16");
  end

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
  // the refill add, the cap compare, the capped value and the short floor test are computed
  // side by side, so the loop holds one carry chain
  logic signed [       LEVEL_W-1:0] level_q;
  logic signed [       LEVEL_W-1:0] debit;
  logic signed [       LEVEL_W-1:0] refill;
  logic signed [       LEVEL_W-1:0] capped;
  logic signed [       LEVEL_W-1:0] level_next;
  logic                             over_cap;
  logic                             near_floor;
  logic        [  HEIGHT_SUM_W-1:0] height;
  logic        [  HEIGHT_SUM_W-1:0] height_rate;
  logic        [HEIGHT_LINES_W-1:0] height_lines;
  logic                             under_floor;
  logic                             ok_next;
  logic                             ok_q;
  logic                             rate_seen_q;

  // The bucket starts full. Its depth is configuration, not a constant, so the
  // first cycle out of reset loads it.
  logic                             fill_q;

  assign debit = $signed(LEVEL_W'(debit_i)) <<< RATE_FRAC_W;
  assign refill = level_q + rate_q - debit;
  assign capped = cap_q - debit;
  assign over_cap = level_q > threshold_q;
  assign near_floor = level_q[LEVEL_W-1:NEAR_W] == FLOOR[LEVEL_W-1:NEAR_W];
  assign height = HEIGHT_SUM_W'(level_q[NEAR_W-1:0]);
  assign height_rate = HEIGHT_SUM_W'(rate_q[RATE_W-1:0]);
  assign height_lines = HEIGHT_LINES_W'((height + height_rate) >> RATE_FRAC_W);
  assign under_floor = near_floor && (height_lines < HEIGHT_LINES_W'(debit_i));
  assign level_next = fill_q ? config_cap : (under_floor ? FLOOR : (over_cap ? capped : refill));
  assign ok_next = (level_next >= ONE_LINE) && (!NEEDS_RATE || rate_active_q);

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
