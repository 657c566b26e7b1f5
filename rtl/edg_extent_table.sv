module edg_extent_table
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS    = 8,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter bit          COHERENT     = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // lookups, one per host and cycle
    input  extent_lookup_t [NUM_HOSTS-1:0] ingress_extent_lookup_i,
    output extent_result_t [NUM_HOSTS-1:0] extent_ingress_result_o,
    input  epoch_event_t   [NUM_HOSTS-1:0] ingress_extent_drop_i,
    output logic           [NUM_HOSTS-1:0] extent_ingress_write_pending_o,
    output logic           [NUM_HOSTS-1:0] extent_ingress_stall_o,
    input  logic           [NUM_HOSTS-1:0] ingress_extent_idle_i,
    output logic                           extent_init_done_o,

    // completions of every channel
    input epoch_done_t [NUM_CHANNELS-1:0][COMPLETE_PORTS-1:0] tracker_extent_done_i,

    // filter walk of a coherent release, and the host extent index of every coherent add
    output extent_walk_t                      extent_filter_walk_o,
    input  walk_done_t     [NUM_CHANNELS-1:0] filter_extent_walk_done_i,
    output reverse_write_t                    extent_filter_reverse_o,

    // commands
    input  logic                                regs_extent_command_valid_i,
    input  extent_command_t                     regs_extent_command_i,
    input  logic            [POOL_EXTENT_W-1:0] regs_extent_trace_base_i,
    output extent_state_t                       extent_regs_state_o,
    output logic                                extent_regs_done_o
);

  localparam int unsigned MAP_ADDR_W = $clog2(MAP_WORDS);
  localparam int unsigned ENTRY_W = $bits(extent_entry_t);
  localparam int unsigned HALF_W = MAP_WORD_W / 2;
  localparam int unsigned DONE_PORTS = COMPLETE_PORTS * NUM_CHANNELS;
  localparam int unsigned DONE_COUNT_W = $clog2(DONE_PORTS + 1);
  localparam int unsigned DELTA_W = DONE_COUNT_W + 2;
  localparam int unsigned COUNT_SUM_W = EPOCH_COUNT_W + 2;

  typedef enum logic [3:0] {
    CMD_IDLE,
    CMD_READ,
    CMD_CAPTURE,
    CMD_CHECK,
    CMD_WRITE,
    CMD_SETTLE,
    CMD_DRAIN,
    CMD_WALK,
    CMD_REVERSE,
    CMD_VERIFY
  } command_state_e;

  typedef logic [NUM_HOSTS-1:0] host_mask_t;

  // map clear after reset
  logic [MAP_ADDR_W-1:0] clear_index_q;
  logic                  init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_index_q <= '0;
      init_done_q   <= 1'b0;
    end else if (!init_done_q) begin
      clear_index_q <= clear_index_q + 1'b1;
      if (clear_index_q == MAP_ADDR_W'(MAP_WORDS - 1)) init_done_q <= 1'b1;
    end
  end

  assign extent_init_done_o = init_done_q;

  // command registers
  command_state_e                      state_q;
  command_state_e                      state_next;
  extent_cmd_e                         cmd_q;
  host_mask_t                          owners_q;
  logic           [EXTENT_INDEX_W-1:0] index_q;
  extent_entry_t                       new_entry_q;

  host_mask_t                          command_owners;
  logic                                command_idle;
  logic                                command_known;
  logic                                command_accept;
  logic                                command_refuse;
  extent_status_e                      refuse_status;
  logic                                command_trace;
  logic                                trace_q;
  logic                                command_is_add;
  extent_entry_t                       command_entry;

  assign command_idle = (state_q == CMD_IDLE);
  assign command_owners = regs_extent_command_i.owners[NUM_HOSTS-1:0];
  assign command_known  = (regs_extent_command_i.cmd == EXT_CMD_ADD)
                       || (regs_extent_command_i.cmd == EXT_CMD_RELEASE);

  assign command_is_add = (regs_extent_command_i.cmd == EXT_CMD_ADD);

  // a release writes an empty entry
  always_comb begin
    command_entry = '0;
    if (command_is_add) begin
      command_entry.valid       = 1'b1;
      command_entry.read        = regs_extent_command_i.read;
      command_entry.write       = regs_extent_command_i.write;
      command_entry.coherent    = regs_extent_command_i.coherent;
      command_entry.pool_extent = regs_extent_command_i.pool_extent;
    end
  end

  always_comb begin
    refuse_status = EXT_STATUS_OK;
    if (!init_done_q || !command_idle) begin
      refuse_status = EXT_STATUS_NOT_READY;
    end else if (command_owners == '0) begin
      refuse_status = EXT_STATUS_NO_OWNER;
    end
  end

  // The trace check is taken at the command write but reported after the map check,
  // because a busy map entry outranks it.
  assign command_trace = command_is_add && (regs_extent_trace_base_i != '0)
                      && (regs_extent_command_i.pool_extent >= regs_extent_trace_base_i);

  assign command_accept = regs_extent_command_valid_i && command_known
                       && (refuse_status == EXT_STATUS_OK);
  assign command_refuse = regs_extent_command_valid_i && command_known
                       && (refuse_status != EXT_STATUS_OK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q       <= EXT_CMD_NONE;
      owners_q    <= '0;
      index_q     <= '0;
      new_entry_q <= '0;
      trace_q     <= 1'b0;
    end else if (command_accept) begin
      cmd_q       <= regs_extent_command_i.cmd;
      owners_q    <= command_owners;
      index_q     <= regs_extent_command_i.index;
      new_entry_q <= command_entry;
      trace_q     <= command_trace;
    end
  end

  // owners' ram port
  logic owners_idle;
  logic port_request;
  logic port_taken;
  logic map_read;
  logic map_write;

  assign owners_idle = &(ingress_extent_idle_i | ~owners_q);
  assign port_request = (state_q == CMD_READ) || (state_q == CMD_WRITE);
  assign port_taken = port_request && owners_idle;
  assign map_read = port_taken && (state_q == CMD_READ);
  assign map_write = port_taken && (state_q == CMD_WRITE);

  assign extent_ingress_write_pending_o = owners_q & {NUM_HOSTS{
      (state_q == CMD_READ) || (state_q == CMD_CAPTURE) || (state_q == CMD_CHECK)
      || (state_q == CMD_REVERSE) || (state_q == CMD_VERIFY) || (state_q == CMD_WRITE)}};

  // the clear holds every port, a command only its owners'
  assign extent_ingress_stall_o = init_done_q ? (owners_q & {NUM_HOSTS{port_taken}}) : '1;

  // owners' words between read and write
  logic          [NUM_HOSTS-1:0][MAP_WORD_W-1:0] map_read_data;
  extent_entry_t [NUM_HOSTS-1:0]                 other_entry_q;
  extent_entry_t [NUM_HOSTS-1:0]                 target_entry_q;
  host_mask_t                                    target_valid;
  host_mask_t                                    target_coherent;
  host_mask_t                                    conflict_hosts;
  logic                                          conflict;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_capture
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        other_entry_q[h]  <= '0;
        target_entry_q[h] <= '0;
      end else if ((state_q == CMD_CAPTURE) && owners_q[h]) begin
        if (index_q[0]) begin
          other_entry_q[h]  <= map_read_data[h][ENTRY_W-1:0];
          target_entry_q[h] <= map_read_data[h][HALF_W+ENTRY_W-1:HALF_W];
        end else begin
          other_entry_q[h]  <= map_read_data[h][HALF_W+ENTRY_W-1:HALF_W];
          target_entry_q[h] <= map_read_data[h][ENTRY_W-1:0];
        end
      end
    end

    assign target_valid[h]    = target_entry_q[h].valid;
    assign target_coherent[h] = target_entry_q[h].coherent;
  end

  assign conflict_hosts = (cmd_q == EXT_CMD_ADD) ? (owners_q & target_valid)
                                                 : (owners_q & ~target_valid);
  assign conflict = |conflict_hosts;

  // A release is coherent when every owner's entry is coherent with one pool extent. Any other
  // mix is refused, so the first owner's entry names the pool extent.
  host_mask_t                     owner_first;
  host_mask_t                     coherent_hosts;
  host_mask_t                     pool_mismatch;
  logic       [POOL_EXTENT_W-1:0] release_pool_extent;
  logic                           release_mixed;
  logic                           release_coherent;
  logic                           release_clear_q;
  logic                           releasing_write;

  assign owner_first    = owners_q & (~owners_q + 1'b1);
  assign coherent_hosts = COHERENT ? (owners_q & target_coherent) : '0;

  always_comb begin
    release_pool_extent = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (owner_first[h]) release_pool_extent = target_entry_q[h].pool_extent;
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_pool_match
    assign pool_mismatch[h] = owners_q[h] && (target_entry_q[h].pool_extent != release_pool_extent);
  end

  assign release_mixed = (cmd_q == EXT_CMD_RELEASE) && (coherent_hosts != '0)
                      && ((coherent_hosts != owners_q) || (pool_mismatch != '0));
  assign release_coherent = (cmd_q == EXT_CMD_RELEASE) && (coherent_hosts != '0) && !release_mixed;

  // the first map write of a coherent release leaves the entries releasing, the second clears them
  assign releasing_write = release_coherent && !release_clear_q;

  // reverse map
  reverse_entry_t                     reverse_entry;
  host_mask_t                         reverse_owners;
  reverse_entry_t                     reverse_write_entry;
  host_mask_t                         reverse_write_owners;
  logic                               reverse_read;
  logic                               reverse_write;
  logic                               reverse_refused;
  logic                               release_shared;
  logic           [POOL_EXTENT_W-1:0] reverse_pool_extent;
  logic                               release_unmap;

  assign reverse_pool_extent = (cmd_q == EXT_CMD_ADD) ? new_entry_q.pool_extent
                                                      : release_pool_extent;
  assign reverse_read = (map_read && (cmd_q == EXT_CMD_ADD))
                     || ((state_q == CMD_CHECK) && release_coherent);
  assign reverse_write = (map_write && (cmd_q == EXT_CMD_ADD) && new_entry_q.coherent)
                      || release_unmap;
  assign reverse_write_entry = (cmd_q == EXT_CMD_ADD) ? '{present: 1'b1, index: index_q} : '0;
  assign reverse_write_owners = (cmd_q == EXT_CMD_ADD) ? owners_q : '0;

  if (COHERENT) begin : g_reverse
    edg_extent_reverse #(
        .NUM_HOSTS(NUM_HOSTS)
    ) u_reverse (
        .clk            (clk),
        .rst_n          (rst_n),
        .clear_i        (!init_done_q),
        .clear_address_i(clear_index_q),
        .read_i         (reverse_read),
        .write_i        (reverse_write),
        .pool_extent_i  (reverse_pool_extent),
        .write_entry_i  (reverse_write_entry),
        .write_owners_i (reverse_write_owners),
        .entry_o        (reverse_entry),
        .owners_o       (reverse_owners)
    );
  end else begin : g_no_reverse
    logic unused_reverse_port;

    assign unused_reverse_port = ^{reverse_read, reverse_write, reverse_write_entry,
                                   reverse_write_owners, reverse_pool_extent};
    assign reverse_entry = '0;
    assign reverse_owners = '0;
  end

  // any add of a pool extent held coherent is refused, as is every coherent add without the filter
  assign reverse_refused = (cmd_q == EXT_CMD_ADD)
                        && (reverse_entry.present || (new_entry_q.coherent && !COHERENT));

  // a coherent release must name every owner of the add
  assign release_shared = reverse_entry.present && (reverse_entry.index == index_q)
                       && ((reverse_owners & ~owners_q) != '0);

  // epochs
  host_mask_t epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) epoch_q <= '0;
    else if (map_write && (cmd_q == EXT_CMD_RELEASE)) epoch_q <= epoch_q ^ owners_q;
  end

  // maps and lookups
  host_mask_t                     lookup_served;
  host_mask_t                     lookup_served_q1;
  host_mask_t                     lookup_half_q1;
  host_mask_t                     lookup_epoch_q1;
  extent_result_t [NUM_HOSTS-1:0] result_q2;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_map
    logic                           ram_enable;
    logic                           ram_write;
    logic          [MAP_ADDR_W-1:0] ram_address;
    logic          [MAP_WORD_W-1:0] ram_write_data;
    logic          [MAP_WORD_W-1:0] command_word;
    extent_entry_t                  write_entry;

    assign lookup_served[h] = ingress_extent_lookup_i[h].valid && init_done_q
                           && !extent_ingress_stall_o[h];

    always_comb begin
      write_entry = new_entry_q;
      if (releasing_write) begin
        write_entry       = target_entry_q[h];
        write_entry.valid = 1'b0;
      end
    end

    always_comb begin
      command_word = '0;
      if (index_q[0]) begin
        command_word[ENTRY_W-1:0]             = other_entry_q[h];
        command_word[HALF_W+ENTRY_W-1:HALF_W] = write_entry;
      end else begin
        command_word[ENTRY_W-1:0]             = write_entry;
        command_word[HALF_W+ENTRY_W-1:HALF_W] = other_entry_q[h];
      end
    end

    always_comb begin
      ram_enable     = lookup_served[h];
      ram_write      = 1'b0;
      ram_address    = ingress_extent_lookup_i[h].index[EXTENT_INDEX_W-1:1];
      ram_write_data = command_word;
      if (!init_done_q) begin
        ram_enable     = 1'b1;
        ram_write      = 1'b1;
        ram_address    = clear_index_q;
        ram_write_data = '0;
      end else if (port_taken && owners_q[h]) begin
        ram_enable  = 1'b1;
        ram_write   = map_write;
        ram_address = index_q[EXTENT_INDEX_W-1:1];
      end
    end

    edg_ram_1rw #(
        .WIDTH(MAP_WORD_W),
        .DEPTH(MAP_WORDS)
    ) u_map (
        .clk         (clk),
        .enable_i    (ram_enable),
        .write_i     (ram_write),
        .address_i   (ram_address),
        .write_data_i(ram_write_data),
        .read_data_o (map_read_data[h])
    );

    // lookup pipeline
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lookup_served_q1[h] <= 1'b0;
        lookup_half_q1[h]   <= 1'b0;
        lookup_epoch_q1[h]  <= 1'b0;
      end else begin
        lookup_served_q1[h] <= lookup_served[h];
        if (lookup_served[h]) begin
          lookup_half_q1[h]  <= ingress_extent_lookup_i[h].index[0];
          lookup_epoch_q1[h] <= epoch_q[h];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        result_q2[h] <= '0;
      end else if (lookup_served_q1[h]) begin
        result_q2[h].entry <= lookup_half_q1[h] ? map_read_data[h][HALF_W+ENTRY_W-1:HALF_W]
                                                : map_read_data[h][ENTRY_W-1:0];
        result_q2[h].epoch <= lookup_epoch_q1[h];
      end
    end
  end

  assign extent_ingress_result_o = result_q2;

  // in-flight counters per host and epoch
  logic       [NUM_HOSTS-1:0][1:0][EPOCH_COUNT_W-1:0] count_q;
  logic       [NUM_HOSTS-1:0][1:0][      DELTA_W-1:0] delta_q;
  logic       [NUM_HOSTS-1:0][1:0][  COUNT_SUM_W-1:0] count_sum;
  host_mask_t                                         old_zero;
  logic                                               drain_zero_q;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_count
    for (genvar e = 0; e < 2; e++) begin : g_epoch
      logic [DONE_COUNT_W-1:0] done_count;
      logic                    up;
      logic                    drop;

      always_comb begin
        done_count = '0;
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
          for (int unsigned s = 0; s < COMPLETE_PORTS; s++) begin
            if (tracker_extent_done_i[c][s].valid
                && (tracker_extent_done_i[c][s].host == HOST_ID_W'(h))
                && (tracker_extent_done_i[c][s].epoch == 1'(e))) begin
              done_count = done_count + 1'b1;
            end
          end
        end
      end

      assign up   = lookup_served[h] && (epoch_q[h] == 1'(e));
      assign drop = ingress_extent_drop_i[h].valid && (ingress_extent_drop_i[h].epoch == 1'(e));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) delta_q[h][e] <= '0;
        else delta_q[h][e] <= DELTA_W'(up) - DELTA_W'(drop) - DELTA_W'(done_count);
      end

      assign count_sum[h][e] = COUNT_SUM_W'(count_q[h][e])
                             + {{(COUNT_SUM_W - DELTA_W){delta_q[h][e][DELTA_W-1]}}, delta_q[h][e]};

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) count_q[h][e] <= '0;
        else if (delta_q[h][e] != '0) count_q[h][e] <= count_sum[h][e][EPOCH_COUNT_W-1:0];
      end
    end

    assign old_zero[h] = (count_q[h][~epoch_q[h]] == '0);
  end

  // the counter pipeline is two deep, so the drain test starts two cycles after the flip
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_zero_q <= 1'b0;
    else drain_zero_q <= &(old_zero | ~owners_q);
  end

  // every channel reports the end of the release walk once
  logic [NUM_CHANNELS-1:0] walk_reported;
  logic [NUM_CHANNELS-1:0] walk_reported_q;
  logic                    walk_ended;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_walk_report
    assign walk_reported[c] = filter_extent_walk_done_i[c].valid
                           && (filter_extent_walk_done_i[c].reason == WALK_RELEASE);
  end

  assign walk_ended = &(walk_reported_q | walk_reported);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_reported_q <= '0;
    else if (state_q != CMD_WALK) walk_reported_q <= '0;
    else walk_reported_q <= walk_reported_q | walk_reported;
  end

  // command sequence
  logic           finish;
  extent_status_e finish_status;

  always_comb begin
    state_next    = state_q;
    finish        = 1'b0;
    finish_status = EXT_STATUS_OK;
    unique case (state_q)
      CMD_IDLE:    if (command_accept) state_next = CMD_READ;
      CMD_READ:    if (map_read) state_next = CMD_CAPTURE;
      CMD_CAPTURE: state_next = CMD_CHECK;
      CMD_CHECK: begin
        if (conflict) begin
          state_next    = CMD_IDLE;
          finish        = 1'b1;
          finish_status = (cmd_q == EXT_CMD_ADD) ? EXT_STATUS_BUSY_MAP : EXT_STATUS_NOT_VALID;
        end else if (reverse_refused || release_mixed) begin
          state_next    = CMD_IDLE;
          finish        = 1'b1;
          finish_status = EXT_STATUS_COHERENT_BUSY;
        end else if (trace_q) begin
          state_next    = CMD_IDLE;
          finish        = 1'b1;
          finish_status = EXT_STATUS_TRACE;
        end else if (release_coherent) begin
          state_next = CMD_REVERSE;
        end else begin
          state_next = CMD_WRITE;
        end
      end
      CMD_REVERSE: state_next = CMD_VERIFY;
      CMD_VERIFY: begin
        if (release_shared) begin
          state_next    = CMD_IDLE;
          finish        = 1'b1;
          finish_status = EXT_STATUS_COHERENT_BUSY;
        end else begin
          state_next = CMD_WRITE;
        end
      end
      CMD_WRITE: begin
        if (map_write) begin
          if (cmd_q == EXT_CMD_ADD) begin
            state_next = CMD_IDLE;
            finish     = 1'b1;
          end else begin
            state_next = CMD_SETTLE;
          end
        end
      end
      CMD_SETTLE:  state_next = CMD_DRAIN;
      CMD_DRAIN: begin
        if (drain_zero_q && releasing_write) begin
          state_next = CMD_WALK;
        end else if (drain_zero_q) begin
          state_next = CMD_IDLE;
          finish     = 1'b1;
        end
      end
      CMD_WALK:    if (walk_ended) state_next = CMD_WRITE;
      default:     state_next = CMD_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= CMD_IDLE;
    else if (state_next != state_q) state_q <= state_next;
  end

  // walk request and the second pass of a coherent release
  logic         walk_start;
  logic         walk_done;
  extent_walk_t walk_q;

  assign walk_start = (state_q == CMD_DRAIN) && (state_next == CMD_WALK);
  assign walk_done = (state_q == CMD_WALK) && walk_ended;
  assign release_unmap = (state_q == CMD_DRAIN) && finish && release_coherent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_q.valid <= 1'b0;
    else walk_q.valid <= walk_start;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_q.pool_extent <= '0;
    else if (walk_start) walk_q.pool_extent <= release_pool_extent;
  end

  assign extent_filter_walk_o = walk_q;

  // host extent index of a coherent pool extent, for the filters' copy of the reverse map
  reverse_write_t reverse_copy_q;
  logic           reverse_copy;

  assign reverse_copy = COHERENT && map_write && (cmd_q == EXT_CMD_ADD) && new_entry_q.coherent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reverse_copy_q.valid <= 1'b0;
    else reverse_copy_q.valid <= reverse_copy;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reverse_copy_q.pool_extent <= '0;
      reverse_copy_q.index       <= '0;
    end else if (reverse_copy) begin
      reverse_copy_q.pool_extent <= new_entry_q.pool_extent;
      reverse_copy_q.index       <= index_q;
    end
  end

  assign extent_filter_reverse_o = reverse_copy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_clear_q <= 1'b0;
    else if (command_accept) release_clear_q <= 1'b0;
    else if (walk_done) release_clear_q <= 1'b1;
  end

  // status and done pulse
  extent_state_t state_report_q;
  logic          done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_report_q <= '{busy: 1'b0, done: 1'b0, status: EXT_STATUS_OK};
      done_q         <= 1'b0;
    end else begin
      done_q <= finish || command_refuse;
      if (finish) begin
        state_report_q <= '{busy: 1'b0, done: 1'b1, status: finish_status};
      end else if (command_accept) begin
        state_report_q <= '{busy: 1'b1, done: 1'b0, status: EXT_STATUS_OK};
      end

      // a refusal in the last cycle of the running command wins over that command's status,
      // because software now waits on the later write
      if (command_refuse) begin
        state_report_q.done   <= 1'b1;
        state_report_q.status <= refuse_status;
      end
    end
  end

  assign extent_regs_state_o = state_report_q;
  assign extent_regs_done_o  = done_q;

endmodule
