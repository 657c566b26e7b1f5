package edg_replay_tests_pkg;
  import edg_tb_pkg::*;
  import edg_env_pkg::*;
  import edg_tests_pkg::*;
  import edg_pool_tests_pkg::*;
  import edg_trace_tests_pkg::*;

  import "DPI-C" function int edg_log_reserve_reset(input int trackers);
  import "DPI-C" function int edg_trace_urgent_reset(input int records);
  import "DPI-C" function int edg_mem_snapshot(input longint cycle);
  import "DPI-C" function int edg_mem_restore(input longint cycle);
  import "DPI-C" function void edg_mem_peek(
    input longint pool,
    output bit [511:0] data,
    output int poison
  );
  import "DPI-C" function void edg_replay_length(
    input int     channel,
    input longint length
  );
  import "DPI-C" function void edg_replay_begin(input longint cycle);
  import "DPI-C" function int edg_replay_predict(input longint now);
  import "DPI-C" function longint edg_replay_commits(input int channel);
  import "DPI-C" function longint edg_replay_line(input int channel);
  import "DPI-C" function void edg_replay_record(output bit [127:0] record);

  localparam int SEQ_MASK = 'hFFFFFF;

  // one memory command of a host as the channel presented it
  typedef struct {
    bit         write;
    longint     address;
    longint     cycle;
    bit         has_beat;
    bit [511:0] data;
    bit [63:0]  strobe;
    bit         user;
  } axi_command_t;

  // kept by the monitor bound into every memory model; commands to the trace region are log traffic
  axi_command_t axi_commands            [4][$];
  longint       axi_host_total          [4];
  int           axi_log_reads           [4];
  int           axi_log_writes          [4];
  int           axi_log_outstanding     [4];
  bit           axi_log_id              [4][256];
  int           axi_beat_slot           [4][$];
  longint       axi_last_cycle;
  bit           axi_logging;
  int           axi_trace_base;
  int           axi_channel_bits;

  function automatic bit is_log_address(longint address);
    longint channel_line;
    channel_line = address >> 6;
    return axi_trace_base != 0 && (channel_line >> (24 - axi_channel_bits)) >= axi_trace_base;
  endfunction

  function automatic void axi_clear();
    for (int c = 0; c < 4; c++) begin
      axi_commands[c].delete();
      axi_log_reads[c]  = 0;
      axi_log_writes[c] = 0;
    end
  endfunction

  function automatic void axi_reset(int channel);
    axi_host_total[channel] = 0;
    axi_log_outstanding[channel] = 0;
    axi_beat_slot[channel].delete();
    for (int id = 0; id < 256; id++) axi_log_id[channel][id] = 1'b0;
  endfunction

  function automatic void axi_address(int channel, bit write, int id, longint address,
                                      longint cycle);
    axi_command_t command;
    if (is_log_address(address)) begin
      if (write) begin
        axi_log_writes[channel]++;
        axi_beat_slot[channel].push_back(-1);
      end else axi_log_reads[channel]++;
      axi_log_id[channel][id] = 1'b1;
      axi_log_outstanding[channel]++;
      return;
    end
    axi_host_total[channel]++;
    axi_last_cycle = cycle;
    if (!axi_logging) begin
      if (write) axi_beat_slot[channel].push_back(-1);
      return;
    end
    command.write    = write;
    command.address  = address;
    command.cycle    = cycle;
    command.has_beat = 1'b0;
    command.data     = '0;
    command.strobe   = '0;
    command.user     = 1'b0;
    if (write) axi_beat_slot[channel].push_back(axi_commands[channel].size());
    axi_commands[channel].push_back(command);
  endfunction

  // W beats follow AW order, so the oldest write without a beat takes it
  function automatic void axi_beat(int channel, bit [511:0] data, bit [63:0] strobe, bit user);
    int slot;
    if (axi_beat_slot[channel].size() == 0) return;
    slot = axi_beat_slot[channel].pop_front();
    if (slot < 0 || slot >= axi_commands[channel].size()) return;
    axi_commands[channel][slot].has_beat = 1'b1;
    axi_commands[channel][slot].data     = data;
    axi_commands[channel][slot].strobe   = strobe;
    axi_commands[channel][slot].user     = user;
  endfunction

  function automatic void axi_completion(int channel, int id);
    if (!axi_log_id[channel][id]) return;
    axi_log_id[channel][id] = 1'b0;
    axi_log_outstanding[channel]--;
  endfunction

  function automatic int log_outstanding();
    int total;
    total = 0;
    for (int c = 0; c < 4; c++) total += axi_log_outstanding[c];
    return total;
  endfunction

  // a divergence record as four register words, fields placed by the register header
  function automatic longint field_of(bit [127:0] record, string name);
    int shift;
    int bits;
    shift = edg_header({name, "_SHIFT"});
    bits  = edg_header({name, "_BITS"});
    return longint'((record >> shift) & ((128'd1 << bits) - 1));
  endfunction

  function automatic bit [127:0] field_in(longint value, string name);
    int shift;
    int bits;
    shift = edg_header({name, "_SHIFT"});
    bits  = edg_header({name, "_BITS"});
    return (128'(value) & ((128'd1 << bits) - 1)) << shift;
  endfunction

  class edg_replay_tests extends edg_trace_tests;
    int                            trace_base_extent = 'h100;
    int                            replay_stream     = 42;
    request_t                      streams           [8][$];
    edg_host_agent::stream_entry_t capture_stream    [8][$];
    axi_command_t                  captured          [4][$];
    int                            captured_host     [4][$];
    int                            captured_index    [4][$];
    longint                        base_seq          [4];
    longint                        replay_start_cycle;
    int                            tag_differences;

    function new(edg_env env);
      super.new(env);
    endfunction

    virtual task run(string name);
      case (name)
        "replay_timing_seeds":      replay_timing_seeds();
        "replay_diverge_mismatch":  replay_diverge_mismatch();
        "replay_diverge_timeout":   replay_diverge_timeout();
        "replay_diverge_gap":       replay_diverge_gap();
        "replay_start_refused":     replay_start_refused();
        "replay_host_fatal":        replay_host_fatal();
        "replay_triggered_cut":     replay_triggered_cut();
        "replay_flush_and_arm":     replay_flush_and_arm();
        "replay_reset_mid_run":     replay_reset_mid_run();
        "replay_credit_kinds":      replay_credit_kinds();
        "replay_abort":             replay_abort();
        "replay_log_slverr":        replay_log_slverr();
        "replay_log_decerr":        replay_log_decerr();
        "replay_log_poison":        replay_log_poison();
        "replay_damaged_spill":     replay_damaged_spill();
        default:                    super.run(name);
      endcase
    endtask

    // register header names of capture and replay
    function int rh(string name);
      return env.hdr(name);
    endfunction

    function int rfield(int value, string name);
      int unsigned masked;
      masked = int'(value) & rh({name, "_MASK"});
      return int'(masked >> rh({name, "_SHIFT"}));
    endfunction

    function int rcreg(int channel, string name);
      return edg_channel_reg(channel, rh(name));
    endfunction

    function int random_in(int limit);
      return edg_rand_below(replay_stream, limit);
    endfunction

    task trace_setup();
      axi_trace_base   = trace_base_extent;
      axi_channel_bits = env.channel_bits;
      set_trace_base(trace_base_extent);
    endtask

    // pool line of a host line under the current map, -1 when unmapped
    function longint pool_of(int host, longint line);
      return edg_model_pool_line(host, line);
    endfunction

    function longint axi_address_of(longint pool);
      return (pool >> env.channel_bits) << 6;
    endfunction

    // streams of requests; reads keep to the host's own extents unless shared reads are asked for
    function void make_streams(int count, int read_permille, int write_permille,
                               bit shared_reads, bit shared_writes, int channel = -1,
                               int unmapped_permille = 0, int poison_permille = 0);
      for (int h = 0; h < env.hosts; h++) begin
        streams[h].delete();
        for (int i = 0; i < count; i++) begin
          request_t request;
          int       roll;
          int       index;
          int       offset;
          roll = random_in(1000);
          request.op = roll < read_permille ? OP_RD : roll < read_permille + write_permille ?
              OP_WR : OP_WRM;
          roll = random_in(4);
          if (roll == 3 && (request.op == OP_RD ? shared_reads : shared_writes)) begin
            index  = INDEX_SHARED;
            offset = random_in(64);
          end else begin
            index  = roll[0] ? INDEX_PRIVATE_B : INDEX_PRIVATE_A;
            offset = random_in('h1000);
          end
          if (channel >= 0) request.line = env.line_on(h, index, offset, channel);
          else request.line = (longint'(index) << 24) | longint'(offset);
          if (unmapped_permille != 0 && random_in(1000) < unmapped_permille)
            request.line = (longint'(INDEX_UNMAPPED) << 24) | longint'(offset);
          request.mask = request.op == OP_WRM ? {edg_rand32(replay_stream), edg_rand32(
              replay_stream)} : '1;
          if (request.mask == 0) request.mask = 64'h80;
          request.data = env.agent[h].new_data();
          request.poison = request.op != OP_RD && poison_permille != 0 &&
              random_in(1000) < poison_permille;
          request.not_before = 0;
          streams[h].push_back(request);
        end
      end
    endfunction

    // recorded requests of one host, optionally only those sent in [from, end_cycle)
    function void requests_of(int host, output request_t requests[$], input longint from = 0,
                              input longint end_cycle = -1);
      requests.delete();
      for (int i = 0; i < capture_stream[host].size(); i++)
      if (capture_stream[host][i].cycle >= from &&
          (end_cycle < 0 || capture_stream[host][i].cycle < end_cycle))
        requests.push_back(capture_stream[host][i].request);
    endfunction

    task send_streams(int gap_permille, int gap_most, bit record = 1'b1);
      for (int h = 0; h < env.hosts; h++) begin
        if (record) env.agent[h].record_stream(cycle_now);
        env.agent[h].reissue(streams[h], gap_permille, gap_most,
                             env.agent[h].rsp_credit_permille, env.agent[h].rsp_credit_target);
      end
    endtask

    // every host has pushed its whole stream and holds nothing outstanding
    task wait_streams(int limit, string what);
      longint start;
      bit     busy;
      start = cycle_now;
      do begin
        @(posedge env.ctrl.clk);
        busy = 1'b0;
        for (int h = 0; h < env.hosts; h++)
        if (env.agent[h].active && (!env.agent[h].reissue_done() || env.agent[h].outstanding != 0))
          busy = 1'b1;
        if (busy && cycle_now - start > limit) begin
          tb_error($sformatf("%s: the hosts did not finish their streams within %0d cycles",
                             what, limit));
          env.report_state();
          for (int h = 0; h < env.hosts; h++)
          $display("host %0d: %0d requests not yet pushed", h, env.agent[h].reissue_left);
          for (int c = 0; c < env.channels; c++)
          $display("channel %0d: %0d host commands seen in this run", c, axi_commands[c].size());
          for (int h = 0; h < env.hosts; h++) env.agent[h].stop_reissue();
          break;
        end
      end while (busy);
    endtask

    task stop_recording();
      for (int h = 0; h < env.hosts; h++) env.agent[h].stop_recording();
    endtask

    // cycles of no host command on any channel
    task wait_quiet(int quiet, int limit, string what);
      longint start;
      start = cycle_now;
      while (cycle_now - (axi_last_cycle > start ? axi_last_cycle : start) < quiet) begin
        @(posedge env.ctrl.clk);
        if (cycle_now - start > limit) begin
          tb_error($sformatf("%s: the channels never went quiet", what));
          break;
        end
      end
    endtask

    task wait_irq(int limit, output longint rise);
      longint start;
      start = cycle_now;
      rise  = -1;
      while (env.ctrl.irq !== 1'b1) begin
        @(posedge env.ctrl.clk);
        if (cycle_now - start > limit) return;
      end
      rise = cycle_now;
    endtask

    task clear_irqs();
      env.write(hdr("EDG_REG_IRQ_STATUS"), rh("EDG_IRQ_ALL"));
    endtask

    task expect_irq(int bits, int expected, string what);
      int value;
      env.read(hdr("EDG_REG_IRQ_STATUS"), value);
      if ((value & bits) != expected)
        tb_error($sformatf("%s: IRQ_STATUS 0x%02x, bits 0x%02x expected 0x%02x", what, value, bits,
                           expected));
      if ((value & bits) != 0) env.write(hdr("EDG_REG_IRQ_STATUS"), value & bits);
    endtask

    // capture and replay control

    task trace_status(output int value);
      read_status(value);
    endtask

    task replay_status(output int value);
      env.read(rh("EDG_REG_REPLAY_STATUS"), value);
    endtask

    // an arm that must be taken, told to the capture model
    task arm(int flags = 0, int host_mask = 0, int urgent = -1);
      capture_defaults();
      trace_mode      = flags;
      trace_host_mask = host_mask;
      if (urgent >= 0) trace_urgent = urgent;
      trace_arm(1'b1, "arm");
    endtask

    task wait_trace(string field_name, int limit, string what);
      int     value;
      longint start;
      start = cycle_now;
      forever begin
        trace_status(value);
        if (rfield(value, field_name) != 0) break;
        if (cycle_now - start > limit) begin
          tb_error($sformatf("%s: TRACE_STATUS 0x%03x, %s never set", what, value, field_name));
          break;
        end
      end
    endtask

    // stop by command and wait for the flush, then the log against the capture model
    task capture_stop(int limit = 60000);
      int value;
      trace_stop();
      trace_wait_stopped(limit, "capture stop");
      trace_status(value);
      if (rfield(value, "EDG_TRACE_STATUS_STOP_CAUSE") != rh("EDG_STOP_COMMAND") ||
          rfield(value, "EDG_TRACE_STATUS_CAPTURING") != 0 ||
          rfield(value, "EDG_TRACE_STATUS_ARMED") != 0)
        tb_error($sformatf("TRACE_STATUS 0x%03x after a stop by command", value));
      trace_verify(1'b1, rh("EDG_STOP_COMMAND"), "capture");
    endtask

    // hosts idle and memory saved, an immediate capture of the streams, then stop and flush
    task capture_streams(int gap_permille, int gap_most, int limit);
      capture_begin(gap_permille, gap_most, limit);
      capture_end();
    endtask

    task capture_begin(int gap_permille, int gap_most, int limit);
      int value;
      void'(edg_mem_snapshot(cycle_now));
      for (int c = 0; c < env.channels; c++) base_seq[c] = axi_host_total[c];
      axi_clear();
      axi_logging = 1'b1;
      arm();
      wait_trace("EDG_TRACE_STATUS_CAPTURING", 200, "immediate arm");
      trace_status(value);
      if (rfield(value, "EDG_TRACE_STATUS_ARMED") != 0)
        tb_error($sformatf("TRACE_STATUS 0x%03x, still armed once capturing", value));
      send_streams(gap_permille, gap_most);
      wait_streams(limit, "capture");
    endtask

    task capture_end();
      stop_recording();
      axi_logging = 1'b0;
      capture_stop();
      keep_capture();
    endtask

    // the capture as memory saw it, and the register counts against it; a dropped record is not
    // counted as logged
    task keep_capture(bit lossless = 1'b1);
      int value;
      int dropped;
      int total;
      total = 0;
      for (int c = 0; c < env.channels; c++) begin
        captured[c] = axi_commands[c];
        captured_host[c].delete();
        captured_index[c].delete();
        total += captured[c].size();
        env.read(rcreg(c, "EDG_CREG_TRACE_DROPPED"), dropped);
        if (lossless && dropped != 0)
          tb_error($sformatf("channel %0d dropped %0d records in lossless mode", c, dropped));
        env.read(rcreg(c, "EDG_CREG_TRACE_RECORDS"), value);
        if (value != captured[c].size() - dropped)
          tb_error($sformatf("channel %0d TRACE_RECORDS %0d, the channel committed %0d and dropped %0d",
                             c, value, captured[c].size(), dropped));
        for (int i = 0; i < captured[c].size(); i++)
        if (captured[c][i].write && !captured[c][i].has_beat)
          tb_error($sformatf("channel %0d write %0d of the capture has no W beat", c, i));
      end
      for (int h = 0; h < env.hosts; h++) begin
        capture_stream[h] = env.agent[h].recorded;
        for (int i = 0; i < capture_stream[h].size(); i++)
        if (!capture_stream[h][i].answered)
          tb_error($sformatf("host %0d request %0d of the capture was never answered", h, i));
      end
      $display("capture: %0d host commands on %0d channels", total, env.channels);
    endtask

    task set_lengths(int lengths[4]);
      int value;
      for (int c = 0; c < env.channels; c++) begin
        edg_replay_length(c, longint'(unsigned'(lengths[c])));
        env.write(rcreg(c, "EDG_CREG_REPLAY_LENGTH"), lengths[c]);
        env.read(rcreg(c, "EDG_CREG_REPLAY_LENGTH"), value);
        if (value != lengths[c])
          tb_error($sformatf("channel %0d REPLAY_LENGTH reads %0d after writing %0d", c, value,
                             lengths[c]));
      end
    endtask

    task set_captured_lengths();
      int lengths[4];
      for (int c = 0; c < 4; c++) lengths[c] = c < env.channels ? captured[c].size() : 0;
      set_lengths(lengths);
    endtask

    // a start that must be taken
    task replay_start();
      int value;
      axi_clear();
      axi_logging = 1'b1;
      env.write(rh("EDG_REG_REPLAY_CTRL"), rh("EDG_REPLAY_CTRL_START_MASK"));
      replay_start_cycle = env.apb.access_cycle;
      edg_replay_begin(replay_start_cycle + 1);
      replay_status(value);
      if (rfield(value, "EDG_REPLAY_STATUS_REFUSED") != 0 ||
          rfield(value, "EDG_REPLAY_STATUS_DIVERGED") != 0)
        tb_error($sformatf("REPLAY_STATUS 0x%x right after a start on an idle pool", value));
    endtask

    task wait_replay_end(int limit, output int value);
      longint start;
      start = cycle_now;
      forever begin
        replay_status(value);
        if (rfield(value, "EDG_REPLAY_STATUS_ACTIVE") == 0) break;
        if (cycle_now - start > limit) begin
          tb_error($sformatf("replay still active after %0d cycles", limit));
          for (int c = 0; c < env.channels; c++)
          $display("channel %0d: %0d of %0d commands replayed", c, axi_commands[c].size(),
                   captured[c].size());
          break;
        end
        env.cycles(40);
      end
    endtask

    task expect_replay_status(int active, int diverged, int done, int refused, string what);
      int value;
      replay_status(value);
      if (rfield(value, "EDG_REPLAY_STATUS_ACTIVE") != active ||
          rfield(value, "EDG_REPLAY_STATUS_DIVERGED") != diverged ||
          rfield(value, "EDG_REPLAY_STATUS_DONE") != done ||
          rfield(value, "EDG_REPLAY_STATUS_REFUSED") != refused)
        tb_error($sformatf(
                 "%s: REPLAY_STATUS 0x%x, expected active %0d diverged %0d done %0d refused %0d",
                 what, value, active, diverged, done, refused));
    endtask

    task read_divergence(output bit [127:0] record);
      int value;
      for (int word = 0; word < 4; word++) begin
        env.read(rh("EDG_REG_REPLAY_DIV0") + 4 * word, value);
        record[32*word+:32] = value;
      end
    endtask

    function bit [127:0] divergence(int cause, int channel, int host, int expected_opcode,
                                    longint expected_line, bit observed_valid,
                                    int observed_opcode, longint observed_line, longint seq);
      return field_in(rh("EDG_RECORD_DIVERGE"), "EDG_DIVERGE_TYPE") |
          field_in(cause, "EDG_DIVERGE_CAUSE") | field_in(channel, "EDG_DIVERGE_CHANNEL") |
          field_in(host, "EDG_DIVERGE_HOST") |
          field_in(expected_opcode, "EDG_DIVERGE_EXPECTED_OPCODE") |
          field_in(observed_opcode, "EDG_DIVERGE_OBSERVED_OPCODE") |
          field_in(observed_valid, "EDG_DIVERGE_OBSERVED_VALID") |
          field_in(seq, "EDG_DIVERGE_SEQ") | field_in(expected_line, "EDG_DIVERGE_EXPECTED_LINE") |
          field_in(observed_line, "EDG_DIVERGE_OBSERVED_LINE");
    endfunction

    function string divergence_text(bit [127:0] record);
      return $sformatf(
          "type %0d cause %0d channel %0d host %0d expected %0d/0x%09x observed %0d %0d/0x%09x seq 0x%06x",
          field_of(record, "EDG_DIVERGE_TYPE"), field_of(record, "EDG_DIVERGE_CAUSE"),
          field_of(record, "EDG_DIVERGE_CHANNEL"), field_of(record, "EDG_DIVERGE_HOST"),
          field_of(record, "EDG_DIVERGE_EXPECTED_OPCODE"),
          field_of(record, "EDG_DIVERGE_EXPECTED_LINE"),
          field_of(record, "EDG_DIVERGE_OBSERVED_VALID"),
          field_of(record, "EDG_DIVERGE_OBSERVED_OPCODE"),
          field_of(record, "EDG_DIVERGE_OBSERVED_LINE"), field_of(record, "EDG_DIVERGE_SEQ"));
    endfunction

    task expect_divergence(bit [127:0] expected, string what);
      bit [127:0] record;
      read_divergence(record);
      $display("%s: divergence record %s", what, divergence_text(record));
      if (record != expected)
        tb_error($sformatf("%s: divergence record %s, expected %s", what, divergence_text(record),
                           divergence_text(expected)));
    endtask

    // comparisons against the capture

    function bit same_command(axi_command_t seen, axi_command_t logged);
      if (seen.write != logged.write || seen.address != logged.address) return 1'b0;
      if (!seen.write) return 1'b1;
      return seen.has_beat == logged.has_beat && seen.strobe == logged.strobe &&
          seen.user == logged.user && seen.data == logged.data;
    endfunction

    function string command_text(axi_command_t command);
      return $sformatf("%s 0x%011x strobe 0x%016x word0 0x%08x", command.write ? "AW" : "AR",
                       command.address, command.strobe, command.data[31:0]);
    endfunction

    // commands before a cycle must equal the capture's first ones; count is how many there were
    function int check_prefix(int channel, longint end_cycle, string what);
      int count;
      count = 0;
      for (int i = 0; i < axi_commands[channel].size(); i++) begin
        if (end_cycle >= 0 && axi_commands[channel][i].cycle >= end_cycle) break;
        if (i >= captured[channel].size()) begin
          tb_error($sformatf("%s: channel %0d presented command %0d beyond the %0d logged", what,
                             channel, i, captured[channel].size()));
          break;
        end
        if (!same_command(axi_commands[channel][i], captured[channel][i])) begin
          tb_error($sformatf("%s: channel %0d command %0d is %s, the log has %s", what, channel, i,
                             command_text(axi_commands[channel][i]),
                             command_text(captured[channel][i])));
          break;
        end
        count++;
      end
      return count;
    endfunction

    function void check_sequences(string what);
      for (int c = 0; c < env.channels; c++) begin
        void'(check_prefix(c, -1, what));
        if (axi_commands[c].size() != captured[c].size())
          tb_error($sformatf("%s: channel %0d presented %0d host commands, the capture had %0d",
                             what, c, axi_commands[c].size(), captured[c].size()));
      end
    endfunction

    // the same requests in order, each answered as in the capture
    function void check_responses(int host, int first, string what);
      edg_host_agent::stream_entry_t seen[$];
      int errors;
      seen = env.agent[host].recorded;
      errors = 0;
      if (seen.size() != capture_stream[host].size() - first)
        tb_error($sformatf("%s: host %0d sent %0d requests, the capture had %0d", what, host,
                           seen.size(), capture_stream[host].size() - first));
      foreach (seen[i]) begin
        edg_host_agent::stream_entry_t logged;
        if (first + i >= capture_stream[host].size() || errors > 4) break;
        logged = capture_stream[host][first+i];
        if (seen[i].tag != logged.tag) tag_differences++;
        if (seen[i].request.op != logged.request.op || seen[i].request.line != logged.request.line) begin
          tb_error($sformatf("%s: host %0d request %0d differs from the capture", what, host, i));
          errors++;
        end else if (!seen[i].answered) begin
          tb_error($sformatf("%s: host %0d request %0d was never answered", what, host, i));
          errors++;
        end else if (seen[i].rsp_opcode != logged.rsp_opcode ||
                     (logged.rsp_opcode == 0 && (seen[i].rsp_data != logged.rsp_data ||
                      seen[i].rsp_poison != logged.rsp_poison)) ||
                     (logged.rsp_opcode == 2 && seen[i].rsp_error != logged.rsp_error)) begin
          tb_error($sformatf(
                   "%s: host %0d request %0d (opcode %0d line 0x%09x) answered %0d word0 0x%08x poison %0d error %0d, the capture had %0d word0 0x%08x poison %0d error %0d",
                   what, host, i, logged.request.op, logged.request.line, seen[i].rsp_opcode,
                   seen[i].rsp_data[31:0], seen[i].rsp_poison, seen[i].rsp_error,
                   logged.rsp_opcode, logged.rsp_data[31:0], logged.rsp_poison, logged.rsp_error));
          errors++;
        end
      end
    endfunction

    function bit request_matches(int host, request_t request, axi_command_t command);
      longint pool;
      pool = pool_of(host, request.line);
      if (pool < 0 || command.write != (request.op != OP_RD) ||
          command.address != axi_address_of(pool))
        return 1'b0;
      if (!command.write) return 1'b1;
      if (command.strobe != (request.op == OP_WRM ? request.mask : '1) ||
          command.user != request.poison)
        return 1'b0;
      for (int b = 0; b < 64; b++)
      if (command.strobe[b] && command.data[8*b+:8] != request.data[8*b+:8]) return 1'b0;
      return 1'b1;
    endfunction

    // host and stream index behind every captured command. Each host's accesses to one line
    // reach memory in arrival order in every mode, so the oldest open request of a host to the
    // line must match; streams whose reads stay on each host's own extents leave no choice.
    function void match_owners();
      int waiting[longint][$];
      int left;
      left = 0;
      for (int h = 0; h < env.hosts; h++)
      for (int i = 0; i < capture_stream[h].size(); i++) begin
        longint pool;
        pool = pool_of(h, capture_stream[h][i].request.line);
        if (pool >= 0) begin
          waiting[pool*8+h].push_back(i);
          left++;
        end
      end
      for (int c = 0; c < env.channels; c++) begin
        captured_host[c].delete();
        captured_index[c].delete();
        for (int j = 0; j < captured[c].size(); j++) begin
          longint pool;
          int     owner;
          int     owners;
          pool = longint'(edg_pkg::pool_line_of(edg_pkg::CHANNEL_ID_W'(c),
                                                36'(captured[c][j].address >> 6),
                                                env.channel_bits));
          owner  = -1;
          owners = 0;
          for (int h = 0; h < env.hosts; h++)
          if (waiting.exists(pool * 8 + h) && waiting[pool*8+h].size() != 0 && request_matches(
                  h, capture_stream[h][waiting[pool*8+h][0]].request, captured[c][j]
              )) begin
            if (owner < 0) owner = h;
            owners++;
          end
          if (owners != 1) begin
            tb_error($sformatf("channel %0d command %0d (%s) matches the oldest request of %0d hosts",
                               c, j, command_text(captured[c][j]), owners));
            return;
          end
          captured_host[c].push_back(owner);
          captured_index[c].push_back(waiting[pool*8+owner].pop_front());
          left--;
        end
      end
      if (left != 0) tb_error($sformatf("%0d mapped requests of the capture never reached memory", left));
    endfunction

    // the captured command that served a request, -1 if none
    function int position_of(int channel, int host, int index);
      for (int j = 0; j < captured_host[channel].size(); j++)
      if (captured_host[channel][j] == host && captured_index[channel][j] == index) return j;
      return -1;
    endfunction

    function longint seq_at(int channel, int position);
      return (base_seq[channel] + position) & SEQ_MASK;
    endfunction

    // pool line of region line n of a channel
    function longint region_pool(int channel, longint line);
      longint channel_line;
      channel_line = (longint'(trace_base_extent) << (24 - env.channel_bits)) + line;
      return longint'(edg_pkg::pool_line_of(
          edg_pkg::CHANNEL_ID_W'(channel), 36'(channel_line), env.channel_bits));
    endfunction

    // the region of one channel as the memory model holds it
    function void read_log(int channel, int lines, output bit [127:0] records[$]);
      records.delete();
      for (int n = 0; n < lines; n++) begin
        bit [511:0] data;
        int         poison;
        edg_mem_peek(region_pool(channel, n), data, poison);
        for (int i = 0; i < 4; i++) records.push_back(data[128*i+:128]);
      end
    endfunction

    function longint record_field(bit [127:0] record, string name);
      return field_of(record, {"EDG_RECORD_", name});
    endfunction

    // the replay test of the requirements

    // memory latency, jitter, stall and gap, host gaps and response credits of one timing seed
    task timing_seed(int run, output int gap_permille, output int gap_most);
      int latency;
      int jitter;
      int stall;
      int gap;
      latency      = 40 + random_in(160);
      jitter       = random_in(60);
      stall        = run == 0 ? 0 : random_in(400);
      gap          = run == 0 ? 0 : random_in(400);
      gap_permille = run == 0 ? 0 : 100 + random_in(700);
      gap_most     = 2 + random_in(24);
      edg_mem_config(latency, jitter, stall, gap);
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].rsp_credit_permille = run == 0 ? 1000 : 50 + random_in(950);
        env.agent[h].rsp_credit_target   = run == 0 ? 128 : 1 + random_in(128);
      end
      $display(
          "timing seed %0d: memory latency %0d jitter %0d stall %0d gap %0d, host gaps %0d per mille up to %0d",
          run, latency, jitter, stall, gap, gap_permille, gap_most);
    endtask

    // memory as at the capture's start, the captured streams sent again under new timing
    task replay_run(int gap_permille, int gap_most, int limit, string what);
      int value;
      if (edg_mem_restore(cycle_now) == 0) tb_error($sformatf("%s: the capture changed no line", what));
      set_captured_lengths();
      clear_irqs();
      replay_start();
      for (int h = 0; h < env.hosts; h++) begin
        request_t requests[$];
        requests_of(h, requests);
        env.agent[h].record_stream(cycle_now);
        env.agent[h].reissue(requests, gap_permille, gap_most, env.agent[h].rsp_credit_permille,
                             env.agent[h].rsp_credit_target);
      end
      wait_streams(limit, what);
      wait_replay_end(limit, value);
      stop_recording();
      axi_logging = 1'b0;
      expect_replay_status(0, 0, 1, 0, what);
      expect_irq(rh("EDG_IRQ_REPLAY_DONE") | rh("EDG_IRQ_REPLAY_DIVERGED"), rh(
                 "EDG_IRQ_REPLAY_DONE"), what);
      check_sequences(what);
      for (int h = 0; h < env.hosts; h++) check_responses(h, 0, what);
    endtask

    // pairs of writes to one line from two hosts in one cycle, and reads of lines another host wrote
    function void capture_statistics(output int same_cycle, output int other_reads);
      longint first_write[longint];
      int     writes     [longint];
      same_cycle  = 0;
      other_reads = 0;
      for (int h = 0; h < env.hosts; h++)
      for (int i = 0; i < capture_stream[h].size(); i++) begin
        longint pool;
        pool = pool_of(h, capture_stream[h][i].request.line);
        if (pool < 0 || capture_stream[h][i].request.op == OP_RD) continue;
        writes[(capture_stream[h][i].cycle << 36) | pool]++;
        if (!first_write.exists(pool * 8 + h)) first_write[pool*8+h] = capture_stream[h][i].cycle;
      end
      foreach (writes[key]) same_cycle += writes[key] * (writes[key] - 1) / 2;
      for (int h = 0; h < env.hosts; h++)
      for (int i = 0; i < capture_stream[h].size(); i++) begin
        longint pool;
        pool = pool_of(h, capture_stream[h][i].request.line);
        if (capture_stream[h][i].request.op != OP_RD || pool < 0) continue;
        for (int g = 0; g < env.hosts; g++)
        if (g != h && first_write.exists(pool * 8 + g) &&
            first_write[pool*8+g] < capture_stream[h][i].cycle) begin
          other_reads++;
          break;
        end
      end
    endfunction

    // every host writes one shared line in one cycle, then each reads it
    task same_cycle_writes(int rounds);
      for (int round = 0; round < rounds; round++) begin
        longint line;
        longint when;
        line = env.line_on(0, INDEX_SHARED, 'h80 + round, round % env.channels);
        when = cycle_now + 20;
        for (int h = 0; h < env.hosts; h++) begin
          if (round % 2 == 1) env.agent[h].push(OP_WRM, line, 64'hFF << (8 * (h % 8)), 1'b0, when);
          else env.agent[h].push(OP_WR, line, '1, 1'b0, when);
          env.agent[h].push(OP_RD, line, '1, 1'b0, when + 1);
        end
        for (int h = 0; h < env.hosts; h++) env.wait_idle(h);
      end
      for (int h = 0; h < env.hosts; h++)
      if (env.agent[h].late_sends != 0)
        tb_error($sformatf("host %0d sent %0d timed writes late", h, env.agent[h].late_sends));
    endtask

    task replay_timing_seeds();
      int commits;
      int per_host;
      int same_cycle;
      int other_reads;
      int gap_permille;
      int gap_most;
      commits  = env.hosts == 8 ? 21000 : 6000;
      per_host = commits / env.hosts + commits / (5 * env.hosts);
      edg_mem_config(100, 24, 150, 150);
      env.bring_up();
      trace_setup();
      make_streams(per_host, 400, 300, 1'b1, 1'b1, -1, 10, 20);
      capture_begin(0, 0, 200000);
      same_cycle_writes(24);
      capture_end();
      begin
        int total;
        total = 0;
        for (int c = 0; c < env.channels; c++) total += captured[c].size();
        if (total < commits)
          tb_error($sformatf("the capture holds %0d commits, fewer than %0d", total, commits));
      end
      for (int c = 0; c < env.channels; c++) begin
        int     first_gap;
        longint first_gap_seq;
        int     gaps;
        check_log(c, first_gap, first_gap_seq, gaps);
        if (gaps != 0) tb_error($sformatf("channel %0d logged %0d gaps in lossless mode", c, gaps));
      end
      capture_statistics(same_cycle, other_reads);
      $display("capture: %0d same-cycle write pairs to one line, %0d reads of lines another host wrote",
               same_cycle, other_reads);
      if (same_cycle == 0) tb_error("no two hosts wrote one line in the same cycle");
      if (other_reads == 0) tb_error("no host read a shared line that another host had written");
      tag_differences = 0;
      for (int run = 0; run < 3; run++) begin
        timing_seed(run, gap_permille, gap_most);
        replay_run(gap_permille, gap_most, 400000, $sformatf("replay under timing seed %0d", run));
      end
      $display("replay: %0d requests were sent with another tag than in the capture",
               tag_differences);
      if (tag_differences == 0) tb_error("the timing seeds left every tag as in the capture");
      env.quiet_settings();
      env.finish("replay_timing_seeds");
    endtask

    // divergence

    // an immediate capture of streams whose reads stay on each host's own extents
    task identified_capture(int per_host, int gap_permille, int gap_most);
      edg_mem_config(100, 24, 150, 150);
      env.bring_up();
      trace_setup();
      make_streams(per_host, 400, 300, 1'b0, 1'b1);
      capture_streams(gap_permille, gap_most, 200000);
      match_owners();
    endtask

    // memory restored, replay started and the streams sent again, one host held at an index
    task replay_begin(int gap_permille, int gap_most, int held_host = -1, int held_at = -1);
      void'(edg_mem_restore(cycle_now));
      set_captured_lengths();
      clear_irqs();
      replay_start();
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].reissue_pause_at = h == held_host ? held_at : -1;
        env.agent[h].record_stream(cycle_now);
        env.agent[h].reissue(streams[h], gap_permille, gap_most, env.agent[h].rsp_credit_permille,
                             env.agent[h].rsp_credit_target);
      end
    endtask

    function void release_hosts();
      for (int h = 0; h < env.hosts; h++) env.agent[h].reissue_pause_at = -1;
    endfunction

    // host commands a channel presented before a cycle, and the cycle of the last of them
    function int commands_before(int channel, longint end_cycle, output longint last);
      int count;
      count = 0;
      last  = replay_start_cycle;
      for (int i = 0; i < axi_commands[channel].size(); i++)
      if (axi_commands[channel][i].cycle < end_cycle) begin
        count++;
        last = axi_commands[channel][i].cycle;
      end
      return count;
    endfunction

    // requests sent to each channel before a cycle and not yet presented on it
    function void waiting_requests(longint end_cycle, output int waiting[4]);
      longint last;
      for (int c = 0; c < 4; c++) waiting[c] = 0;
      for (int h = 0; h < env.hosts; h++)
      for (int i = 0; i < env.agent[h].recorded.size(); i++) begin
        longint pool;
        if (env.agent[h].recorded[i].cycle >= end_cycle) continue;
        pool = pool_of(h, env.agent[h].recorded[i].request.line);
        if (pool >= 0) waiting[edg_channel_of(pool)]++;
      end
      for (int c = 0; c < env.channels; c++) waiting[c] -= commands_before(c, end_cycle, last);
    endfunction

    // a channel that presented nothing for 100 cycles before the divergence while requests waited
    // for it was held by the replay, and in live mode presents one within a few cycles
    function void check_live_from(longint diverged, string what);
      int waiting[4];
      waiting_requests(diverged, waiting);
      for (int c = 0; c < env.channels; c++) begin
        longint last;
        longint first;
        void'(check_prefix(c, diverged, what));
        void'(commands_before(c, diverged, last));
        first = -1;
        for (int i = 0; i < axi_commands[c].size(); i++)
        if (axi_commands[c][i].cycle >= diverged) begin
          first = axi_commands[c][i].cycle;
          break;
        end
        if (waiting[c] > 0 && diverged - last >= 100 && (first < 0 || first > diverged + 24))
          tb_error($sformatf(
                   "%s: channel %0d held %0d requests until the divergence at cycle %0d, first command at %0d",
                   what, c, waiting[c], diverged, first));
        $display("%s: channel %0d idle for %0d cycles with %0d requests waiting, first command %0d cycles after the interrupt",
                 what, c, diverged - last, waiting[c], first < 0 ? -1 : first - diverged);
      end
    endfunction

    // the last start cleared the record, and a start with nothing to replay ends at once
    task start_empty_replay(string what);
      int         lengths[4];
      bit [127:0] record;
      int         value;
      for (int c = 0; c < 4; c++) lengths[c] = 0;
      set_lengths(lengths);
      env.write(rh("EDG_REG_REPLAY_CTRL"), rh("EDG_REPLAY_CTRL_START_MASK"));
      env.cycles(20);
      read_divergence(record);
      if (record != '0)
        tb_error($sformatf("%s: the divergence record reads %s after a new start", what,
                           divergence_text(record)));
      wait_replay_end(2000, value);
      expect_replay_status(0, 0, 1, 0, what);
      expect_irq(rh("EDG_IRQ_REPLAY_DONE") | rh("EDG_IRQ_REPLAY_DIVERGED"), rh(
                 "EDG_IRQ_REPLAY_DONE"), what);
    endtask

    task replay_diverge_mismatch();
      int       host;
      int       index;
      int       channel;
      int       position;
      request_t original;
      request_t changed;
      longint   diverged;
      host = 1;
      identified_capture(env.hosts == 8 ? 500 : 1500, 300, 4);

      // a read on the large build and a write on the small one, past half of the stream
      index = -1;
      for (int i = streams[host].size() / 2; i < streams[host].size(); i++)
      if (pool_of(host, streams[host][i].line) >= 0 &&
          (streams[host][i].op == OP_RD) == (env.hosts == 8)) begin
        index = i;
        break;
      end
      original = streams[host][index];
      changed  = original;
      if (original.op == OP_RD) changed.line = original.line ^ 'h100;
      else begin
        changed.op   = original.op == OP_WR ? OP_WRM : OP_WR;
        changed.mask = changed.op == OP_WRM ? 64'hFFFF_0000_00FF_FF00 : '1;
      end
      channel  = edg_channel_of(pool_of(host, original.line));
      position = position_of(channel, host, index);
      $display("mismatch: host %0d request %0d (opcode %0d line 0x%09x) becomes opcode %0d line 0x%09x, record %0d of channel %0d",
               host, index, original.op, original.line, changed.op, changed.line, position,
               channel);
      streams[host][index] = changed;
      env.write(hdr("EDG_REG_IRQ_ENABLE"), rh("EDG_IRQ_REPLAY_DIVERGED"));
      replay_begin(300, 4, host, index);

      // the channels wait for the held host
      wait_quiet(400, 200000, "mismatch");
      expect_replay_status(1, 0, 0, 0, "held host");
      for (int c = 0; c < env.channels; c++) void'(check_prefix(c, -1, "before the changed request"));
      $display("mismatch: channel %0d holds at record %0d of %0d", channel,
               axi_commands[channel].size(), position);

      // the changed request alone, and the rest of the stream if the channel waits on other hosts
      env.agent[host].reissue_pause_at = index + 1;
      wait_irq(3000, diverged);
      if (diverged < 0) begin
        release_hosts();
        wait_irq(100000, diverged);
      end
      if (diverged < 0) tb_error("no divergence after the changed request was sent");
      $display("mismatch: interrupt at %0d", diverged);
      env.cycles(40);
      check_live_from(diverged, "mismatch");
      release_hosts();
      wait_streams(100000, "after the divergence");
      stop_recording();
      axi_logging = 1'b0;
      expect_replay_status(0, 1, 0, 0, "after the divergence");
      expect_irq(rh("EDG_IRQ_REPLAY_DONE") | rh("EDG_IRQ_REPLAY_DIVERGED"), rh(
                 "EDG_IRQ_REPLAY_DIVERGED"), "mismatch");
      expect_divergence(divergence(rh("EDG_DIVERGE_MISMATCH"), channel, host, original.op,
                                   pool_of(host, original.line), 1'b1, changed.op,
                                   pool_of(host, changed.line), seq_at(channel, position)),
                        "mismatch");
      start_empty_replay("start after a divergence");
      env.finish("replay_diverge_mismatch");
    endtask

    task replay_diverge_timeout();
      int         timeout;
      int         host;
      int         index;
      int         channel;
      int         count[4];
      longint     last[4];
      longint     earliest;
      longint     diverged;
      bit [127:0] record;
      int         value;
      timeout = 1500;
      host    = env.hosts - 1;
      identified_capture(env.hosts == 8 ? 500 : 1500, 300, 4);
      edg_mem_config(100, 0, 0, 0);
      env.write(rh("EDG_REG_REPLAY_TIMEOUT"), timeout);
      env.read(rh("EDG_REG_REPLAY_TIMEOUT"), value);
      if (value != timeout) tb_error($sformatf("REPLAY_TIMEOUT reads %0d", value));
      env.write(hdr("EDG_REG_IRQ_ENABLE"), rh("EDG_IRQ_REPLAY_DIVERGED"));
      index = streams[host].size() / 2;
      replay_begin(300, 4, host, index);
      wait_irq(40000, diverged);
      if (diverged < 0) tb_error("no divergence while a host stopped sending");

      // the record that waited longest is the one named
      earliest = -1;
      for (int c = 0; c < env.channels; c++) begin
        count[c] = commands_before(c, diverged, last[c]);
        void'(check_prefix(c, diverged, "before the timeout"));
        if (count[c] < captured[c].size() && (earliest < 0 || last[c] < earliest))
          earliest = last[c];
        $display("timeout: channel %0d replayed %0d of %0d records, the last at cycle %0d", c,
                 count[c], captured[c].size(), last[c]);
      end
      read_divergence(record);
      channel = int'(field_of(record, "EDG_DIVERGE_CHANNEL"));
      $display("timeout: interrupt at cycle %0d, record %s", diverged, divergence_text(record));
      if (channel >= env.channels || count[channel] >= captured[channel].size())
        tb_error($sformatf("timeout named channel %0d, which had no record waiting", channel));
      else begin
        int position;
        int owner;
        int owner_index;
        position    = count[channel];
        owner       = captured_host[channel][position];
        owner_index = captured_index[channel][position];
        if (last[channel] > earliest + 8)
          tb_error($sformatf("timeout named channel %0d, waiting since %0d, while another waited since %0d",
                             channel, last[channel], earliest));
        if (diverged - last[channel] < timeout - 8 || diverged - last[channel] > timeout + 250)
          tb_error($sformatf("timeout raised %0d cycles after the channel's last command, REPLAY_TIMEOUT %0d",
                             diverged - last[channel], timeout));
        expect_divergence(divergence(rh("EDG_DIVERGE_TIMEOUT"), channel, owner,
                                     streams[owner][owner_index].op,
                                     pool_of(owner, streams[owner][owner_index].line), 1'b0, 0, 0,
                                     seq_at(channel, position)), "timeout");
      end
      env.cycles(40);
      check_live_from(diverged, "timeout");
      release_hosts();
      wait_streams(100000, "after the timeout");
      stop_recording();
      axi_logging = 1'b0;
      expect_replay_status(0, 1, 0, 0, "after the timeout");
      expect_irq(rh("EDG_IRQ_REPLAY_DONE") | rh("EDG_IRQ_REPLAY_DIVERGED"), rh(
                 "EDG_IRQ_REPLAY_DIVERGED"), "timeout");
      env.finish("replay_diverge_timeout");
    endtask

    // the log of one channel against the capture: commits in order, gaps standing for the drops
    task check_log(int channel, output int first_gap, output longint first_gap_seq,
                   output int gaps);
      bit [127:0] records[$];
      int         spilled;
      int         dropped;
      int         next;
      longint     lost_total;
      bit         stopped;
      env.read(rcreg(channel, "EDG_CREG_TRACE_SPILLED"), spilled);
      env.read(rcreg(channel, "EDG_CREG_TRACE_DROPPED"), dropped);
      read_log(channel, spilled, records);
      first_gap     = -1;
      first_gap_seq = -1;
      gaps          = 0;
      next          = 0;
      lost_total    = 0;
      stopped       = 1'b0;
      if (records.size() == 0 || record_field(records[0], "TYPE") != rh("EDG_RECORD_START") ||
          record_field(records[0], "SEQ") != seq_at(channel, 0)) begin
        tb_error($sformatf("channel %0d log does not begin with a start record of sequence 0x%06x",
                           channel, seq_at(channel, 0)));
        return;
      end
      for (int i = 1; i < records.size(); i++) begin
        longint kind;
        kind = record_field(records[i], "TYPE");
        if (stopped) begin
          if (records[i] != '0)
            tb_error($sformatf("channel %0d record %0d follows the stop record and is not padding",
                               channel, i));
          continue;
        end
        if (kind == rh("EDG_RECORD_COMMIT")) begin
          longint pool;
          bit     read;
          if (next >= captured[channel].size()) begin
            tb_error($sformatf("channel %0d log holds more commits than the channel made", channel));
            return;
          end
          pool = longint'(edg_pkg::pool_line_of(edg_pkg::CHANNEL_ID_W'(channel),
                                                36'(captured[channel][next].address >> 6),
                                                env.channel_bits));
          read = record_field(records[i], "OPCODE") == OP_RD;
          if (record_field(records[i], "SEQ") != seq_at(channel, next) ||
              record_field(records[i], "LINE") != pool || read == captured[channel][next].write) begin
            tb_error($sformatf("channel %0d log record %0d (opcode %0d line 0x%09x seq 0x%06x) does not match commit %0d (%s)",
                               channel, i, record_field(records[i], "OPCODE"),
                               record_field(records[i], "LINE"), record_field(records[i], "SEQ"),
                               next, command_text(captured[channel][next])));
            return;
          end

          // with the owners known, the host and the exact opcode too
          if (captured_host[channel].size() == captured[channel].size()) begin
            int owner;
            owner = captured_host[channel][next];
            if (record_field(records[i], "HOST") != owner ||
                record_field(records[i], "OPCODE") !=
                    streams[owner][captured_index[channel][next]].op) begin
              tb_error($sformatf("channel %0d log record %0d names host %0d opcode %0d, commit %0d came from host %0d",
                                 channel, i, record_field(records[i], "HOST"),
                                 record_field(records[i], "OPCODE"), next, owner));
              return;
            end
          end
          next++;
        end else if (kind == rh("EDG_RECORD_GAP")) begin
          longint lost;
          lost = record_field(records[i], "LOST");
          if (record_field(records[i], "SEQ") != seq_at(channel, next) || lost == 0) begin
            tb_error($sformatf("channel %0d gap record %0d: %0d lost from 0x%06x, expected from 0x%06x",
                               channel, i, lost, record_field(records[i], "SEQ"),
                               seq_at(channel, next)));
            return;
          end
          if (first_gap < 0) begin
            first_gap     = next;
            first_gap_seq = seq_at(channel, next);
          end
          gaps++;
          lost_total += lost;
          next += int'(lost);
        end else if (kind == rh("EDG_RECORD_STOP")) begin
          if (record_field(records[i], "SEQ") != seq_at(channel, next) ||
              record_field(records[i], "CAUSE") != rh("EDG_STOP_COMMAND"))
            tb_error($sformatf("channel %0d stop record %0d: cause %0d sequence 0x%06x", channel, i,
                               record_field(records[i], "CAUSE"), record_field(records[i], "SEQ")));
          stopped = 1'b1;
        end else begin
          tb_error($sformatf("channel %0d log record %0d has type %0d", channel, i, kind));
          return;
        end
      end
      if (!stopped) tb_error($sformatf("channel %0d log has no stop record", channel));
      if (next != captured[channel].size())
        tb_error($sformatf("channel %0d log accounts for %0d of %0d commits", channel, next,
                           captured[channel].size()));
      if (lost_total != dropped)
        tb_error($sformatf("channel %0d gap records count %0d lost, TRACE_DROPPED %0d", channel,
                           lost_total, dropped));
      $display("log of channel %0d: %0d lines, %0d gaps, %0d records lost, first gap after %0d commits",
               channel, spilled, gaps, lost_total, first_gap);
    endtask

    // the load class can show a min rate a few cycles after it is cleared, so the flag stays set
    task commit_min_rates(int rate, int limit);
      for (int h = 0; h < env.hosts; h++) begin
        env.write(edg_host_min_rate_reg(h, 0), rate);
        if (rate != 0) env.agent[h].min_rate_set = 1'b1;
      end
      env.write(hdr("EDG_REG_INFLIGHT_LIMIT"), limit);
      env.commit();
    endtask

    // only first-class hosts are granted while the spill is held off, so the ring fills and drops
    task replay_diverge_gap();
      int         per_host;
      int         value;
      int         spilled;
      int         first_gap;
      longint     first_gap_seq;
      int         gaps;
      edg_mem_config(100, 0, 0, 0);
      env.bring_up();
      trace_setup();
      per_host = (env.records + env.records / 2) / env.hosts;
      make_streams(per_host, 400, 300, 1'b0, 1'b1, 0);
      commit_min_rates('hF000 / env.hosts, 0);

      void'(edg_mem_snapshot(cycle_now));
      for (int c = 0; c < env.channels; c++) base_seq[c] = axi_host_total[c];
      axi_clear();
      axi_logging = 1'b1;
      arm(rh("EDG_TRACE_CTRL_BEST_EFFORT_MASK"), 0, rh("EDG_TRACE_URGENT_LINES_MASK"));
      wait_trace("EDG_TRACE_STATUS_CAPTURING", 200, "best-effort arm");
      send_streams(0, 0);
      begin
        longint start;
        start = cycle_now;
        do begin
          env.cycles(100);
          env.read(rcreg(0, "EDG_CREG_TRACE_DROPPED"), value);
        end while (value == 0 && cycle_now - start < 100000);
        if (value == 0) tb_error("the full ring dropped no record");
      end
      $display("gap: first drops seen at cycle %0d", cycle_now);

      // hosts held while the ring drains a little, then the rest with the spill keeping up
      for (int h = 0; h < env.hosts; h++)
      env.agent[h].reissue_pause_at = streams[h].size() - env.agent[h].reissue_left;
      env.write(rh("EDG_REG_LOG_WEIGHT"), 16);
      commit_min_rates(0, edg_inflight_limit_reset(env.trackers));
      env.read(rcreg(0, "EDG_CREG_TRACE_SPILLED"), spilled);
      begin
        longint start;
        start = cycle_now;
        do begin
          env.read(rcreg(0, "EDG_CREG_TRACE_SPILLED"), value);
        end while (value < spilled + 16 && cycle_now - start < 20000);
      end
      release_hosts();
      wait_streams(200000, "best-effort capture");
      stop_recording();
      axi_logging = 1'b0;
      capture_stop();
      trace_status(value);
      if (rfield(value, "EDG_TRACE_STATUS_LOST") != 1)
        tb_error($sformatf("TRACE_STATUS 0x%03x, lost not set after drops", value));
      keep_capture(1'b0);
      match_owners();
      check_log(0, first_gap, first_gap_seq, gaps);
      if (first_gap < 0) tb_error("the log of channel 0 holds no gap record");
      else replay_to_gap(first_gap, first_gap_seq);
      env.finish("replay_diverge_gap");
    endtask

    // replay reaches the gap and falls back to live mode
    task replay_to_gap(int first_gap, longint first_gap_seq);
      int     lengths[4];
      longint diverged;
      env.write(hdr("EDG_REG_IRQ_ENABLE"), rh("EDG_IRQ_REPLAY_DIVERGED"));
      void'(edg_mem_restore(cycle_now));
      for (int c = 0; c < 4; c++) lengths[c] = c == 0 ? captured[0].size() : 0;
      set_lengths(lengths);
      clear_irqs();
      replay_start();
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].record_stream(cycle_now);
        env.agent[h].reissue(streams[h], 200, 4, env.agent[h].rsp_credit_permille,
                             env.agent[h].rsp_credit_target);
      end
      wait_irq(200000, diverged);
      if (diverged < 0) tb_error("replay never reached the gap record");
      env.cycles(8);
      begin
        longint last;
        int     replayed;
        replayed = commands_before(0, diverged + 8, last);
        if (replayed < first_gap)
          tb_error($sformatf("channel 0 diverged after %0d commands, the gap follows commit %0d",
                             replayed, first_gap));
      end
      for (int i = 0; i < first_gap && i < axi_commands[0].size(); i++)
      if (!same_command(axi_commands[0][i], captured[0][i])) begin
        tb_error($sformatf("channel 0 command %0d before the gap is %s, the log has %s", i,
                           command_text(axi_commands[0][i]), command_text(captured[0][i])));
        break;
      end
      wait_streams(200000, "after the gap");
      stop_recording();
      axi_logging = 1'b0;
      expect_replay_status(0, 1, 0, 0, "after the gap");
      expect_irq(rh("EDG_IRQ_REPLAY_DONE") | rh("EDG_IRQ_REPLAY_DIVERGED"), rh(
                 "EDG_IRQ_REPLAY_DIVERGED"), "gap");
      expect_divergence(divergence(rh("EDG_DIVERGE_GAP"), 0, 0, 0, 0, 1'b0, 0, 0, first_gap_seq),
                        "gap");
    endtask

    // a host goes fatal while a channel waits for its next record
    task replay_host_fatal();
      int         host;
      int         index;
      int         channel;
      int         count[4];
      longint     last;
      longint     fatal_cycle;
      longint     diverged;
      longint     served;
      host = 1;
      identified_capture(env.hosts == 8 ? 500 : 1500, 300, 4);
      env.write(hdr("EDG_REG_IRQ_ENABLE"), rh("EDG_IRQ_REPLAY_DIVERGED"));
      index = streams[host].size() / 2;
      replay_begin(300, 4, host, index);
      wait_quiet(400, 200000, "fatal");
      expect_replay_status(1, 0, 0, 0, "host held before going fatal");

      // the lowest channel whose current record names the host
      channel = -1;
      for (int c = env.channels - 1; c >= 0; c--) begin
        count[c] = commands_before(c, cycle_now + 1, last);
        void'(check_prefix(c, -1, "before the fatal host"));
        if (count[c] < captured[c].size() && captured_host[c][count[c]] == host) channel = c;
      end
      if (channel < 0) tb_error($sformatf("no channel waits for host %0d", host));

      env.agent[host].stop_reissue();
      env.agent[host].violation = VIOLATE_OPCODE;
      while (!env.agent[host].violation_sent) @(posedge env.ctrl.clk);
      fatal_cycle = cycle_now;
      wait_irq(2000, diverged);
      $display("fatal: host %0d sent an unknown opcode at cycle %0d, interrupt at %0d", host,
               fatal_cycle, diverged);
      if (diverged < 0 || diverged - fatal_cycle > 12)
        tb_error($sformatf("the divergence came %0d cycles after the fatal message",
                           diverged - fatal_cycle));
      env.cycles(40);
      check_live_from(diverged, "fatal host");
      if (channel >= 0) begin
        int owner_index;
        owner_index = captured_index[channel][count[channel]];
        expect_divergence(divergence(rh("EDG_DIVERGE_HOST"), channel, host,
                                     streams[host][owner_index].op,
                                     pool_of(host, streams[host][owner_index].line), 1'b0, 0, 0,
                                     seq_at(channel, count[channel])), "fatal host");
      end

      // the others finish in live mode, long before any replay timeout
      for (int h = 0; h < env.hosts; h++)
      if (h != host)
        while (!env.agent[h].reissue_done() || env.agent[h].outstanding != 0) begin
          @(posedge env.ctrl.clk);
          if (cycle_now - diverged > 20000) begin
            tb_error($sformatf("host %0d still has requests 20000 cycles after the divergence", h));
            break;
          end
        end
      served = cycle_now - diverged;
      $display("fatal: the other hosts were answered %0d cycles after the divergence", served);
      stop_recording();
      axi_logging = 1'b0;
      expect_replay_status(0, 1, 0, 0, "after the fatal host");
      env.write(hdr("EDG_REG_IRQ_ENABLE"), hdr("EDG_IRQ_ALL"));
      check_fatal_and_restart(host, hdr("EDG_FATAL_OPCODE"));
      for (int i = 0; i < 8; i++)
      env.agent[host].push(i % 2 == 0 ? OP_WR : OP_RD, env.line_on(host, INDEX_PRIVATE_A,
                                                                   'h40 + i / 2, i % env.channels));
      env.wait_idle(host);
      if (env.agent[host].answered == 0) tb_error("the restarted host got no response");
      expect_irq(rh("EDG_IRQ_REPLAY_DONE") | rh("EDG_IRQ_REPLAY_DIVERGED"), rh(
                 "EDG_IRQ_REPLAY_DIVERGED"), "fatal host");
      env.finish("replay_host_fatal");
    endtask

    // refused starts, each against one condition of the idle pool

    int         refusal_status;
    bit [127:0] refusal_record;
    int         refusal_log_reads;

    // state before a start that must be refused, read ahead when the condition is short
    task refusal_before();
      replay_status(refusal_status);
      read_divergence(refusal_record);
      refusal_log_reads = 0;
      for (int c = 0; c < env.channels; c++) refusal_log_reads += axi_log_reads[c];
    endtask

    task refusal_check(string what, bit log_idle = 1'b1);
      int         after;
      bit [127:0] record;
      env.write(rh("EDG_REG_REPLAY_CTRL"), rh("EDG_REPLAY_CTRL_START_MASK"));
      env.cycles(30);
      replay_status(after);
      read_divergence(record);
      for (int c = 0; c < env.channels; c++) refusal_log_reads -= axi_log_reads[c];
      if (after != (refusal_status | rh("EDG_REPLAY_STATUS_REFUSED_MASK")))
        tb_error($sformatf("start with %s: REPLAY_STATUS 0x%x, before 0x%x", what, after,
                           refusal_status));
      if (record != refusal_record)
        tb_error($sformatf("start with %s changed the divergence record", what));
      if (log_idle && refusal_log_reads != 0)
        tb_error($sformatf("start with %s read the log", what));
      $display("start with %s: REPLAY_STATUS 0x%x", what, after);
    endtask

    task expect_start_refused(string what);
      refusal_before();
      refusal_check(what);
    endtask

    // an empty replay is done at once, and the next condition waits until its log read is back
    task expect_taken(string what);
      int     value;
      longint start;
      env.write(rh("EDG_REG_REPLAY_CTRL"), rh("EDG_REPLAY_CTRL_START_MASK"));
      wait_replay_end(5000, value);
      expect_replay_status(0, 0, 1, 0, what);
      expect_irq(rh("EDG_IRQ_REPLAY_DONE") | rh("EDG_IRQ_REPLAY_DIVERGED"), rh(
                 "EDG_IRQ_REPLAY_DONE"), what);
      start = cycle_now;
      while (log_outstanding() != 0) begin
        @(posedge env.ctrl.clk);
        if (cycle_now - start > 5000) begin
          tb_error($sformatf("%s: a log command stayed out", what));
          break;
        end
      end
    endtask

    task replay_start_refused();
      int     lengths[4];
      int     status;
      int     expected;
      int     value;
      bit     in_flight;
      edg_mem_config(100, 0, 0, 0);
      env.bring_up();
      for (int c = 0; c < 4; c++) lengths[c] = 0;
      set_lengths(lengths);

      // no trace region, then no log reserve
      expect_start_refused("TRACE_BASE 0");
      trace_setup();
      expect_taken("nothing to replay");

      // a request outstanding
      edg_mem_hold(0, cycle_now + 400);
      env.agent[0].push(OP_RD, env.line_on(0, INDEX_PRIVATE_A, 'h10, 0));
      env.cycles(30);
      expect_start_refused("a read outstanding");
      env.wait_idle(0);
      expect_taken("the read answered");

      // an extent command busy: the add writes its map no earlier than five cycles after its write
      env.extent_setup(hdr("EDG_EXT_CMD_ADD"), 1, 9, 200, 1'b1, 1'b1, expected);
      refusal_before();
      env.extent_issue(hdr("EDG_EXT_CMD_ADD"));
      refusal_check("an extent add busy");
      env.extent_wait(hdr("EDG_EXT_CMD_ADD"), 1, 9, 200, expected, status);
      expect_taken("the extent add done");

      // capture armed on a host that sends nothing, then running, then flushing
      arm(rh("EDG_TRACE_CTRL_HOST_TRIGGER_MASK"), 1 << (env.hosts - 1));
      env.cycles(10);
      trace_status(value);
      if (rfield(value, "EDG_TRACE_STATUS_ARMED") != 1)
        tb_error($sformatf("TRACE_STATUS 0x%03x after an arm on the host trigger", value));
      expect_start_refused("capture armed");
      trace_stop();
      env.cycles(10);
      trace_status(value);
      if (rfield(value, "EDG_TRACE_STATUS_STOPPED") != 1 ||
          rfield(value, "EDG_TRACE_STATUS_STOP_CAUSE") != rh("EDG_STOP_COMMAND"))
        tb_error($sformatf("TRACE_STATUS 0x%03x after a stop while armed", value));
      expect_irq(rh("EDG_IRQ_TRACE_STOPPED"), rh("EDG_IRQ_TRACE_STOPPED"), "stop while armed");
      expect_taken("the arm ended");
      arm();
      wait_trace("EDG_TRACE_STATUS_CAPTURING", 200, "immediate arm");
      for (int h = 0; h < env.hosts; h++) env.agent[h].push(OP_WR, env.line_on(h, INDEX_PRIVATE_A, h, 0));
      for (int h = 0; h < env.hosts; h++) env.wait_idle(h);
      expect_start_refused("capture running");
      for (int c = 0; c < env.channels; c++) edg_mem_hold(c, cycle_now + 600);
      trace_stop();
      expect_start_refused("capture flushing");
      trace_status(value);
      if (rfield(value, "EDG_TRACE_STATUS_STOPPED") != 0)
        tb_error("the flush ended while every channel held its commands");
      trace_wait_stopped(5000, "flush");
      expect_taken("the flush done");

      // an empty replay is done at once, and a log read it left out refuses the next start
      edg_mem_config(600, 0, 0, 0);
      if (log_outstanding() != 0) tb_error("a log command is out on an idle pool");
      env.write(rh("EDG_REG_REPLAY_CTRL"), rh("EDG_REPLAY_CTRL_START_MASK"));
      env.cycles(20);
      expect_replay_status(0, 0, 1, 0, "empty replay with slow memory");
      expect_irq(rh("EDG_IRQ_REPLAY_DONE"), rh("EDG_IRQ_REPLAY_DONE"), "empty replay with slow memory");
      edg_mem_config(100, 0, 0, 0);
      in_flight = log_outstanding() != 0;
      $display("an empty replay %s a log read out once done", in_flight ? "left" : "did not leave");
      if (in_flight) expect_start_refused("a log read outstanding");

      // replay is not active, so the reserve may change while that read is still out
      env.write(rh("EDG_REG_LOG_RESERVE"), 0);
      env.commit();
      env.cycles(700);
      expect_start_refused("LOG_RESERVE 0");
      env.write(rh("EDG_REG_LOG_RESERVE"), edg_log_reserve_reset(env.trackers));
      env.commit();
      expect_taken("LOG_RESERVE back at its reset value");
      env.finish("replay_start_refused");
    endtask

    // a start before the flush has finished is refused, and so are an arm and a start during replay
    task replay_flush_and_arm();
      int value;
      int records[4];
      int log_writes;
      edg_mem_config(100, 24, 150, 150);
      env.bring_up();
      trace_setup();
      make_streams(env.hosts == 8 ? 250 : 800, 400, 300, 1'b1, 1'b1);
      void'(edg_mem_snapshot(cycle_now));
      axi_clear();
      axi_logging = 1'b1;
      arm();
      wait_trace("EDG_TRACE_STATUS_CAPTURING", 200, "immediate arm");
      send_streams(0, 0);
      wait_streams(100000, "capture");
      stop_recording();
      axi_logging = 1'b0;
      for (int h = 0; h < env.hosts; h++) capture_stream[h] = env.agent[h].recorded;
      for (int c = 0; c < env.channels; c++) captured[c] = axi_commands[c];
      void'(edg_mem_restore(cycle_now));
      set_captured_lengths();

      // the spill of the last lines is held at memory
      for (int c = 0; c < env.channels; c++) edg_mem_hold(c, cycle_now + 500);
      trace_stop();
      refusal_before();
      refusal_check("the flush running");
      trace_status(value);
      if (rfield(value, "EDG_TRACE_STATUS_STOPPED") != 0)
        tb_error("the flush ended while every channel held its commands");
      trace_wait_stopped(5000, "flush");
      trace_verify(1'b1, rh("EDG_STOP_COMMAND"), "capture");
      keep_capture();

      // an arm while the replay runs
      clear_irqs();
      replay_start();
      for (int h = 0; h < env.hosts; h++) begin
        request_t requests[$];
        requests_of(h, requests);
        env.agent[h].reissue_pause_at = requests.size() / 2;
        env.agent[h].record_stream(cycle_now);
        env.agent[h].reissue(requests, 200, 6, env.agent[h].rsp_credit_permille,
                             env.agent[h].rsp_credit_target);
      end
      env.cycles(300);
      trace_status(value);
      log_writes = 0;
      for (int c = 0; c < env.channels; c++) begin
        env.read(rcreg(c, "EDG_CREG_TRACE_RECORDS"), records[c]);
        log_writes += axi_log_writes[c];
      end
      env.write(rh("EDG_REG_TRACE_CTRL"), rh("EDG_TRACE_CTRL_ARM_MASK"));
      env.cycles(20);
      begin
        int after;
        trace_status(after);
        if (after != (value | rh("EDG_TRACE_STATUS_REFUSED_MASK")))
          tb_error($sformatf("arm during replay: TRACE_STATUS 0x%03x, before 0x%03x", after, value));
      end
      expect_replay_status(1, 0, 0, 0, "arm during replay");
      refusal_before();
      refusal_check("replay active", 1'b0);
      release_hosts();
      wait_streams(200000, "replay after the refused arm");
      begin
        int status;
        wait_replay_end(20000, status);
      end
      stop_recording();
      axi_logging = 1'b0;
      for (int c = 0; c < env.channels; c++) begin
        int now;
        env.read(rcreg(c, "EDG_CREG_TRACE_RECORDS"), now);
        if (now != records[c])
          tb_error($sformatf("channel %0d TRACE_RECORDS went from %0d to %0d after a refused arm", c,
                             records[c], now));
        log_writes -= axi_log_writes[c];
      end
      if (log_writes != 0) tb_error("the log was written after an arm during replay");
      expect_replay_status(0, 0, 1, 1, "replay after the refused arm");
      expect_irq(rh("EDG_IRQ_REPLAY_DONE") | rh("EDG_IRQ_REPLAY_DIVERGED") | rh(
                 "EDG_IRQ_TRACE_STOPPED"), rh("EDG_IRQ_REPLAY_DONE"), "replay after the refused arm");
      check_sequences("replay after the refused arm");
      for (int h = 0; h < env.hosts; h++) check_responses(h, 0, "replay after the refused arm");
      env.finish("replay_flush_and_arm");
    endtask

    // every trace and replay register at its reset value
    task check_trace_reset_values();
      env.expect_register(rh("EDG_REG_TRACE_STATUS"), rh("EDG_TRACE_STATUS_RESET"), "TRACE_STATUS");
      env.expect_register(rh("EDG_REG_REPLAY_STATUS"), rh("EDG_REPLAY_STATUS_RESET"),
                          "REPLAY_STATUS");
      env.expect_register(rh("EDG_REG_REPLAY_TIMEOUT"), rh("EDG_REPLAY_TIMEOUT_RESET"),
                          "REPLAY_TIMEOUT");
      env.expect_register(rh("EDG_REG_LOG_WEIGHT"), rh("EDG_LOG_WEIGHT_RESET"), "LOG_WEIGHT");
      env.expect_register(rh("EDG_REG_LOG_RESERVE"), edg_log_reserve_reset(env.trackers),
                          "LOG_RESERVE");
      env.expect_register(rh("EDG_REG_TRACE_URGENT"), edg_trace_urgent_reset(env.records),
                          "TRACE_URGENT");
      env.expect_register(rh("EDG_REG_TRACE_CTRL"), rh("EDG_TRACE_CTRL_RESET"), "TRACE_CTRL");
      for (int word = 0; word < 4; word++)
      env.expect_register(rh("EDG_REG_REPLAY_DIV0") + 4 * word, rh("EDG_REPLAY_DIV_RESET"),
                          $sformatf("REPLAY_DIV%0d", word));
      for (int c = 0; c < env.channels; c++) begin
        env.expect_register(rcreg(c, "EDG_CREG_TRACE_RECORDS"), rh("EDG_TRACE_COUNTER_RESET"),
                            $sformatf("channel %0d TRACE_RECORDS", c));
        env.expect_register(rcreg(c, "EDG_CREG_TRACE_DROPPED"), rh("EDG_TRACE_COUNTER_RESET"),
                            $sformatf("channel %0d TRACE_DROPPED", c));
        env.expect_register(rcreg(c, "EDG_CREG_TRACE_SPILLED"), rh("EDG_TRACE_COUNTER_RESET"),
                            $sformatf("channel %0d TRACE_SPILLED", c));
        env.expect_register(rcreg(c, "EDG_CREG_REPLAY_LENGTH"), rh("EDG_REPLAY_LENGTH_RESET"),
                            $sformatf("channel %0d REPLAY_LENGTH", c));
        env.expect_register(rcreg(c, "EDG_CREG_TRACE_DAMAGED_LO"), rh("EDG_TRACE_DAMAGED_RESET"),
                            $sformatf("channel %0d TRACE_DAMAGED_LO", c));
        env.expect_register(rcreg(c, "EDG_CREG_TRACE_DAMAGED_HI"), rh("EDG_TRACE_DAMAGED_RESET"),
                            $sformatf("channel %0d TRACE_DAMAGED_HI", c));
      end
    endtask

    // rst_n in mid-replay, an access on every port in the first cycle out of reset, then a new
    // capture and replay
    task replay_reset_mid_run();
      int total;
      int value;
      identified_capture(env.hosts == 8 ? 300 : 1000, 200, 4);
      replay_begin(200, 4);
      total = 0;
      for (int c = 0; c < env.channels; c++) total += captured[c].size();
      while (axi_commands[0].size() + axi_commands[env.channels-1].size() < total / env.channels)
        @(posedge env.ctrl.clk);
      expect_replay_status(1, 0, 0, 0, "before the reset");
      for (int h = 0; h < env.hosts; h++) env.agent[h].stop_reissue();
      stop_recording();
      axi_logging = 1'b0;
      env.assert_reset();
      env.cycles(3 + random_in(5));
      env.release_reset();

      // the synchronizer takes two edges, so these accesses land in the first cycle out of reset
      env.cycles(2);
      for (int h = 0; h < env.hosts; h++) env.agent[h].poke = 1'b1;
      env.read(rh("EDG_REG_REPLAY_STATUS"), value);
      if (value != rh("EDG_REPLAY_STATUS_RESET"))
        tb_error($sformatf("REPLAY_STATUS reads 0x%x right after reset", value));
      env.end_reset();
      env.check_reset_values();
      check_trace_reset_values();
      check_hosts_unharmed("a message while inactive");
      env.write(hdr("EDG_REG_IRQ_ENABLE"), hdr("EDG_IRQ_ALL"));
      env.wait_init();
      env.standard_map();

      // live mode on every channel, then capture and replay once more
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b1, 600);
      env.cycles(1000);
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b0);
      env.drain();
      trace_setup();
      make_streams(env.hosts == 8 ? 200 : 600, 400, 300, 1'b1, 1'b1);
      capture_streams(200, 4, 100000);
      replay_run(300, 6, 200000, "replay after reset");
      env.finish("replay_reset_mid_run");
    endtask

    // the counterexample of the message model: each host's read waits behind the other's write
    task replay_credit_kinds();
      longint line_x;
      longint line_y;
      int     other;
      int     value;
      other = 1;
      edg_mem_config(100, 0, 0, 0);
      env.bring_up();
      trace_setup();
      line_x = env.line_on(0, INDEX_SHARED, 'h21, 0);
      line_y = env.line_on(0, INDEX_SHARED, 'h31, env.channels > 1 ? 1 : 0);
      streams[0].delete();
      streams[other].delete();
      streams[0].push_back(stream_request(0, OP_RD, line_y));
      streams[0].push_back(stream_request(0, OP_WR, line_x));
      streams[other].push_back(stream_request(other, OP_RD, line_x));
      streams[other].push_back(stream_request(other, OP_WR, line_y));
      for (int h = 2; h < env.hosts; h++) streams[h].delete();

      // capture: each host first class on the channel of its write alone, second class held off
      void'(edg_mem_snapshot(cycle_now));
      for (int c = 0; c < env.channels; c++) base_seq[c] = axi_host_total[c];
      if (env.channels > 1) begin
        env.write(edg_host_min_rate_reg(0, 0), 'h4000);
        env.write(edg_host_min_rate_reg(other, 1), 'h4000);
        env.write(hdr("EDG_REG_INFLIGHT_LIMIT"), 0);
        env.commit();
      end
      axi_clear();
      axi_logging = 1'b1;
      arm();
      wait_trace("EDG_TRACE_STATUS_CAPTURING", 200, "immediate arm");
      send_streams(0, 0);
      if (env.channels > 1) begin
        longint start;
        start = cycle_now;
        while (axi_commands[0].size() + axi_commands[1].size() < 2 && cycle_now - start < 5000)
          @(posedge env.ctrl.clk);
        env.cycles(300);
        env.write(edg_host_min_rate_reg(0, 0), 0);
        env.write(edg_host_min_rate_reg(other, 1), 0);
        env.write(hdr("EDG_REG_INFLIGHT_LIMIT"), edg_inflight_limit_reset(env.trackers));
        env.commit();
      end
      wait_streams(20000, "capture");
      stop_recording();
      axi_logging = 1'b0;
      capture_stop();
      keep_capture();
      match_owners();
      if (env.channels > 1 && (captured_host[0].size() != 2 || captured_host[1].size() != 2 ||
                               captured_host[0][0] != 0 || captured_host[1][0] != other))
        tb_error("the capture did not log each host's write ahead of the other host's read");

      // replay with one credit of each kind, reads at once and writes late
      for (int h = 0; h < 2; h++) begin
        env.write(env.hreg(h, "EDG_HREG_CREDITS"), env.place(1, "EDG_HOST_CREDITS_READ") | env.place(
                  1, "EDG_HOST_CREDITS_WRITE"));
        env.agent[h].set_allowance(1, 1, cycle_now + 8);
      end
      env.commit();
      env.cycles(20);
      streams[0][1].not_before = cycle_now + 400;
      streams[other][1].not_before = cycle_now + 400;
      replay_begin(0, 0);
      wait_streams(20000, "replay");
      wait_replay_end(20000, value);
      stop_recording();
      axi_logging = 1'b0;
      expect_replay_status(0, 0, 1, 0, "replay of the credit counterexample");
      expect_irq(rh("EDG_IRQ_REPLAY_DONE") | rh("EDG_IRQ_REPLAY_DIVERGED"), rh(
                 "EDG_IRQ_REPLAY_DONE"), "replay of the credit counterexample");
      check_sequences("replay of the credit counterexample");
      for (int h = 0; h < 2; h++) check_responses(h, 0, "replay of the credit counterexample");
      env.finish("replay_credit_kinds");
    endtask

    function request_t stream_request(int host, int op, longint line);
      request_t request;
      request.op         = op;
      request.line       = line;
      request.mask       = '1;
      request.data       = env.agent[host].new_data();
      request.poison     = 1'b0;
      request.not_before = 0;
      return request;
    endfunction

    // abort in mid-replay returns every channel to live mode without a record
    task replay_abort();
      int         total;
      int         seen;
      longint     aborted;
      bit [127:0] record;
      identified_capture(env.hosts == 8 ? 400 : 1200, 300, 4);
      replay_begin(300, 4);
      total = 0;
      for (int c = 0; c < env.channels; c++) total += captured[c].size();
      do begin
        @(posedge env.ctrl.clk);
        seen = 0;
        for (int c = 0; c < env.channels; c++) seen += axi_commands[c].size();
      end while (seen < total * 2 / 5);
      env.write(rh("EDG_REG_REPLAY_CTRL"), rh("EDG_REPLAY_CTRL_ABORT_MASK"));
      aborted = env.apb.access_cycle;
      expect_replay_status(0, 0, 0, 0, "abort");
      read_divergence(record);
      if (record != '0) tb_error($sformatf("abort left the record %s", divergence_text(record)));
      for (int c = 0; c < env.channels; c++) void'(check_prefix(c, aborted, "before the abort"));
      wait_streams(200000, "after the abort");
      stop_recording();
      axi_logging = 1'b0;
      expect_replay_status(0, 0, 0, 0, "after the abort");
      expect_irq(rh("EDG_IRQ_REPLAY_DONE") | rh("EDG_IRQ_REPLAY_DIVERGED"), 0, "abort");
      for (int h = 0; h < env.hosts; h++)
      for (int i = 0; i < env.agent[h].recorded.size(); i++)
      if (!env.agent[h].recorded[i].answered)
        tb_error($sformatf("host %0d request %0d was not answered after the abort", h, i));
      env.finish("replay_abort");
    endtask

    // a host trigger under load; replay from the cut on memory that holds every pre-cut request
    task replay_triggered_cut();
      longint cut;
      longint time_offset;
      int     value;
      int     pre_count;
      int     lengths[4];
      edg_mem_config(100, 24, 150, 150);
      env.bring_up();
      trace_setup();
      make_streams(env.hosts == 8 ? 600 : 1600, 400, 300, 1'b0, 1'b0);

      // time base against the testbench cycle, from the setup phase of a TIME_LO read
      env.read(rh("EDG_REG_TIME_LO"), value);
      time_offset = longint'(unsigned'(value)) - (env.apb.access_cycle - 1);

      void'(edg_mem_snapshot(cycle_now));
      for (int c = 0; c < env.channels; c++) base_seq[c] = axi_host_total[c];
      axi_clear();
      axi_logging = 1'b1;
      env.agent[0].reissue_pause_at = 0;
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].record_stream(cycle_now);
        env.agent[h].reissue(streams[h], 0, 0, env.agent[h].rsp_credit_permille,
                             env.agent[h].rsp_credit_target);
      end
      env.cycles(800);
      arm(rh("EDG_TRACE_CTRL_HOST_TRIGGER_MASK"), 1);
      env.cycles(200);
      trace_status(value);
      if (rfield(value, "EDG_TRACE_STATUS_ARMED") != 1)
        tb_error($sformatf("TRACE_STATUS 0x%03x while host 0 is silent", value));

      // host 0's first request is the trigger, and the cut is the cycle it was at the port
      env.agent[0].reissue_pause_at = -1;
      while (env.agent[0].recorded.size() == 0) @(posedge env.ctrl.clk);
      cut = env.agent[0].recorded[0].cycle;
      wait_trace("EDG_TRACE_STATUS_CAPTURING", 400, "host trigger");
      wait_streams(200000, "triggered capture");
      stop_recording();
      axi_logging = 1'b0;
      capture_stop();
      for (int h = 0; h < env.hosts; h++) capture_stream[h] = env.agent[h].recorded;
      for (int c = 0; c < env.channels; c++) captured[c] = axi_commands[c];
      match_owners();

      // on every channel the pre-cut commands come first, and only the rest is logged
      pre_count = 0;
      for (int c = 0; c < env.channels; c++) begin
        axi_command_t logged[$];
        bit           after_cut;
        after_cut = 1'b0;
        for (int j = 0; j < captured[c].size(); j++) begin
          bit post;
          post = capture_stream[captured_host[c][j]][captured_index[c][j]].cycle >= cut;
          if (post) after_cut = 1'b1;
          else if (after_cut) begin
            tb_error($sformatf("channel %0d command %0d of a pre-cut request follows a post-cut one", c, j));
            break;
          end
          if (post) logged.push_back(captured[c][j]);
          else pre_count++;
        end
        captured[c] = logged;
        env.read(rcreg(c, "EDG_CREG_TRACE_RECORDS"), value);
        if (value != logged.size())
          tb_error($sformatf("channel %0d TRACE_RECORDS %0d, %0d post-cut commits", c, value,
                             logged.size()));
      end
      $display("cut at cycle %0d: %0d pre-cut commands presented after the arm", cut, pre_count);
      if (pre_count == 0) tb_error("no request was in flight across the cut");
      check_start_record(cut + 1 + time_offset);

      // memory from before the traffic, then the pre-cut requests in live mode
      void'(edg_mem_restore(cycle_now));
      for (int h = 0; h < env.hosts; h++) begin
        request_t requests[$];
        requests_of(h, requests, 0, cut);
        env.agent[h].record_stream(cycle_now);
        env.agent[h].reissue(requests, 300, 4, env.agent[h].rsp_credit_permille,
                             env.agent[h].rsp_credit_target);
      end
      wait_streams(200000, "pre-cut requests");
      stop_recording();
      for (int h = 0; h < env.hosts; h++) check_responses_range(h, 0, cut, "pre-cut requests");

      // replay of the post-cut requests
      for (int c = 0; c < 4; c++) lengths[c] = c < env.channels ? captured[c].size() : 0;
      set_lengths(lengths);
      clear_irqs();
      replay_start();
      for (int h = 0; h < env.hosts; h++) begin
        request_t requests[$];
        requests_of(h, requests, cut);
        env.agent[h].record_stream(cycle_now);
        env.agent[h].reissue(requests, 300, 8, env.agent[h].rsp_credit_permille,
                             env.agent[h].rsp_credit_target);
      end
      wait_streams(200000, "replay from the cut");
      wait_replay_end(20000, value);
      stop_recording();
      axi_logging = 1'b0;
      expect_replay_status(0, 0, 1, 0, "replay from the cut");
      expect_irq(rh("EDG_IRQ_REPLAY_DONE") | rh("EDG_IRQ_REPLAY_DIVERGED"), rh(
                 "EDG_IRQ_REPLAY_DONE"), "replay from the cut");
      check_sequences("replay from the cut");
      for (int h = 0; h < env.hosts; h++) check_responses_range(h, cut, -1, "replay from the cut");
      env.finish("replay_triggered_cut");
    endtask

    // the requests a host sent in [from, end_cycle) of the capture, answered as they were then
    function void check_responses_range(int host, longint from, longint end_cycle, string what);
      edg_host_agent::stream_entry_t kept[$];
      kept = capture_stream[host];
      capture_stream[host].delete();
      foreach (kept[i])
      if (kept[i].cycle >= from && (end_cycle < 0 || kept[i].cycle < end_cycle))
        capture_stream[host].push_back(kept[i]);
      check_responses(host, 0, what);
      capture_stream[host] = kept;
    endfunction

    // every channel's log begins with a start record of the host trigger at the cut
    function void check_start_record(longint cut_time);
      for (int c = 0; c < env.channels; c++) begin
        bit [127:0] records[$];
        read_log(c, 1, records);
        if (record_field(records[0], "TYPE") != rh("EDG_RECORD_START") ||
            record_field(records[0], "CAUSE") != rh("EDG_TRIGGER_HOST") ||
            record_field(records[0], "TIME") != (cut_time & 48'hFFFF_FFFF_FFFF))
          tb_error($sformatf("channel %0d start record: type %0d cause %0d time 0x%012x, expected a host trigger at 0x%012x",
                             c, record_field(records[0], "TYPE"), record_field(records[0], "CAUSE"),
                             record_field(records[0], "TIME"), cut_time));
      end
    endfunction

    // failed log beats

    // The captured streams are replayed up to a marked line, with the host that owns the line's
    // first record held back, so a record of the line presented to the arbiter would wait rather
    // than be granted. The hold is let go if the channels stall on it for another reason.
    task replay_to_marked_line(int channel, longint line, bit read_fails, string what);
      int         diverging;
      longint     replayed;
      int         owner;
      int         owner_index;
      longint     diverged;
      longint     reached;
      longint     start;
      longint     last;
      int         presented;
      int         soon;
      bit [127:0] expected;
      edg_mem_config(100, 24, 0, 0);
      start = cycle_now;
      while (log_outstanding() != 0 && cycle_now - start < 5000) @(posedge env.ctrl.clk);
      void'(edg_mem_restore(cycle_now));
      set_captured_lengths();
      env.write(hdr("EDG_REG_IRQ_ENABLE"), rh("EDG_IRQ_REPLAY_DIVERGED"));
      clear_irqs();
      replay_start();

      diverging = edg_replay_predict(cycle_now);
      replayed  = edg_replay_commits(channel);
      if (diverging != channel || edg_replay_line(channel) != line)
        tb_error($sformatf("%s: the model expects channel %0d to diverge at line %0d, the test marked line %0d of channel %0d",
                           what, diverging, diverging >= 0 ? edg_replay_line(diverging) : -1, line,
                           channel));
      owner       = -1;
      owner_index = -1;
      if (replayed < captured[channel].size() &&
          captured_host[channel].size() == captured[channel].size()) begin
        owner       = captured_host[channel][replayed];
        owner_index = captured_index[channel][replayed];
      end
      $display("%s: channel %0d region line %0d marked after %0d commit records, host %0d held at request %0d",
               what, channel, line, replayed, owner, owner_index);
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].reissue_pause_at = h == owner ? owner_index : -1;
        env.agent[h].record_stream(cycle_now);
        env.agent[h].reissue(streams[h], 300, 4, env.agent[h].rsp_credit_permille,
                             env.agent[h].rsp_credit_target);
      end

      // the divergence, once every record before the line has been granted
      diverged = -1;
      reached  = -1;
      start    = cycle_now;
      while (diverged < 0 && cycle_now - start < 200000) begin
        @(posedge env.ctrl.clk);
        if (env.ctrl.irq === 1'b1) diverged = cycle_now;
        else if (reached < 0 && axi_commands[channel].size() >= replayed) reached = cycle_now;
        if (diverged < 0 && owner >= 0 && env.agent[owner].reissue_pause_at >= 0 &&
            ((reached >= 0 && cycle_now - reached > 3000) ||
             cycle_now - (axi_last_cycle > start ? axi_last_cycle : start) > 3000)) begin
          $display("%s: no divergence with host %0d held, %0d of %0d records presented; host let go",
                   what, owner, axi_commands[channel].size(), replayed);
          release_hosts();
        end
      end
      if (diverged < 0) tb_error($sformatf("%s: no divergence", what));
      $display("%s: interrupt at cycle %0d", what, diverged);
      env.cycles(40);

      // the records before the line, and none of the line's own, in replay
      presented = commands_before(channel, diverged, last);
      soon   = commands_before(channel, diverged + 16, last);
      if (presented > replayed)
        tb_error($sformatf("%s: channel %0d presented %0d host commands before the divergence, the lines before the marked one hold %0d",
                           what, channel, presented, replayed));
      if (soon < replayed)
        tb_error($sformatf("%s: channel %0d presented %0d of the %0d commands before the marked line by 16 cycles after the divergence",
                           what, channel, soon, replayed));
      for (int i = 0; i < replayed && i < axi_commands[channel].size(); i++)
      if (!same_command(axi_commands[channel][i], captured[channel][i])) begin
        tb_error($sformatf("%s: channel %0d command %0d is %s, the log has %s", what, channel, i,
                           command_text(axi_commands[channel][i]),
                           command_text(captured[channel][i])));
        break;
      end
      check_live_from(diverged, what);

      // every channel in live mode, every request answered once
      release_hosts();
      wait_streams(200000, what);
      stop_recording();
      axi_logging = 1'b0;
      expect_replay_status(0, 1, 0, 0, what);
      expect_irq(rh("EDG_IRQ_REPLAY_DONE") | rh("EDG_IRQ_REPLAY_DIVERGED") | hdr("EDG_IRQ_MEM_ERROR"),
                 rh("EDG_IRQ_REPLAY_DIVERGED") | (read_fails ? hdr("EDG_IRQ_MEM_ERROR") : 0), what);
      if (edg_mem_faults_pending() != 0)
        tb_error($sformatf("%s: the log read of line %0d of channel %0d was never made", what, line,
                           channel));
      if (edg_replay_predict(cycle_now) != diverging)
        tb_error($sformatf("%s: the log read answers changed the model's divergence", what));
      edg_replay_record(expected);
      expect_divergence(expected, what);
      for (int h = 0; h < env.hosts; h++) begin
        if (env.agent[h].recorded.size() != streams[h].size())
          tb_error($sformatf("%s: host %0d sent %0d of its %0d requests", what, h,
                             env.agent[h].recorded.size(), streams[h].size()));
        foreach (env.agent[h].recorded[i])
        if (!env.agent[h].recorded[i].answered) begin
          tb_error($sformatf("%s: host %0d request %0d was never answered", what, h, i));
          break;
        end
      end
      env.write(hdr("EDG_REG_IRQ_ENABLE"), hdr("EDG_IRQ_ALL"));
    endtask

    // a line near the middle of a channel's log, clear of its first and last lines
    function longint inner_line(int channel, int part, int parts);
      longint lines;
      lines = edg_trace_spill_count(channel);
      if (lines < 4) tb_error($sformatf("channel %0d spilled only %0d lines", channel, lines));
      return 1 + (lines - 2) * part / parts;
    endfunction

    task replay_log_slverr();
      int     channel;
      longint line;
      identified_capture(env.hosts == 8 ? 500 : 1500, 300, 4);
      channel = 1 % env.channels;
      line    = inner_line(channel, 1, 2);
      edg_mem_fault(channel, edg_log_address(line), 0, hdr("EDG_AXI_RESP_SLVERR"), 0,
                    FAULT_DATA_KEEP);
      replay_to_marked_line(channel, line, 1'b1, "SLVERR on a log read");
      env.finish("replay_log_slverr");
    endtask

    // zero data would decode as padding and start records would be skipped
    task replay_log_decerr();
      int     channel;
      longint line;
      identified_capture(env.hosts == 8 ? 500 : 1500, 300, 4);
      channel = 0;
      line    = inner_line(channel, 1, 3);
      edg_mem_fault(channel, edg_log_address(line), 0, hdr("EDG_AXI_RESP_DECERR"), 0,
                    FAULT_DATA_ZERO);
      replay_to_marked_line(channel, line, 1'b1, "DECERR with zero data");
      channel = env.channels - 1;
      line    = inner_line(channel, 2, 3);
      edg_mem_fault(channel, edg_log_address(line), 0, hdr("EDG_AXI_RESP_DECERR"), 0,
                    FAULT_DATA_START);
      replay_to_marked_line(channel, line, 1'b1, "DECERR with start records");
      env.finish("replay_log_decerr");
    endtask

    task replay_log_poison();
      int     channel;
      longint line;
      identified_capture(env.hosts == 8 ? 500 : 1500, 300, 4);
      channel = 2 % env.channels;
      line    = inner_line(channel, 3, 5);
      edg_mem_fault(channel, edg_log_address(line), 0, hdr("EDG_AXI_RESP_OKAY"), 1,
                    FAULT_DATA_KEEP);
      replay_to_marked_line(channel, line, 1'b1, "poison on a log read");
      replay_done_before_mark(0, 3, "poison past REPLAY_LENGTH");
      env.finish("replay_log_poison");
    endtask

    // a channel whose REPLAY_LENGTH ends before its marked line is done and raises no divergence,
    // although the read ahead has already marked the line
    task replay_done_before_mark(int channel, longint line, string what);
      int         lengths[4];
      int         value;
      longint     start;
      bit [127:0] expected;
      edg_mem_config(100, 24, 0, 0);
      start = cycle_now;
      while (log_outstanding() != 0 && cycle_now - start < 5000) @(posedge env.ctrl.clk);
      void'(edg_mem_restore(cycle_now));
      edg_mem_fault(channel, edg_log_address(line), 0, hdr("EDG_AXI_RESP_OKAY"), 1,
                    FAULT_DATA_KEEP);

      // the commits before the marked line, from the model with every length in force
      set_captured_lengths();
      edg_replay_begin(cycle_now);
      void'(edg_replay_predict(cycle_now));
      if (edg_replay_line(channel) != line)
        tb_error($sformatf("%s: the model does not reach line %0d of channel %0d", what, line,
                           channel));
      for (int c = 0; c < 4; c++) lengths[c] = c < env.channels ? captured[c].size() : 0;
      lengths[channel] = int'(edg_replay_commits(channel));
      set_lengths(lengths);
      clear_irqs();
      replay_start();
      if (edg_replay_predict(cycle_now) != -1)
        tb_error($sformatf("%s: the model still expects a divergence", what));
      $display("%s: channel %0d replays %0d commit records and line %0d is poisoned", what, channel,
               lengths[channel], line);
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].reissue_pause_at = -1;
        env.agent[h].record_stream(cycle_now);
        env.agent[h].reissue(streams[h], 300, 4, env.agent[h].rsp_credit_permille,
                             env.agent[h].rsp_credit_target);
      end
      wait_streams(200000, what);
      wait_replay_end(20000, value);
      stop_recording();
      axi_logging = 1'b0;
      expect_replay_status(0, 0, 1, 0, what);
      expect_irq(rh("EDG_IRQ_REPLAY_DONE") | rh("EDG_IRQ_REPLAY_DIVERGED") | hdr("EDG_IRQ_MEM_ERROR"),
                 rh("EDG_IRQ_REPLAY_DONE") | hdr("EDG_IRQ_MEM_ERROR"), what);
      if (edg_mem_faults_pending() != 0)
        tb_error($sformatf("%s: line %0d of channel %0d was never read", what, line, channel));
      edg_replay_record(expected);
      expect_divergence(expected, what);

      // each channel's replayed commands as logged, the shortened one live after its last
      for (int c = 0; c < env.channels; c++) begin
        if (c != channel && axi_commands[c].size() != captured[c].size())
          tb_error($sformatf("%s: channel %0d presented %0d host commands, the capture had %0d", what,
                             c, axi_commands[c].size(), captured[c].size()));
        for (int i = 0; i < lengths[c] && i < axi_commands[c].size(); i++)
        if (!same_command(axi_commands[c][i], captured[c][i])) begin
          tb_error($sformatf("%s: channel %0d command %0d is %s, the log has %s", what, c, i,
                             command_text(axi_commands[c][i]), command_text(captured[c][i])));
          break;
        end
      end
      for (int h = 0; h < env.hosts; h++)
      foreach (env.agent[h].recorded[i])
      if (!env.agent[h].recorded[i].answered) begin
        tb_error($sformatf("%s: host %0d request %0d was never answered", what, h, i));
        break;
      end
    endtask

    // the second of two captures of the same streams loses one spill write, and memory keeps the
    // first capture's line there
    task replay_damaged_spill();
      int           channel;
      int           gap_permille;
      int           gap_most;
      int           poison;
      int           reordered;
      longint       line;
      bit   [511:0] first_data;
      bit   [511:0] second_data;
      bit   [511:0] held;
      axi_command_t first_capture[4][$];
      edg_mem_config(100, 24, 150, 150);
      env.bring_up();
      trace_setup();
      make_streams(env.hosts == 8 ? 500 : 1500, 400, 300, 1'b0, 1'b1);

      timing_seed(0, gap_permille, gap_most);
      capture_streams(gap_permille, gap_most, 200000);
      check_damage("first capture");
      channel = 1 % env.channels;
      line    = inner_line(channel, 1, 2);
      edg_mem_peek(region_pool(channel, line), first_data, poison);
      for (int c = 0; c < env.channels; c++) first_capture[c] = captured[c];

      void'(edg_mem_restore(cycle_now));
      timing_seed(1, gap_permille, gap_most);
      edg_mem_fault(channel, edg_log_address(line), 1, hdr("EDG_AXI_RESP_SLVERR"), 0,
                    FAULT_DATA_KEEP);
      clear_irqs();
      capture_streams(gap_permille, gap_most, 200000);
      match_owners();
      if (edg_mem_faults_pending() != 0)
        tb_error($sformatf("second capture: region line %0d of channel %0d was never spilled", line,
                           channel));
      if (edg_trace_damaged_line(channel, cycle_now) != line)
        tb_error($sformatf("second capture: the model holds line %0d of channel %0d, not %0d",
                           edg_trace_damaged_line(channel, cycle_now), channel, line));
      check_damage("second capture");
      expect_irq(hdr("EDG_IRQ_MEM_ERROR"), hdr("EDG_IRQ_MEM_ERROR"), "failed spill write");

      // memory still holds the first capture's line, which the second would have replaced
      edg_mem_peek(region_pool(channel, line), held, poison);
      if (edg_trace_spilled_line(channel, line, second_data) == 0)
        tb_error($sformatf("second capture: no spill data of line %0d", line));
      if (held != first_data)
        tb_error($sformatf("region line %0d of channel %0d changed under a failed spill write", line,
                           channel));
      if (held == second_data)
        tb_error($sformatf("both captures spilled the same line %0d, so the replay cannot tell them apart",
                           line));
      reordered = 0;
      for (int c = 0; c < env.channels; c++)
      for (int i = 0; i < captured[c].size() && i < first_capture[c].size(); i++)
      if (!same_command(captured[c][i], first_capture[c][i])) begin
        reordered++;
        break;
      end
      $display("the timing seeds changed the commit order on %0d of %0d channels", reordered,
               env.channels);

      replay_to_marked_line(channel, line, 1'b0, "replay over a damaged line");
      env.finish("replay_damaged_spill");
    endtask
  endclass

endpackage

module edg_replay_axi_monitor
  import edg_pkg::*;
  import edg_tb_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input int                      channel,
    input logic                    awvalid,
    input logic                    awready,
    input logic [TRACKER_ID_W-1:0] awid,
    input logic [  AXI_ADDR_W-1:0] awaddr,
    input logic                    wvalid,
    input logic                    wready,
    input logic [      DATA_W-1:0] wdata,
    input logic [      MASK_W-1:0] wstrb,
    input logic                    wuser,
    input logic                    bvalid,
    input logic                    bready,
    input logic [TRACKER_ID_W-1:0] bid,
    input logic                    arvalid,
    input logic                    arready,
    input logic [TRACKER_ID_W-1:0] arid,
    input logic [  AXI_ADDR_W-1:0] araddr,
    input logic                    rvalid,
    input logic                    rready,
    input logic [TRACKER_ID_W-1:0] rid
);

  always @(posedge clk) begin
    if (rst_n !== 1'b1) edg_replay_tests_pkg::axi_reset(channel);
    else begin
      if (arvalid === 1'b1 && arready === 1'b1)
        edg_replay_tests_pkg::axi_address(channel, 1'b0, int'(arid), longint'(araddr), cycle_now);
      if (awvalid === 1'b1 && awready === 1'b1)
        edg_replay_tests_pkg::axi_address(channel, 1'b1, int'(awid), longint'(awaddr), cycle_now);
      if (wvalid === 1'b1 && wready === 1'b1)
        edg_replay_tests_pkg::axi_beat(channel, wdata, wstrb, wuser);
      if (rvalid === 1'b1 && rready === 1'b1)
        edg_replay_tests_pkg::axi_completion(channel, int'(rid));
      if (bvalid === 1'b1 && bready === 1'b1)
        edg_replay_tests_pkg::axi_completion(channel, int'(bid));
    end
  end

endmodule

bind edg_axi_memory edg_replay_axi_monitor replay_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .channel(CHANNEL),
    .awvalid(awvalid),
    .awready(awready),
    .awid(awid),
    .awaddr(awaddr),
    .wvalid(wvalid),
    .wready(wready),
    .wdata(wdata),
    .wstrb(wstrb),
    .wuser(wuser),
    .bvalid(bvalid),
    .bready(bready),
    .bid(bid),
    .arvalid(arvalid),
    .arready(arready),
    .arid(arid),
    .araddr(araddr),
    .rvalid(rvalid),
    .rready(rready),
    .rid(rid)
);
