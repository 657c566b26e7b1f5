module edg_tracker_complete
  import edg_pkg::*;
#(
    parameter  int unsigned TRACKERS = 192,
    localparam int unsigned ENTRY_W  = (TRACKERS > 1) ? $clog2(TRACKERS) : 1
) (
    input logic clk,
    input logic rst_n,

    // axi4 responses, ids above the entry count are never issued and the checker asserts it
    input  logic                    mem_pool_bvalid_i,
    output logic                    pool_mem_bready_o,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [TRACKER_ID_W-1:0] mem_pool_bid_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [             1:0] mem_pool_bresp_i,
    input  logic                    mem_pool_rvalid_i,
    output logic                    pool_mem_rready_o,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [TRACKER_ID_W-1:0] mem_pool_rid_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [      DATA_W-1:0] mem_pool_rdata_i,
    input  logic [             1:0] mem_pool_rresp_i,
    input  logic                    mem_pool_ruser_i,

    // read-data buffer write port
    output logic                 complete_buffer_write_o,
    output logic   [ENTRY_W-1:0] complete_buffer_address_o,
    output rdata_t               complete_buffer_data_o,

    // entry fields, r side, b side, then the completion without a command
    output logic [COMPLETE_PORTS-1:0][    ENTRY_W-1:0] complete_entries_index_o,
    input  logic [COMPLETE_PORTS-1:0][  HOST_ID_W-1:0] entries_complete_host_i,
    input  logic [COMPLETE_PORTS-1:0]                  entries_complete_is_host_i,
    input  logic [COMPLETE_PORTS-1:0]                  entries_complete_is_eviction_i,
    input  logic [COMPLETE_PORTS-1:0]                  entries_complete_epoch_i,
    input  logic [COMPLETE_PORTS-1:0]                  entries_complete_first_class_i,
    // verilator lint_off UNUSEDSIGNAL
    // a commit without a command is never a log command
    input  logic [COMPLETE_PORTS-1:0][LOG_INDEX_W-1:0] entries_complete_log_index_i,
    // verilator lint_on UNUSEDSIGNAL

    // commands of a coherent commit, the last of which completes it
    input  command_kind_e sequencer_complete_kind_i,
    input  complete_t     sequencer_ready_quiet_i,
    input  complete_t     sequencer_complete_quiet_i,
    input  logic          sequencer_complete_done_i,
    output complete_t     complete_sequencer_prelim_o,
    output logic          complete_sequencer_failed_o,

    // completion at memory
    output complete_t   [COMPLETE_PORTS-1:0] tracker_hazard_complete_o,
    output epoch_done_t [COMPLETE_PORTS-1:0] tracker_extent_done_o,
    output logic        [COMPLETE_PORTS-1:0] tracker_arbiter_second_done_o,
    output complete_t                        tracker_filter_evicted_o,
    output logic                             complete_sequencer_evicting_o,

    // log commands, freed here and answered toward the trace logger
    output logic       [            1:0]              complete_entries_log_free_o,
    output logic       [            1:0][ENTRY_W-1:0] complete_entries_log_free_entry_o,
    output log_rdata_t                                tracker_log_rdata_o,
    output logic                                      tracker_log_write_done_o,
    output logic       [LOG_INDEX_W-1:0]              tracker_log_write_index_o,
    output logic       [            1:0]              tracker_log_write_resp_o,

    // ready-list pushes
    output logic [COMPLETE_PORTS-1:0]                complete_ready_push_o,
    output logic [COMPLETE_PORTS-1:0][  ENTRY_W-1:0] complete_ready_entry_o,
    output logic [COMPLETE_PORTS-1:0][HOST_ID_W-1:0] complete_ready_host_o,

    // completion status read by the response move
    input  logic   [ENTRY_W-1:0] move_complete_index_i,
    output error_e               complete_move_error_o,

    // events
    output logic complete_read_beat_o,
    output logic complete_mem_error_o,
    output logic complete_poison_o
);

  localparam int unsigned SIDE_R = COMPLETE_R;
  localparam int unsigned SIDE_B = COMPLETE_B;
  localparam int unsigned SIDE_QUIET = COMPLETE_QUIET;
  localparam int unsigned PENDING_W = TRACKER_COUNT_W + 1;

  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic [1:0]         resp;
  } beat_t;

  typedef struct packed {
    logic [ENTRY_W-1:0]   entry;
    logic [HOST_ID_W-1:0] host;
    logic                 is_host;
    logic                 is_eviction;
    logic                 epoch;
  } done_t;

  function automatic error_e error_of(input logic [1:0] resp);
    case (resp)
      AXI_RESP_SLVERR: return ERR_SLVERR;
      AXI_RESP_DECERR: return ERR_DECERR;
      default: return ERR_NONE;
    endcase
  endfunction

  // always ready once out of reset
  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign pool_mem_rready_o = ready_q;
  assign pool_mem_bready_o = ready_q;

  // c1, registered beats
  logic [1:0] beat1_valid_q;
  beat_t [1:0] beat1_q;
  logic [1:0][TRACKERS-1:0] beat1_hit_q;
  logic ruser1_q;
  logic [DATA_W-1:0] rdata1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat1_valid_q <= '0;
    end else begin
      beat1_valid_q <= {mem_pool_bvalid_i && ready_q, mem_pool_rvalid_i && ready_q};
    end
  end

  always_ff @(posedge clk) begin
    if (mem_pool_rvalid_i && ready_q) begin
      beat1_q[SIDE_R].entry <= mem_pool_rid_i[ENTRY_W-1:0];
      beat1_q[SIDE_R].resp <= mem_pool_rresp_i;
      beat1_hit_q[SIDE_R] <= TRACKERS'(1'b1) << mem_pool_rid_i[ENTRY_W-1:0];
      ruser1_q <= mem_pool_ruser_i;
      rdata1_q <= mem_pool_rdata_i;
    end
    if (mem_pool_bvalid_i && ready_q) begin
      beat1_q[SIDE_B].entry <= mem_pool_bid_i[ENTRY_W-1:0];
      beat1_q[SIDE_B].resp  <= mem_pool_bresp_i;
      beat1_hit_q[SIDE_B] <= TRACKERS'(1'b1) << mem_pool_bid_i[ENTRY_W-1:0];
    end
  end

  // The entry lookup takes its index from registers of its own, which load on every cycle, so
  // they are never merged with the beat registers and carry only the lookup's fan-out. Their
  // index equals the beat's whenever a beat is valid, and the fields are used only then.
  logic [1:0][ENTRY_W-1:0] lookup_entry_q;

  always_ff @(posedge clk) begin
    lookup_entry_q[SIDE_R] <= mem_pool_rid_i[ENTRY_W-1:0];
    lookup_entry_q[SIDE_B] <= mem_pool_bid_i[ENTRY_W-1:0];
  end

  // The completions leave for the hazard unit and the arbiter from a copy of the beat's index,
  // because those readers lie far from the tracker's own. The keep attribute stops synthesis
  // from joining the copy with beat1_q. The status updates here take the decoded beat1_hit_q.
  (* keep *) logic [1:0][ENTRY_W-1:0] complete_entry_q;

  always_ff @(posedge clk) begin
    if (mem_pool_rvalid_i && ready_q) complete_entry_q[SIDE_R] <= mem_pool_rid_i[ENTRY_W-1:0];
    if (mem_pool_bvalid_i && ready_q) complete_entry_q[SIDE_B] <= mem_pool_bid_i[ENTRY_W-1:0];
  end

  assign complete_buffer_write_o = beat1_valid_q[SIDE_R] && entries_complete_is_host_i[SIDE_R];
  assign complete_buffer_address_o = beat1_q[SIDE_R].entry;
  assign complete_buffer_data_o.poison = ruser1_q;
  assign complete_buffer_data_o.data = rdata1_q;

  // A write-back, or a poison write ahead of the commit's own access, is not the commit's last
  // command. Its b goes to the sequencer instead of completing the entry.
  logic [1:0] beat_final;
  logic prelim_b;
  logic b_failed;

  assign b_failed = error_of(beat1_q[SIDE_B].resp) != ERR_NONE;
  assign beat_final[SIDE_R] = 1'b1;
  assign beat_final[SIDE_B] = !((sequencer_complete_kind_i == COMMAND_WRITEBACK) &&
      !(entries_complete_is_eviction_i[SIDE_B] && !b_failed)) &&
      !((sequencer_complete_kind_i == COMMAND_POISON) && !entries_complete_is_eviction_i[SIDE_B]);
  assign prelim_b = beat1_valid_q[SIDE_B] && !beat_final[SIDE_B];

  always_comb begin
    complete_sequencer_prelim_o = '0;
    complete_sequencer_prelim_o.valid = prelim_b;
    complete_sequencer_prelim_o.entry[ENTRY_W-1:0] = beat1_q[SIDE_B].entry;
  end

  assign complete_sequencer_failed_o = b_failed;

  // completion status per entry, the code of the first failed command of the commit
  error_e error_q[TRACKERS];
  logic [TRACKERS-1:0] failed_q;
  logic [1:0] error_write;
  logic ready_quiet;
  logic [ENTRY_W-1:0] ready_quiet_entry;

  assign ready_quiet = sequencer_ready_quiet_i.valid;
  assign ready_quiet_entry = sequencer_ready_quiet_i.entry[ENTRY_W-1:0];

  for (genvar side = 0; side < 2; side++) begin : g_error_write
    assign error_write[side] = beat1_valid_q[side] && ((failed_q & beat1_hit_q[side]) == '0);
  end

  error_e [1:0] beat_code;

  always_comb begin
    for (int unsigned side = 0; side < 2; side++) beat_code[side] = error_of(beat1_q[side].resp);
  end

  always_ff @(posedge clk) begin
    for (int unsigned side = 0; side < 2; side++) begin
      for (int unsigned e = 0; e < TRACKERS; e++) begin
        if (error_write[side] && beat1_hit_q[side][e]) error_q[e] <= beat_code[side];
      end
    end
    if (ready_quiet) error_q[ready_quiet_entry] <= ERR_NONE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q <= '0;
    end else begin
      for (int unsigned e = 0; e < TRACKERS; e++) begin
        if (prelim_b && b_failed && beat1_hit_q[SIDE_B][e]) failed_q[e] <= 1'b1;
        for (int unsigned side = 0; side < 2; side++) begin
          if (beat1_valid_q[side] && beat_final[side] && beat1_hit_q[side][e]) begin
            failed_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  assign complete_move_error_o = error_q[move_complete_index_i];

  // c2, entry fields of the completed entries
  logic  [1:0] done2_valid_q;
  done_t [1:0] done2_q;
  logic  [1:0] second_done2_q;

  for (genvar side = 0; side < 2; side++) begin : g_side
    assign complete_entries_index_o[side] = lookup_entry_q[side];
    assign tracker_hazard_complete_o[side].valid = beat1_valid_q[side] && beat_final[side];
    always_comb begin
      tracker_hazard_complete_o[side].entry = '0;
      tracker_hazard_complete_o[side].entry[ENTRY_W-1:0] = complete_entry_q[side];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done2_valid_q[side]  <= 1'b0;
        second_done2_q[side] <= 1'b0;
      end else begin
        done2_valid_q[side] <= beat1_valid_q[side] && beat_final[side];
        second_done2_q[side] <= beat1_valid_q[side] && beat_final[side] &&
            !entries_complete_first_class_i[side] && !entries_complete_is_eviction_i[side];
      end
    end

    always_ff @(posedge clk) begin
      if (beat1_valid_q[side]) begin
        done2_q[side].entry <= beat1_q[side].entry;
        done2_q[side].host <= entries_complete_host_i[side];
        done2_q[side].is_host <= entries_complete_is_host_i[side];
        done2_q[side].is_eviction <= entries_complete_is_eviction_i[side];
        done2_q[side].epoch <= entries_complete_epoch_i[side];
      end
    end

    assign tracker_extent_done_o[side].valid = done2_valid_q[side] && done2_q[side].is_host;
    assign tracker_extent_done_o[side].host = done2_q[side].host;
    assign tracker_extent_done_o[side].epoch = done2_q[side].epoch;
    assign tracker_arbiter_second_done_o[side] = second_done2_q[side];
    assign complete_ready_push_o[side] = done2_valid_q[side] && done2_q[side].is_host;
    assign complete_entries_log_free_o[side] = done2_valid_q[side] && !done2_q[side].is_host &&
        !done2_q[side].is_eviction;
    assign complete_entries_log_free_entry_o[side] = done2_q[side].entry;
    assign complete_ready_entry_o[side] = done2_q[side].entry;
    assign complete_ready_host_o[side] = done2_q[side].host;
  end

  // The CMP of a host commit without a command of its own joins the ready list in the cycle the
  // hazard unit releases the commit, and the commit completes in the next cycle, when the issue
  // register gives it up. An eviction without a command completes when its answers are in.
  logic quiet2_valid_q;
  logic quiet2_second_q;
  logic [HOST_ID_W-1:0] quiet2_host_q;
  logic quiet2_epoch_q;

  assign complete_entries_index_o[SIDE_QUIET] = ready_quiet_entry;
  assign complete_ready_push_o[SIDE_QUIET] = ready_quiet && entries_complete_is_host_i[SIDE_QUIET];
  assign complete_ready_entry_o[SIDE_QUIET] = ready_quiet_entry;
  assign complete_ready_host_o[SIDE_QUIET] = entries_complete_host_i[SIDE_QUIET];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet2_valid_q  <= 1'b0;
      quiet2_second_q <= 1'b0;
    end else begin
      quiet2_valid_q <= ready_quiet && entries_complete_is_host_i[SIDE_QUIET];
      quiet2_second_q <= ready_quiet && entries_complete_is_host_i[SIDE_QUIET] &&
          !entries_complete_first_class_i[SIDE_QUIET];
    end
  end

  always_ff @(posedge clk) begin
    if (ready_quiet) begin
      quiet2_host_q  <= entries_complete_host_i[SIDE_QUIET];
      quiet2_epoch_q <= entries_complete_epoch_i[SIDE_QUIET];
    end
  end

  assign tracker_hazard_complete_o[SIDE_QUIET] = sequencer_complete_quiet_i;
  assign tracker_extent_done_o[SIDE_QUIET].valid = quiet2_valid_q;
  assign tracker_extent_done_o[SIDE_QUIET].host = quiet2_host_q;
  assign tracker_extent_done_o[SIDE_QUIET].epoch = quiet2_epoch_q;
  assign tracker_arbiter_second_done_o[SIDE_QUIET] = quiet2_second_q;

  // eviction entries leave at their completion, at most one in a cycle
  logic evicted_b;
  logic evicted_quiet;
  logic [ENTRY_W-1:0] quiet_entry;

  assign quiet_entry = sequencer_complete_quiet_i.entry[ENTRY_W-1:0];
  assign evicted_b = done2_valid_q[SIDE_B] && done2_q[SIDE_B].is_eviction;
  assign evicted_quiet = sequencer_complete_done_i;
  assign complete_sequencer_evicting_o = evicted_b;

  always_comb begin
    tracker_filter_evicted_o = '0;
    tracker_filter_evicted_o.valid = evicted_b || evicted_quiet;
    tracker_filter_evicted_o.entry[ENTRY_W-1:0] = evicted_b ? done2_q[SIDE_B].entry : quiet_entry;
  end

  // An r and a b error in one cycle are counted one after the other, so the
  // per-cycle event loses none.
  logic [PENDING_W-1:0] error_pending_q;
  logic [PENDING_W-1:0] error_pending_sum;
  logic mem_error_q;
  logic [1:0] beat_error;

  for (genvar side = 0; side < 2; side++) begin : g_error
    assign beat_error[side] = beat1_valid_q[side] && (error_of(beat1_q[side].resp) != ERR_NONE);
  end

  assign error_pending_sum = error_pending_q + PENDING_W'(beat_error[SIDE_R]) +
      PENDING_W'(beat_error[SIDE_B]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_pending_q <= '0;
      mem_error_q <= 1'b0;
    end else begin
      mem_error_q <= (error_pending_sum != '0);
      if (error_pending_sum != '0) error_pending_q <= error_pending_sum - 1'b1;
    end
  end

  // The entry lookup that tells a log command from a host one fills c1, so log read
  // data is held one more stage and leaves with the entry's release in c2. Every r beat
  // loads the stage, to keep the lookup off the enable of the wide data register, and
  // the data is valid only with the release of a log entry.
  logic [LOG_INDEX_W-1:0] log_index2_q;
  logic [1:0] log_resp2_q;
  logic log_poison2_q;
  logic [DATA_W-1:0] log_data2_q;
  logic [LOG_INDEX_W-1:0] log_write_index2_q;
  logic [1:0] log_write_resp2_q;

  always_ff @(posedge clk) begin
    if (beat1_valid_q[SIDE_R]) begin
      log_index2_q  <= entries_complete_log_index_i[SIDE_R];
      log_resp2_q   <= beat1_q[SIDE_R].resp;
      log_poison2_q <= ruser1_q;
      log_data2_q   <= rdata1_q;
    end
    if (beat1_valid_q[SIDE_B] && !entries_complete_is_host_i[SIDE_B]) begin
      log_write_index2_q <= entries_complete_log_index_i[SIDE_B];
      log_write_resp2_q  <= beat1_q[SIDE_B].resp;
    end
  end

  assign tracker_log_rdata_o.valid = complete_entries_log_free_o[SIDE_R];
  assign tracker_log_rdata_o.index = log_index2_q;
  assign tracker_log_rdata_o.resp = log_resp2_q;
  assign tracker_log_rdata_o.poison = log_poison2_q;
  assign tracker_log_rdata_o.data = log_data2_q;
  assign tracker_log_write_done_o = complete_entries_log_free_o[SIDE_B];
  assign tracker_log_write_index_o = log_write_index2_q;
  assign tracker_log_write_resp_o = log_write_resp2_q;

  assign complete_read_beat_o = beat1_valid_q[SIDE_R];
  assign complete_poison_o = beat1_valid_q[SIDE_R] && ruser1_q;
  assign complete_mem_error_o = mem_error_q;

endmodule
