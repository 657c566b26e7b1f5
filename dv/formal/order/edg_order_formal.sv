module edg_order_formal
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS = 2,
    parameter  int unsigned TRACKERS  = 4,
    parameter  bit          COHERENT  = 1'b1,
    localparam int unsigned ENTRY_W   = (TRACKERS > 1) ? $clog2(TRACKERS) : 1
) (
    input logic clk,

    // picks of the arbiter, registered below as its grant
    input logic                      pick_i,
    input logic [REQUESTER_ID_W-1:0] pick_requester_i,
    input logic [   POOL_LINE_W-1:0] pick_line_i,
    input logic [      OPCODE_W-1:0] pick_opcode_i,
    input logic                      pick_strict_i,
    input logic                      pick_first_class_i,
    input logic [         TAG_W-1:0] pick_tag_i,
    input logic [   DATA_SLOT_W-1:0] pick_slot_i,

    // the watched pair is chosen at its grants
    input logic watch_first_i,
    input logic watch_second_i,

    // memory slave
    input logic                    mem_awready_i,
    input logic                    mem_wready_i,
    input logic                    mem_arready_i,
    input logic                    mem_bvalid_i,
    input logic [TRACKER_ID_W-1:0] mem_bid_i,
    input logic [             1:0] mem_bresp_i,
    input logic                    mem_rvalid_i,
    input logic [TRACKER_ID_W-1:0] mem_rid_i,
    input logic [             1:0] mem_rresp_i,
    input logic                    mem_ruser_i,

    // staging queues of the response unit, and the hosts short of tags
    input logic [NUM_HOSTS-1:0] staging_pop_i,
    input logic [NUM_HOSTS-1:0] tags_short_i,

    // configuration, free in every cycle
    input logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] reserve_i,
    input logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] cap_i,
    input logic [TRACKER_COUNT_W-1:0]                log_reserve_i,
    input logic [TRACKER_COUNT_W-1:0]                evict_reserve_i,
    input logic [NUM_HOSTS-1:0]                      fatal_i
);

  localparam logic [REQUESTER_ID_W-1:0] LOG_REQUESTER = REQUESTER_ID_W'(NUM_HOSTS);

  // entry phases of the channel model
  localparam logic [3:0] PHASE_H2 = 4'd2;
  localparam logic [3:0] PHASE_QUEUED = 4'd7;
  localparam logic [3:0] PHASE_SENT = 4'd8;
  localparam logic [3:0] PHASE_BEAT = 4'd9;

  // reset in the first cycle
  logic out_of_reset_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) out_of_reset_q <= 1'b1;

  assign rst_n = out_of_reset_q;

  // hazard unit and tracker of one channel
  grant_t grant_q;
  complete_t [COMPLETE_PORTS-1:0] complete;
  logic hazard_ready;
  logic [NUM_HOSTS-1:0] entry_ok;
  logic log_entry_ok;
  logic [TRACKER_ID_W-1:0] free_entry;
  response_t response;
  logic [HOST_ID_W-1:0] response_host;
  logic [NUM_HOSTS-1:0] staging_credit_q;
  logic arvalid;
  logic [TRACKER_ID_W-1:0] arid;
  logic awvalid;
  logic [TRACKER_ID_W-1:0] awid;
  logic ar_take;
  logic aw_take;
  logic r_take;
  logic b_take;

  // With COHERENT set the tracker is built as with the filter, but no grant below is coherent
  // or an eviction and no plan or answer arrives, so the order of coherent commits and their
  // snoops is not proved here. The proof shows that the snoop sequencer leaves every other
  // command in order. The build without the filter is proved too, because the tag proof takes
  // its channel lemmas as given.
  // verilator lint_off PINCONNECTEMPTY
  edg_formal_channel #(
      .NUM_HOSTS(NUM_HOSTS),
      .TRACKERS (TRACKERS),
      .COHERENT (COHERENT)
  ) u_channel (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_i          (pick_i),
      .alloc_requester_i(pick_requester_i),
      .grant_i          (grant_q),
      .entry_ok_o       (entry_ok),
      .log_entry_ok_o   (log_entry_ok),
      .evict_entry_ok_o (),
      .free_entry_o     (free_entry),
      .hazard_ready_o   (hazard_ready),
      .second_done_o    (),
      .complete_o       (complete),
      .extent_done_o    (),
      .reserve_i        (reserve_i),
      .cap_i            (cap_i),
      .log_reserve_i    (log_reserve_i),
      .evict_reserve_i  (evict_reserve_i),
      .fatal_i          (fatal_i),
      .wdata_read_o     (),
      .wdata_i          ('0),
      .response_o       (response),
      .response_host_o  (response_host),
      .snoop_held_o     (),
      .response_credit_i(staging_credit_q),
      .tags_short_i     (tags_short_i),
      .mem_awready_i    (mem_awready_i),
      .mem_wready_i     (mem_wready_i),
      .mem_arready_i    (mem_arready_i),
      .mem_bvalid_i     (mem_bvalid_i),
      .mem_bid_i        (mem_bid_i),
      .mem_bresp_i      (mem_bresp_i),
      .mem_rvalid_i     (mem_rvalid_i),
      .mem_rid_i        (mem_rid_i),
      .mem_rresp_i      (mem_rresp_i),
      .mem_ruser_i      (mem_ruser_i),
      .arvalid_o        (arvalid),
      .arid_o           (arid),
      .awvalid_o        (awvalid),
      .awid_o           (awid),
      .ar_take_o        (ar_take),
      .aw_take_o        (aw_take),
      .r_take_o         (r_take),
      .b_take_o         (b_take)
  );
  // verilator lint_on PINCONNECTEMPTY

  // the arbiter: one pick per cycle, registered as the grant with the offered entry
  logic hazard_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hazard_ready_q <= 1'b0;
      grant_q.valid  <= 1'b0;
    end else begin
      hazard_ready_q <= hazard_ready;
      grant_q.valid  <= pick_i;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_i) begin
      grant_q.header         <= '0;
      grant_q.requester      <= pick_requester_i;
      grant_q.header.opcode  <= opcode_e'(pick_opcode_i);
      grant_q.header.tag     <= pick_tag_i;
      grant_q.header.line    <= pick_line_i;
      grant_q.header.arrival <= '0;
      grant_q.header.slot    <= pick_slot_i;
      grant_q.header.epoch   <= 1'b0;
      grant_q.seq            <= '0;
      grant_q.first_class    <= pick_first_class_i;
      grant_q.strict         <= pick_strict_i;
      grant_q.logged         <= 1'b0;
      grant_q.entry          <= free_entry;
    end
  end

  logic pick_host;
  logic pick_allowed;

  assign pick_host = pick_requester_i < LOG_REQUESTER;

  always_comb begin
    pick_allowed = log_entry_ok && (pick_requester_i == LOG_REQUESTER);
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (entry_ok[h] && (pick_requester_i == REQUESTER_ID_W'(h))) pick_allowed = 1'b1;
    end
  end

  // host opcodes are RD, WR and WRM, log commands RD and WR, and only hosts are strict
  always_comb begin
    if (!rst_n) assume (!pick_i);
    if (pick_i) begin
      assume (pick_allowed && hazard_ready_q);
      assume (pick_host ? (pick_opcode_i <= OPCODE_W'(OP_WRM)) :
              (pick_opcode_i <= OPCODE_W'(OP_WR)));
      assume (!pick_strict_i || pick_host);
    end
  end

  // commands from their grant to their completion
  logic [TRACKERS-1:0] grant_hit;
  logic [TRACKERS-1:0] complete_hit;
  logic [TRACKERS-1:0] inflight_q;
  logic [TRACKERS-1:0] inflight_strict_q;
  logic [TRACKERS-1:0] inflight_host_q;
  logic [POOL_LINE_W-1:0] inflight_line_q[TRACKERS];

  always_comb begin
    for (int unsigned e = 0; e < TRACKERS; e++) begin
      grant_hit[e] = grant_q.valid && (grant_q.entry == TRACKER_ID_W'(e));
      complete_hit[e] = 1'b0;
      for (int unsigned k = 0; k < COMPLETE_PORTS; k++) begin
        if (complete[k].valid && (complete[k].entry == TRACKER_ID_W'(e))) complete_hit[e] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) inflight_q <= '0;
    else inflight_q <= (inflight_q & ~complete_hit) | grant_hit;
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < TRACKERS; e++) begin
      if (grant_hit[e]) begin
        inflight_line_q[e] <= grant_q.header.line;
        inflight_strict_q[e] <= grant_q.strict;
        inflight_host_q[e] <= grant_q.requester != LOG_REQUESTER;
      end
    end
  end

  // Capture rule: a strict grant finds no command of its line in flight, and the start drain
  // leaves no live host command in flight.
  logic strict_line_busy;
  logic strict_live_busy;

  always_comb begin
    strict_line_busy = 1'b0;
    strict_live_busy = 1'b0;
    for (int unsigned e = 0; e < TRACKERS; e++) begin
      if (inflight_q[e] && (inflight_line_q[e] == grant_q.header.line)) strict_line_busy = 1'b1;
      if (inflight_q[e] && inflight_host_q[e] && !inflight_strict_q[e]) strict_live_busy = 1'b1;
    end
    if (grant_q.valid && grant_q.strict) assume (!strict_line_busy && !strict_live_busy);
  end

  // staging queues: each response takes a place, and a pop returns its credit a cycle later
  logic [NUM_HOSTS-1:0][2:0] staging_count_q;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_staging
    logic push;
    logic pop;

    assign push = response.valid && (response_host == HOST_ID_W'(h));
    assign pop  = staging_pop_i[h] && (staging_count_q[h] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        staging_count_q[h]  <= '0;
        staging_credit_q[h] <= 1'b0;
      end else begin
        staging_count_q[h]  <= staging_count_q[h] + 3'(push) - 3'(pop);
        staging_credit_q[h] <= pop;
      end
    end
  end

  // watched pair
  typedef enum logic [1:0] {
    WATCH_IDLE    = 2'd0,
    WATCH_GRANTED = 2'd1,
    WATCH_SENT    = 2'd2,
    WATCH_DONE    = 2'd3
  } watch_e;

  watch_e first_q;
  watch_e second_q;
  logic [ENTRY_W-1:0] first_entry_q;
  logic [ENTRY_W-1:0] second_entry_q;
  logic [POOL_LINE_W-1:0] first_line_q;
  logic [POOL_LINE_W-1:0] second_line_q;
  logic first_strict_q;
  logic second_strict_q;
  logic second_behind_q;
  logic same_line;
  logic first_sent;
  logic first_done;
  logic second_sent;
  logic second_presented;
  logic [ENTRY_W-1:0] grant_entry;
  logic first_take;
  logic second_take;

  assign grant_entry = grant_q.entry[ENTRY_W-1:0];
  assign first_take = grant_q.valid && watch_first_i && (first_q == WATCH_IDLE);
  assign second_take = grant_q.valid && watch_second_i && (first_q != WATCH_IDLE) &&
      (second_q == WATCH_IDLE);

  assign first_sent = ((ar_take && (arid[ENTRY_W-1:0] == first_entry_q)) ||
      (aw_take && (awid[ENTRY_W-1:0] == first_entry_q))) && (first_q == WATCH_GRANTED);
  assign first_done = ((r_take && (mem_rid_i[ENTRY_W-1:0] == first_entry_q)) ||
      (b_take && (mem_bid_i[ENTRY_W-1:0] == first_entry_q))) && (first_q == WATCH_SENT);
  assign second_presented = ((arvalid && (arid[ENTRY_W-1:0] == second_entry_q)) ||
      (awvalid && (awid[ENTRY_W-1:0] == second_entry_q))) && (second_q == WATCH_GRANTED);
  assign second_sent = second_presented && (ar_take || aw_take);
  assign same_line = second_line_q == first_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q  <= WATCH_IDLE;
      second_q <= WATCH_IDLE;
    end else begin
      if (first_take) first_q <= WATCH_GRANTED;
      else if (first_sent) first_q <= WATCH_SENT;
      else if (first_done) first_q <= WATCH_DONE;
      if (second_take) second_q <= WATCH_GRANTED;
      else if (second_sent) second_q <= WATCH_SENT;
    end
  end

  always_ff @(posedge clk) begin
    if (first_take) begin
      first_entry_q  <= grant_entry;
      first_line_q   <= grant_q.header.line;
      first_strict_q <= grant_q.strict;
    end
    if (second_take) begin
      second_entry_q  <= grant_entry;
      second_line_q   <= grant_q.header.line;
      second_strict_q <= grant_q.strict;
      second_behind_q <= first_q != WATCH_DONE;
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      // one line: in grant order, each after the earlier one completed
      if (second_presented && same_line) assert (first_q == WATCH_DONE);
      // strict issue: nothing committed later goes ahead of a strict command
      if (second_presented && first_strict_q) assert (first_q inside {WATCH_SENT, WATCH_DONE});
    end
  end

`ifdef EDG_FORMAL_LEMMAS

  // lemmas: the watched commands and the commands in flight against the entry phases
  always_comb begin
    if (rst_n) begin
      for (int unsigned e = 0; e < TRACKERS; e++) begin
        assert (inflight_q[e] == (u_channel.phase_q[e] inside {[PHASE_H2 : PHASE_BEAT]}));
        if (inflight_q[e]) begin
          assert (inflight_line_q[e] == u_channel.line_q[e]);
          assert (inflight_strict_q[e] == u_channel.strict_q[e]);
          assert (inflight_host_q[e] == (u_channel.requester_q[e] != LOG_REQUESTER));
        end
      end
      if (first_q inside {WATCH_GRANTED, WATCH_SENT}) begin
        assert (u_channel.line_q[first_entry_q] == first_line_q);
        assert (u_channel.strict_q[first_entry_q] == first_strict_q);
      end
      if (first_q == WATCH_GRANTED) begin
        assert (u_channel.phase_q[first_entry_q] inside {[PHASE_H2 : PHASE_QUEUED]});
      end
      if (first_q == WATCH_SENT) assert (u_channel.phase_q[first_entry_q] == PHASE_SENT);
      if (second_q != WATCH_IDLE) assert (first_q != WATCH_IDLE);
      if (second_q == WATCH_GRANTED) begin
        assert (u_channel.phase_q[second_entry_q] inside {[PHASE_H2 : PHASE_QUEUED]});
        assert (u_channel.line_q[second_entry_q] == second_line_q);
        assert (u_channel.strict_q[second_entry_q] == second_strict_q);
        if (first_q inside {WATCH_GRANTED, WATCH_SENT}) begin
          assert (u_channel.older_q[first_entry_q][second_entry_q]);
        end
      end
    end
  end

`endif

  // the watched cases happen
  always_comb begin
    if (rst_n) begin
      cover (second_presented && same_line && second_behind_q);
      cover (second_presented && same_line && first_strict_q && second_strict_q);
      cover (second_presented && !same_line && first_strict_q && !second_strict_q &&
             second_behind_q);
      cover (complete[0].valid && complete[1].valid);
    end
  end

endmodule
