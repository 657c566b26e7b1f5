package edg_env_pkg;
  import edg_tb_pkg::*;

  import "DPI-C" function int edg_inflight_limit_reset(input int trackers);

  localparam int OP_RD = 0;
  localparam int OP_WR = 1;
  localparam int OP_WRM = 2;

  // extents every test maps: private pairs, one shared, one read-only, one write-only
  localparam int INDEX_PRIVATE_A = 1;
  localparam int INDEX_PRIVATE_B = 2;
  localparam int INDEX_SHARED = 3;
  localparam int INDEX_READ_ONLY = 4;
  localparam int INDEX_WRITE_ONLY = 5;
  localparam int INDEX_UNMAPPED = 6;
  localparam int POOL_SHARED = 8;

  function automatic int pool_private_a(int host);
    return 16 + host;
  endfunction

  function automatic int pool_private_b(int host);
    return 32 + host;
  endfunction

  class edg_env;
    int                 hosts;
    int                 channels;
    int                 trackers;
    int                 records;
    int                 channel_bits;
    int                 filter_sets                = 1024;
    int                 filter_ways                = 8;
    int                 seed;
    int                 stream                     = 40;

    edg_apb_driver      apb;
    edg_host_agent      agent          [8];
    virtual edg_ctrl_if ctrl;

    bit                 init_done;
    bit                 check_counters             = 1'b1;
    longint             command_cycles;
    int                 extent_pool    [8] [4096];

    function new(int hosts, int channels, int trackers, int records, int seed,
                 virtual edg_ctrl_if ctrl, virtual edg_apb_if apb_vif);
      this.hosts = hosts;
      this.channels = channels;
      this.trackers = trackers;
      this.records = records;
      this.seed = seed;
      this.ctrl = ctrl;
      channel_bits = 0;
      while ((1 << channel_bits) < channels) channel_bits++;
      apb = new(apb_vif);
      foreach (extent_pool[h, e]) extent_pool[h][e] = -1;
    endfunction

    // register header through the model
    function int hdr(string name);
      return edg_header(name);
    endfunction

    function int hreg(int host, string name);
      return edg_host_reg(host, edg_header(name));
    endfunction

    function int creg(int channel, string name);
      return edg_channel_reg(channel, edg_header(name));
    endfunction

    function int field(int value, string name);
      int unsigned masked;
      masked = int'(value) & edg_header({name, "_MASK"});
      return int'(masked >> edg_header({name, "_SHIFT"}));
    endfunction

    function int place(int value, string name);
      return (value << edg_header({name, "_SHIFT"})) & edg_header({name, "_MASK"});
    endfunction

    task cycles(int count);
      repeat (count) @(posedge ctrl.clk);
    endtask

    task read(int address, output int value);
      apb.read(address, value);
    endtask

    task write(int address, int value);
      apb.write(address, value);
    endtask

    task commit();
      apb.write(hdr("EDG_REG_COMMIT"), hdr("EDG_COMMIT_APPLY_MASK"));
    endtask

    // reset asserted between clock edges; the testbench forgets what the block held
    task assert_reset();
      reset_in_progress = 1'b1;
      @(negedge ctrl.clk);
      ctrl.rst_n = 1'b0;
      edg_model_reset(cycle_now);
      apb.idle();
      init_done = 1'b0;
      foreach (extent_pool[h, e]) extent_pool[h][e] = -1;
      for (int h = 0; h < hosts; h++) begin
        agent[h].extent_index.delete();
        agent[h].extent_pool.delete();
        agent[h].random_on = 1'b0;
        agent[h].queue.delete();
        agent[h].first_error_valid = 1'b0;
        agent[h].set_allowance(reset_read_allowance(), reset_write_allowance(), 0);
      end
    endtask

    task release_reset();
      @(negedge ctrl.clk);
      ctrl.rst_n = 1'b1;
    endtask

    task reset(int length);
      assert_reset();
      repeat (length) @(posedge ctrl.clk);
      release_reset();
    endtask

    task end_reset();
      repeat (3) @(posedge ctrl.clk);
      reset_in_progress = 1'b0;
    endtask

    task check_identity();
      int value;
      read(hdr("EDG_REG_ID"), value);
      if (value != hdr("EDG_ID_VALUE")) tb_error($sformatf("ID reads 0x%08x", value));
      read(hdr("EDG_REG_BUILD"), value);
      if (value != edg_build_value(hosts, channels, trackers, records))
        tb_error($sformatf(
                 "BUILD reads 0x%08x, expected 0x%08x",
                 value,
                 edg_build_value(
                     hosts, channels, trackers, records
                 )
                 ));
    endtask

    task expect_register(int address, int expected, string name);
      int value;
      read(address, value);
      if (value != expected)
        tb_error($sformatf("%s reads 0x%08x, expected 0x%08x", name, value, expected));
    endtask

    // every register at its reset value, as the header gives it
    task check_reset_values();
      expect_register(hdr("EDG_REG_IRQ_ENABLE"), hdr("EDG_IRQ_ENABLE_RESET"), "IRQ_ENABLE");
      expect_register(hdr("EDG_REG_INFLIGHT_LIMIT"), edg_inflight_limit_reset(trackers),
                      "INFLIGHT_LIMIT");
      expect_register(hdr("EDG_REG_RSP_TIMEOUT"), hdr("EDG_RSP_TIMEOUT_RESET"), "RSP_TIMEOUT");
      expect_register(hdr("EDG_REG_TRACE_BASE"), hdr("EDG_TRACE_BASE_RESET"), "TRACE_BASE");
      expect_register(hdr("EDG_REG_EXT_OWNERS"), hdr("EDG_EXT_OWNERS_RESET"), "EXT_OWNERS");
      expect_register(hdr("EDG_REG_EXT_ENTRY"), hdr("EDG_EXT_ENTRY_RESET"), "EXT_ENTRY");
      expect_register(hdr("EDG_REG_EXT_STATUS"), hdr("EDG_EXT_STATUS_RESET"), "EXT_STATUS");
      for (int h = 0; h < hosts; h++) begin
        expect_register(hreg(h, "EDG_HREG_WEIGHT"), hdr("EDG_HOST_WEIGHT_RESET"), $sformatf(
                        "host %0d WEIGHT", h));
        expect_register(hreg(h, "EDG_HREG_MAX_RATE"), hdr("EDG_HOST_MAX_RATE_RESET"), $sformatf(
                        "host %0d MAX_RATE", h));
        expect_register(hreg(h, "EDG_HREG_MAX_DEPTH"), hdr("EDG_HOST_MAX_DEPTH_RESET"), $sformatf(
                        "host %0d MAX_DEPTH", h));
        expect_register(hreg(h, "EDG_HREG_MIN_DEPTH"), hdr("EDG_HOST_MIN_DEPTH_RESET"), $sformatf(
                        "host %0d MIN_DEPTH", h));
        expect_register(hreg(h, "EDG_HREG_TRACKER"), edg_tracker_reset(trackers, hosts), $sformatf(
                        "host %0d TRACKER", h));
        expect_register(hreg(h, "EDG_HREG_CREDITS"), hdr("EDG_HOST_CREDITS_RESET"), $sformatf(
                        "host %0d CREDITS", h));
        for (int c = 0; c < channels; c++)
        expect_register(edg_host_min_rate_reg(h, c), hdr("EDG_HOST_MIN_RATE_RESET"), $sformatf(
                        "host %0d MIN_RATE[%0d]", h, c));
        expect_register(hreg(h, "EDG_HREG_ERR_LOG"), hdr("EDG_HOST_ERR_LOG_RESET"), $sformatf(
                        "host %0d ERR_LOG", h));
        expect_register(hreg(h, "EDG_HREG_REQ_COUNT"), hdr("EDG_COUNTER_RESET"), $sformatf(
                        "host %0d REQ_COUNT", h));
        expect_register(hreg(h, "EDG_HREG_RSP_COUNT"), hdr("EDG_COUNTER_RESET"), $sformatf(
                        "host %0d RSP_COUNT", h));
        expect_register(hreg(h, "EDG_HREG_ERR_COUNT"), hdr("EDG_COUNTER_RESET"), $sformatf(
                        "host %0d ERR_COUNT", h));
      end
      for (int c = 0; c < channels; c++) begin
        expect_register(creg(c, "EDG_CREG_GRANTS"), hdr("EDG_COUNTER_RESET"), $sformatf(
                        "channel %0d GRANTS", c));
        expect_register(creg(c, "EDG_CREG_READS"), hdr("EDG_COUNTER_RESET"), $sformatf(
                        "channel %0d READS", c));
        expect_register(creg(c, "EDG_CREG_WRITES"), hdr("EDG_COUNTER_RESET"), $sformatf(
                        "channel %0d WRITES", c));
        expect_register(creg(c, "EDG_CREG_MEM_ERRORS"), hdr("EDG_COUNTER_RESET"), $sformatf(
                        "channel %0d MEM_ERRORS", c));
        expect_register(creg(c, "EDG_CREG_POISON"), hdr("EDG_COUNTER_RESET"), $sformatf(
                        "channel %0d POISON", c));
      end
    endtask

    // unmapped offsets answer PSLVERR and read 0
    task check_unmapped(int address);
      int rdata;
      bit slverr;
      apb.transfer(1'b0, address, 0, rdata, slverr);
      if (!slverr || rdata != 0)
        tb_error(
            $sformatf(
            "read of unmapped offset 0x%03x gave PSLVERR %0d data 0x%08x", address, slverr, rdata));
      apb.transfer(1'b1, address, 'h5A5A5A5A, rdata, slverr);
      if (!slverr) tb_error($sformatf("write to unmapped offset 0x%03x gave no PSLVERR", address));
    endtask

    task wait_init(int active_hosts = -1);
      int     value;
      longint start;
      start = cycle_now;
      forever begin
        read(hdr("EDG_REG_STATUS"), value);
        if (field(value, "EDG_STATUS_INIT_DONE") != 0) break;
        if (cycle_now - start > hdr("EDG_MAP_CLEAR_CYCLES") + 200) begin
          tb_error("STATUS.init_done did not rise after the map clear");
          break;
        end
      end
      init_done = 1'b1;
      read(hdr("EDG_REG_IRQ_STATUS"), value);
      if ((value & hdr("EDG_IRQ_INIT_DONE")) == 0)
        tb_error("IRQ_STATUS.init_done is not set after the map clear");
      write(hdr("EDG_REG_IRQ_STATUS"), hdr("EDG_IRQ_INIT_DONE"));
      start = cycle_now;
      for (int h = 0; h < hosts; h++)
        while (active_hosts[h] && !agent[h].active) begin
          @(posedge ctrl.clk);
          if (cycle_now - start > 200) begin
            tb_error($sformatf("host %0d is not active after init", h));
            break;
          end
        end
    endtask

    // one extent command, its status predicted by the model
    task extent_command(int cmd, int owners, int index, int pool, bit read_right, bit write_right,
                        output int status, input bit coherent = 1'b0);
      int expected;
      extent_setup(cmd, owners, index, pool, read_right, write_right, expected, coherent);
      extent_issue(cmd);
      extent_wait(cmd, owners, index, pool, expected, status);
    endtask

    // owners and entry written, the model told what to expect
    task extent_setup(int cmd, int owners, int index, int pool, bit read_right, bit write_right,
                      output int expected, input bit coherent = 1'b0);
      expected = edg_model_ext_begin_coherent(cmd, owners, index, pool, read_right, write_right,
                                              coherent, init_done, cycle_now);
      write(hdr("EDG_REG_EXT_OWNERS"), owners);
      write(hdr("EDG_REG_EXT_ENTRY"), place(index, "EDG_EXT_ENTRY_INDEX") | place(
            pool, "EDG_EXT_ENTRY_POOL_EXTENT") | place(read_right, "EDG_EXT_ENTRY_READ") | place(
            write_right, "EDG_EXT_ENTRY_WRITE") | place(coherent, "EDG_EXT_ENTRY_COHERENT"));
    endtask

    task extent_issue(int cmd);
      write(hdr("EDG_REG_EXT_CMD"), cmd);
      edg_model_ext_armed(apb.access_cycle);
    endtask

    task extent_wait(int cmd, int owners, int index, int pool, int expected, output int status);
      int     value;
      longint last_busy;
      longint start;
      last_busy = cycle_now;
      start = cycle_now;
      forever begin
        read(hdr("EDG_REG_EXT_STATUS"), value);
        if (field(value, "EDG_EXT_STATUS_BUSY") == 0 && field(value, "EDG_EXT_STATUS_DONE") != 0)
          break;
        last_busy = cycle_now;
        if (cycle_now - start > 20000) begin
          tb_error($sformatf("extent command %0d on index %0d never completed", cmd, index));
          break;
        end
      end
      status = field(value, "EDG_EXT_STATUS_CODE");
      command_cycles = cycle_now - start;
      if (status != expected)
        tb_error($sformatf(
                 "extent command %0d owners 0x%02x index %0d pool %0d: status %0d, expected %0d",
                 cmd,
                 owners,
                 index,
                 pool,
                 status,
                 expected
                 ));
      if (expected == hdr("EDG_EXT_STATUS_OK")) begin
        edg_model_ext_settled(apb.access_cycle);
        edg_model_ext_end(last_busy + 1);
      end

      // every command ends with EXTENT_DONE, refused ones too
      read(hdr("EDG_REG_IRQ_STATUS"), value);
      if ((value & hdr("EDG_IRQ_EXTENT_DONE")) == 0)
        tb_error("IRQ_STATUS.extent_done is not set after a command");
      write(hdr("EDG_REG_IRQ_STATUS"), hdr("EDG_IRQ_EXTENT_DONE"));
    endtask

    task add_extent(int owners, int index, int pool, bit read_right = 1'b1, bit write_right = 1'b1,
                    bit random_use = 1'b1);
      int status;
      extent_command(hdr("EDG_EXT_CMD_ADD"), owners, index, pool, read_right, write_right, status);
      if (status != hdr("EDG_EXT_STATUS_OK")) return;
      for (int h = 0; h < hosts; h++) begin
        if (!owners[h]) continue;
        extent_pool[h][index] = pool;
        if (random_use && read_right && write_right) begin
          agent[h].extent_index.push_back(index);
          agent[h].extent_pool.push_back(pool);
        end
      end
    endtask

    // a coherent mapping, kept out of the agents' plain random traffic
    task add_coherent_extent(int owners, int index, int pool, bit read_right = 1'b1,
                             bit write_right = 1'b1);
      int status;
      extent_command(hdr("EDG_EXT_CMD_ADD"), owners, index, pool, read_right, write_right, status,
                     1'b1);
      if (status != hdr("EDG_EXT_STATUS_OK")) return;
      for (int h = 0; h < hosts; h++) if (owners[h]) extent_pool[h][index] = pool;
    endtask

    function int freg(int channel, string name);
      return edg_filter_reg(channel, edg_header(name));
    endfunction

    task release_extent(int owners, int index);
      int status;
      extent_command(hdr("EDG_EXT_CMD_RELEASE"), owners, index, 0, 1'b0, 1'b0, status);
      if (status != hdr("EDG_EXT_STATUS_OK")) return;
      for (int h = 0; h < hosts; h++) begin
        if (!owners[h]) continue;
        extent_pool[h][index] = -1;
        for (int i = agent[h].extent_index.size() - 1; i >= 0; i--)
        if (agent[h].extent_index[i] == index) begin
          agent[h].extent_index.delete(i);
          agent[h].extent_pool.delete(i);
        end
      end
    endtask

    // host line of a mapped extent whose pool line lands on the given channel
    function longint line_on(int host, int index, int offset, int channel);
      longint pool;
      int     landed;
      offset = offset & 'hFFFFFF;
      if (channel_bits > 0 && extent_pool[host][index] >= 0) begin
        pool   = (longint'(extent_pool[host][index]) << 24) | longint'(offset);
        landed = edg_channel_of(pool);
        offset = offset ^ ((landed ^ channel) & ((1 << channel_bits) - 1));
      end
      return (longint'(index) << 24) | longint'(offset);
    endfunction

    function longint pool_line(int host, longint line);
      return edg_model_pool_line(host, line);
    endfunction

    function int random_offset();
      return edg_rand32(stream) & 'hFFFFFF;
    endfunction

    // the common map: two private extents, one shared, one read-only and one write-only per host
    task standard_map();
      int all;
      all = (1 << hosts) - 1;
      for (int h = 0; h < hosts; h++) begin
        add_extent(1 << h, INDEX_PRIVATE_A, pool_private_a(h));
        add_extent(1 << h, INDEX_PRIVATE_B, pool_private_b(h));
        add_extent(1 << h, INDEX_READ_ONLY, 48 + h, 1'b1, 1'b0);
        add_extent(1 << h, INDEX_WRITE_ONLY, 56 + h, 1'b0, 1'b1);
      end
      add_extent(all, INDEX_SHARED, POOL_SHARED, 1'b1, 1'b1, 1'b0);
    endtask

    task bring_up();
      reset(8);
      end_reset();
      check_identity();
      check_reset_values();
      write(hdr("EDG_REG_IRQ_ENABLE"), hdr("EDG_IRQ_ALL"));
      wait_init();
      standard_map();
    endtask

    // memory and host back-pressure used by the functional tests
    function void busy_settings();
      edg_mem_config(100, 24, 150, 150);
      for (int h = 0; h < hosts; h++) begin
        if (h % 2 == 0) begin
          agent[h].rsp_credit_permille = 100 + edg_rand_below(stream, 300);
          agent[h].rsp_credit_target   = 1 + edg_rand_below(stream, 4);
        end else begin
          agent[h].rsp_credit_permille = 300 + edg_rand_below(stream, 700);
          agent[h].rsp_credit_target   = 2 + edg_rand_below(stream, 127);
        end
      end
    endfunction

    function void quiet_settings();
      edg_mem_config(100, 0, 0, 0);
      for (int h = 0; h < hosts; h++) begin
        agent[h].rsp_credit_permille = 1000;
        agent[h].rsp_credit_target   = 128;
      end
    endfunction

    function void random_traffic(int host, bit on, int send_permille = 1000,
                                 int read_permille = 500, int write_permille = 300);
      // a request prepared under the previous mix is dropped, so it cannot leak into the next phase
      agent[host].have_next = 1'b0;
      agent[host].random_on = on;
      agent[host].send_permille = send_permille;
      agent[host].read_permille = read_permille;
      agent[host].write_permille = write_permille;
    endfunction

    // the host's last response against the data it must have read
    task expect_data(int host, bit [511:0] expected, string what);
      if (agent[host].last_opcode != hdr("EDG_RSP_DATA") || agent[host].last_data != expected)
        tb_error($sformatf(
                 "%s: host %0d read opcode %0d word0 0x%08x, expected DATA word0 0x%08x",
                 what,
                 host,
                 agent[host].last_opcode,
                 agent[host].last_data[31:0],
                 expected[31:0]
                 ));
    endtask

    task wait_idle(int host, int limit = 20000);
      longint start;
      start = cycle_now;
      while (!agent[host].idle() && agent[host].active) begin
        @(posedge ctrl.clk);
        if (cycle_now - start > limit) begin
          tb_error($sformatf(
                   "host %0d did not drain: %0d outstanding, %0d queued",
                   host,
                   agent[host].outstanding,
                   agent[host].queue.size()
                   ));
          break;
        end
      end
    endtask

    task drain();
      for (int h = 0; h < hosts; h++) agent[h].random_on = 1'b0;
      for (int h = 0; h < hosts; h++) wait_idle(h, 40000);
    endtask

    task check_registers();
      int value;
      for (int h = 0; h < hosts; h++) begin
        read(hreg(h, "EDG_HREG_REQ_COUNT"), value);
        if (value != int'(edg_model_host_count(h, 0)))
          tb_error($sformatf(
                   "host %0d REQ_COUNT %0d, expected %0d", h, value, edg_model_host_count(h, 0)));
        read(hreg(h, "EDG_HREG_RSP_COUNT"), value);
        if (value != int'(edg_model_host_count(h, 1)))
          tb_error($sformatf(
                   "host %0d RSP_COUNT %0d, expected %0d", h, value, edg_model_host_count(h, 1)));
        read(hreg(h, "EDG_HREG_ERR_COUNT"), value);
        if (value != int'(edg_model_host_count(h, 2)))
          tb_error($sformatf(
                   "host %0d ERR_COUNT %0d, expected %0d", h, value, edg_model_host_count(h, 2)));
        read(hreg(h, "EDG_HREG_ERR_LOG"), value);
        if (agent[h].first_error_valid) begin
          if (field(
                  value, "EDG_HOST_ERR_LOG_VALID"
              ) != 1 || field(
                  value, "EDG_HOST_ERR_LOG_CODE"
              ) != agent[h].first_error_code || field(
                  value, "EDG_HOST_ERR_LOG_TAG"
              ) != agent[h].first_error_tag)
            tb_error($sformatf(
                     "host %0d ERR_LOG 0x%08x, expected code %0d tag %0d",
                     h,
                     value,
                     agent[h].first_error_code,
                     agent[h].first_error_tag
                     ));
        end else if (field(value, "EDG_HOST_ERR_LOG_VALID") != 0)
          tb_error($sformatf("host %0d ERR_LOG 0x%08x without an error", h, value));
      end
      for (int c = 0; c < channels; c++) begin
        // a WB or EVC of a host that went fatal is granted without memory access or response
        read(creg(c, "EDG_CREG_GRANTS"), value);
        if (value < int'(edg_mem_count(c, COUNT_COMMANDS) + edg_mem_count(c, COUNT_DOWN_GRANTS_CERTAIN)) ||
            value > int'(edg_mem_count(c, COUNT_COMMANDS) + edg_mem_count(c, COUNT_DOWN_GRANTS_POSSIBLE)))
          tb_error($sformatf(
                   "channel %0d GRANTS %0d, memory saw %0d and %0d to %0d WB or EVC of fatal hosts passed decode",
                   c,
                   value,
                   edg_mem_count(c, COUNT_COMMANDS),
                   edg_mem_count(c, COUNT_DOWN_GRANTS_CERTAIN),
                   edg_mem_count(c, COUNT_DOWN_GRANTS_POSSIBLE)
                   ));
        read(creg(c, "EDG_CREG_READS"), value);
        if (value != int'(edg_mem_count(c, COUNT_READS)))
          tb_error($sformatf(
                   "channel %0d READS %0d, memory saw %0d", c, value, edg_mem_count(c, COUNT_READS)
                   ));
        read(creg(c, "EDG_CREG_WRITES"), value);
        if (value != int'(edg_mem_count(c, COUNT_WRITES)))
          tb_error(
              $sformatf(
              "channel %0d WRITES %0d, memory saw %0d", c, value, edg_mem_count(c, COUNT_WRITES)));
        read(creg(c, "EDG_CREG_MEM_ERRORS"), value);
        if (value != int'(edg_mem_count(c, COUNT_MEM_ERRORS)))
          tb_error($sformatf(
                   "channel %0d MEM_ERRORS %0d, memory gave %0d",
                   c,
                   value,
                   edg_mem_count(
                       c, COUNT_MEM_ERRORS
                   )
                   ));
        read(creg(c, "EDG_CREG_POISON"), value);
        if (value != int'(edg_mem_count(c, COUNT_POISON)))
          tb_error(
              $sformatf(
              "channel %0d POISON %0d, memory gave %0d", c, value, edg_mem_count(c, COUNT_POISON)));
      end
    endtask

    function void report_state();
      for (int h = 0; h < hosts; h++) begin
        $display(
            "host %0d: active %0d, %0d outstanding, %0d queued, %0d read, %0d write, %0d response credits",
            h, agent[h].active, agent[h].outstanding, agent[h].queue.size(), agent[h].held_read,
            agent[h].held_write, agent[h].pool_rsp_credits);
      end
    endfunction

    task finish(string name);
      int errors;
      drain();
      cycles(300);
      edg_model_final(cycle_now);
      for (int h = 0; h < hosts; h++)
        $display(
            "host %0d: %0d requests, %0d answered, %0d errors, load classes %0d %0d %0d %0d",
            h,
            agent[h].sent,
            agent[h].answered,
            agent[h].errors_seen,
            agent[h].load_class_seen[0],
            agent[h].load_class_seen[1],
            agent[h].load_class_seen[2],
            agent[h].load_class_seen[3]
        );
      for (int c = 0; c < channels; c++)
        $display(
            "channel %0d: %0d reads, %0d writes, %0d memory errors, %0d poisoned reads",
            c,
            edg_mem_count(
                c, COUNT_READS
            ),
            edg_mem_count(
                c, COUNT_WRITES
            ),
            edg_mem_count(
                c, COUNT_MEM_ERRORS
            ),
            edg_mem_count(
                c, COUNT_POISON
            )
        );
      $display("finished at cycle %0d", cycle_now);
      if (check_counters) check_registers();
      errors = tb_errors + edg_model_errors();
      if (errors == 0) $display("TEST %s PASSED", name);
      else begin
        $error("TEST %s: %0d testbench and %0d model errors", name, tb_errors, edg_model_errors());
        $fatal(1, "TEST %s FAILED", name);
      end
      $finish;
    endtask
  endclass

endpackage
