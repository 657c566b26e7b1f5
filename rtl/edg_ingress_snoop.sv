module edg_ingress_snoop
  import edg_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned TRACKERS = 192,
    localparam int unsigned SNOOPS = NUM_CHANNELS * TRACKERS,
    localparam int unsigned CHANNEL_INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1,
    localparam int unsigned ENTRY_INDEX_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1,
    localparam int unsigned ENTRY_SPAN = 2 ** ENTRY_INDEX_W,
    localparam int unsigned SNOOP_COUNT_W = $clog2(SNOOPS + 1)
) (
    input logic clk,
    input logic rst_n,

    // port state
    input logic                 flush_i,
    input logic                 active_i,
    input logic [TIMEOUT_W-1:0] timeout_i,

    // snoop at the port, outstanding from the next cycle
    input snoop_sent_t set_i,

    // answer at the port, looked up here and checked at I1
    input  logic                           capture_i0,
    input  logic          [SNOOP_ID_W-1:0] id_i0,
    input  logic                           answer_i1,
    input  logic          [SNOOP_ID_W-1:0] id_i1,
    input  logic                           clear_i1,
    output logic                           outstanding_i1_o,
    output snoop_answer_t                  fields_i1_o,

    output logic timeout_o
);

  typedef struct packed {
    logic          outstanding;
    snoop_answer_t fields;
    logic          period;
  } lookup_t;

  logic          [   NUM_CHANNELS-1:0][     TRACKERS-1:0] outstanding_q;
  logic          [   NUM_CHANNELS-1:0][     TRACKERS-1:0] expects_data_q;
  logic          [   NUM_CHANNELS-1:0][     TRACKERS-1:0] owner_slot_valid_q;
  logic          [   NUM_CHANNELS-1:0][     TRACKERS-1:0] owner_slot_q;
  logic          [   NUM_CHANNELS-1:0][     TRACKERS-1:0] period_q;

  logic          [   CHANNEL_ID_W-1:0]                    channel_i0;
  logic          [   TRACKER_ID_W-1:0]                    entry_i0;
  logic          [CHANNEL_INDEX_W-1:0]                    channel_index_i0;
  logic          [  ENTRY_INDEX_W-1:0]                    entry_index_i0;
  logic                                                   in_range_i0;
  lookup_t       [   NUM_CHANNELS-1:0][   ENTRY_SPAN-1:0] lookup_span;
  lookup_t                                                lookup_i0;
  logic                                                   same_as_i1;
  logic                                                   outstanding_i0;
  logic                                                   outstanding_i1_q;
  snoop_answer_t                                          fields_i0;
  snoop_answer_t                                          fields_i1_q;
  logic                                                   period_i0;
  logic                                                   period_i1_q;

  logic          [   CHANNEL_ID_W-1:0]                    channel_i1;
  logic          [   TRACKER_ID_W-1:0]                    entry_i1;
  logic          [CHANNEL_INDEX_W-1:0]                    channel_index_i1;
  logic          [  ENTRY_INDEX_W-1:0]                    entry_index_i1;
  logic          [CHANNEL_INDEX_W-1:0]                    channel_index_set;
  logic          [  ENTRY_INDEX_W-1:0]                    entry_index_set;
  logic                                                   clear;
  logic                                                   set;
  logic                                                   set_period;

  // two periods of SNOOP_TIMEOUT cycles, a count of outstanding snoops each
  logic          [      TIMEOUT_W-1:0]                    limit_q;
  logic          [      TIMEOUT_W-1:0]                    period_count_q;
  logic                                                   enabled;
  logic                                                   boundary;
  logic                                                   current_q;
  logic          [                1:0][SNOOP_COUNT_W-1:0] count_q;
  logic          [                1:0]                    count_up;
  logic          [                1:0]                    count_down;
  logic                                                   previous_waiting;
  logic                                                   timeout_q;

  function automatic logic id_in_range(input logic [CHANNEL_ID_W-1:0] channel,
                                       input logic [TRACKER_ID_W-1:0] entry);
    return (32'(channel) < NUM_CHANNELS) && (32'(entry) < TRACKERS);
  endfunction

  // lookup at the port, an answer at I1 to the same snoop clears it first
  assign channel_i0 = id_i0[SNOOP_ID_W-1-:CHANNEL_ID_W];
  assign entry_i0 = id_i0[TRACKER_ID_W-1:0];
  assign in_range_i0 = id_in_range(channel_i0, entry_i0);
  assign channel_index_i0 = CHANNEL_INDEX_W'(channel_i0);
  assign entry_index_i0 = ENTRY_INDEX_W'(entry_i0);
  assign same_as_i1 = answer_i1 && (id_i1 == id_i0);

  // The lookup reads a copy padded to a power of two with empty entries, so an entry beyond
  // TRACKERS reads as not outstanding without a compare in front of the multiplexer.
  always_comb begin
    lookup_span = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      for (int unsigned e = 0; e < TRACKERS; e++) begin
        lookup_span[c][e].outstanding = outstanding_q[c][e];
        lookup_span[c][e].fields.expects_data = expects_data_q[c][e];
        lookup_span[c][e].fields.owner_slot_valid = owner_slot_valid_q[c][e];
        lookup_span[c][e].fields.owner_slot = owner_slot_q[c][e];
        lookup_span[c][e].period = period_q[c][e];
      end
    end
  end

  assign lookup_i0 = lookup_span[channel_index_i0][entry_index_i0];
  assign outstanding_i0 = lookup_i0.outstanding && in_range_i0 && !same_as_i1;
  assign fields_i0 = lookup_i0.fields;
  assign period_i0 = lookup_i0.period;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_i1_q <= 1'b0;
    end else if (capture_i0) begin
      outstanding_i1_q <= outstanding_i0;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_i0) begin
      fields_i1_q <= fields_i0;
      period_i1_q <= period_i0;
    end
  end

  assign outstanding_i1_o  = outstanding_i1_q;
  assign fields_i1_o       = fields_i1_q;

  // set by the snoop, cleared by its answer, emptied while the port is fatal
  assign channel_i1        = id_i1[SNOOP_ID_W-1-:CHANNEL_ID_W];
  assign entry_i1          = id_i1[TRACKER_ID_W-1:0];
  assign channel_index_i1  = CHANNEL_INDEX_W'(channel_i1);
  assign entry_index_i1    = ENTRY_INDEX_W'(entry_i1);
  assign channel_index_set = CHANNEL_INDEX_W'(set_i.channel);
  assign entry_index_set   = ENTRY_INDEX_W'(set_i.entry);
  assign clear             = clear_i1 && id_in_range(channel_i1, entry_i1);
  assign set               = set_i.valid && !flush_i && id_in_range(set_i.channel, set_i.entry);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (flush_i) begin
      outstanding_q <= '0;
    end else if (set || clear) begin
      if (clear) outstanding_q[channel_index_i1][entry_index_i1] <= 1'b0;
      if (set) outstanding_q[channel_index_set][entry_index_set] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (set) begin
      expects_data_q[channel_index_set][entry_index_set]     <= set_i.answer.expects_data;
      owner_slot_valid_q[channel_index_set][entry_index_set] <= set_i.answer.owner_slot_valid;
      owner_slot_q[channel_index_set][entry_index_set]       <= set_i.answer.owner_slot;
      period_q[channel_index_set][entry_index_set]           <= set_period;
    end
  end

  // Periods end every SNOOP_TIMEOUT cycles. A snoop counts in the period in which it left the
  // port, one that leaves in the last cycle of a period in the next, and the host times out
  // when the period before the one ending still holds a snoop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= '0;
    end else begin
      limit_q <= timeout_i;
    end
  end

  assign enabled  = limit_q != '0;
  assign boundary = enabled && (period_count_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_count_q <= '0;
      current_q      <= 1'b0;
    end else if (!enabled) begin
      period_count_q <= '0;
    end else if (boundary || (period_count_q >= limit_q)) begin
      // a lower limit from a commit restarts the period at once
      period_count_q <= limit_q - 1'b1;
      if (boundary) current_q <= !current_q;
    end else begin
      period_count_q <= period_count_q - 1'b1;
    end
  end

  assign set_period = boundary ? !current_q : current_q;

  always_comb begin
    count_up   = '0;
    count_down = '0;
    if (set) count_up[set_period] = 1'b1;
    if (clear) count_down[period_i1_q] = 1'b1;
  end

  for (genvar period = 0; period < 2; period++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[period] <= '0;
      end else if (flush_i) begin
        count_q[period] <= '0;
      end else if (count_up[period] != count_down[period]) begin
        count_q[period] <= count_up[period] ? count_q[period] + 1'b1 : count_q[period] - 1'b1;
      end
    end
  end

  // an answer at I1 in the boundary cycle still counts as in time
  assign previous_waiting = (count_q[!current_q] != '0) &&
      !((count_q[!current_q] == SNOOP_COUNT_W'(1)) && count_down[!current_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= 1'b0;
    end else begin
      timeout_q <= boundary && active_i && !flush_i && previous_waiting;
    end
  end

  assign timeout_o = timeout_q;

endmodule
