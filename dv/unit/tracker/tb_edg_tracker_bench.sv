module tb_edg_tracker_bench
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 2,
    parameter int unsigned TRACKERS = 64,
    parameter bit WITH_RESPONSE = 1'b1,
    parameter bit COHERENT = 1'b1
);

  localparam int unsigned ENTRY_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam int unsigned CYCLE_LIMIT = 200000;
  // a run this long needs a pop of the same list and a staging credit in every cycle
  localparam int unsigned ONE_HOST_RUN = (TRACKERS > 4 * STAGING_DEPTH) ? 4 * STAGING_DEPTH : TRACKERS - 1;
  localparam int unsigned LINE_SPACE = 1024;
  localparam int unsigned LOG_RESERVE_RESET = (TRACKERS * 11 / 64 > 1) ? TRACKERS * 11 / 64 : 1;
  localparam int unsigned SHARED_TEST_RESERVE = TRACKERS / (4 * NUM_HOSTS);
  localparam int unsigned LOG_INDEXES = 1 << LOG_INDEX_W;
  localparam int unsigned ERROR_LIMIT = 100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  string build_name = $sformatf("%0d hosts, %0d entries%s", NUM_HOSTS, TRACKERS,
                                COHERENT ? "" : ", no filter");
  logic finished = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;

  // test knobs, set per phase
  int unsigned grant_percent;
  int unsigned issue_percent;
  int unsigned ready_percent;
  int unsigned pop_percent;
  int unsigned error_percent;
  int unsigned latency_max;
  int unsigned requests_left;
  logic first_class_mix;
  logic reads_only;
  logic single_host;
  int unsigned log_percent;
  int unsigned log_read_percent;
  logic shared_watch;

  // dut ports
  logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] reserve;
  logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] cap;
  logic [TRACKER_COUNT_W-1:0] log_reserve;
  logic [NUM_HOSTS-1:0] entry_ok;
  logic log_entry_ok;
  logic [TRACKER_ID_W-1:0] free_entry;
  logic alloc;
  logic [REQUESTER_ID_W-1:0] alloc_requester;
  grant_t grant_q;
  logic [COMPLETE_PORTS-1:0] second_done;
  issue_t issue_q;
  logic issue_ready;
  complete_t release_entry;
  complete_t [COMPLETE_PORTS-1:0] complete;
  epoch_done_t [COMPLETE_PORTS-1:0] extent_done;
  logic [TRACKER_COUNT_W-1:0] evict_reserve;
  logic evict_entry_ok;
  complete_t evicted;
  coherent_event_t coherent_event;
  wdata_read_t wdata_read;
  wdata_t [NUM_HOSTS-1:0] wdata_q;
  logic awvalid;
  logic awready_q;
  logic [TRACKER_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready_q;
  logic [DATA_W-1:0] wdata;
  logic [MASK_W-1:0] wstrb;
  logic wlast;
  logic wuser;
  logic bvalid_q;
  logic bready;
  logic [TRACKER_ID_W-1:0] bid_q;
  logic [1:0] bresp_q;
  logic arvalid;
  logic arready_q;
  logic [TRACKER_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid_q;
  logic rready;
  logic [TRACKER_ID_W-1:0] rid_q;
  logic [DATA_W-1:0] rdata_q;
  logic [1:0] rresp_q;
  logic ruser_q;
  response_t response;
  logic [HOST_ID_W-1:0] response_host;
  logic [NUM_HOSTS-1:0] credit_q;
  logic [NUM_HOSTS-1:0] staging_credit;
  channel_event_t regs_event;
  logic [NUM_HOSTS-1:0] snoop_held;
  logic [NUM_HOSTS-1:0] tags_short_q;
  log_wdata_read_t log_wdata_read;
  wdata_t log_wdata_q;
  log_rdata_t log_rdata;
  logic log_write_done;

  edg_tracker #(
      .NUM_HOSTS(NUM_HOSTS),
      .TRACKERS (TRACKERS),
      .COHERENT (COHERENT)
  ) dut (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .regs_tracker_reserve_i           (reserve),
      .regs_tracker_cap_i               (cap),
      .regs_tracker_log_reserve_i       (log_reserve),
      .regs_tracker_evict_reserve_i     (evict_reserve),
      .tracker_arbiter_entry_ok_o       (entry_ok),
      .tracker_arbiter_log_entry_ok_o   (log_entry_ok),
      .tracker_arbiter_evict_entry_ok_o (evict_entry_ok),
      .tracker_arbiter_free_entry_o     (free_entry),
      .arbiter_tracker_alloc_i          (alloc),
      .arbiter_tracker_alloc_requester_i(alloc_requester),
      .arbiter_tracker_grant_i          (grant_q),
      .tracker_arbiter_second_done_o    (second_done),
      .hazard_tracker_issue_i           (issue_q),
      .tracker_hazard_issue_ready_o     (issue_ready),
      .hazard_tracker_release_i         (release_entry),
      .tracker_hazard_complete_o        (complete),
      .tracker_extent_done_o            (extent_done),
      .filter_tracker_plan_i            ('0),
      .ingress_tracker_answer_i         ('0),
      .ingress_tracker_fatal_i          ('0),
      .ingress_tracker_tags_short_i     (tags_short_q),
      .tracker_filter_evicted_o         (evicted),
      .tracker_regs_coherent_o          (coherent_event),
      .tracker_ingress_wdata_read_o     (wdata_read),
      .ingress_tracker_wdata_i          (wdata_q),
      .tracker_log_wdata_read_o         (log_wdata_read),
      .log_tracker_wdata_i              (log_wdata_q),
      .tracker_log_rdata_o              (log_rdata),
      .tracker_log_write_done_o         (log_write_done),
      .pool_mem_awvalid_o               (awvalid),
      .mem_pool_awready_i               (awready_q),
      .pool_mem_awid_o                  (awid),
      .pool_mem_awaddr_o                (awaddr),
      .pool_mem_awlen_o                 (awlen),
      .pool_mem_awsize_o                (awsize),
      .pool_mem_awburst_o               (awburst),
      .pool_mem_wvalid_o                (wvalid),
      .mem_pool_wready_i                (wready_q),
      .pool_mem_wdata_o                 (wdata),
      .pool_mem_wstrb_o                 (wstrb),
      .pool_mem_wlast_o                 (wlast),
      .pool_mem_wuser_o                 (wuser),
      .mem_pool_bvalid_i                (bvalid_q),
      .pool_mem_bready_o                (bready),
      .mem_pool_bid_i                   (bid_q),
      .mem_pool_bresp_i                 (bresp_q),
      .pool_mem_arvalid_o               (arvalid),
      .mem_pool_arready_i               (arready_q),
      .pool_mem_arid_o                  (arid),
      .pool_mem_araddr_o                (araddr),
      .pool_mem_arlen_o                 (arlen),
      .pool_mem_arsize_o                (arsize),
      .pool_mem_arburst_o               (arburst),
      .mem_pool_rvalid_i                (rvalid_q),
      .pool_mem_rready_o                (rready),
      .mem_pool_rid_i                   (rid_q),
      .mem_pool_rdata_i                 (rdata_q),
      .mem_pool_rresp_i                 (rresp_q),
      .mem_pool_rlast_i                 (1'b1),
      .mem_pool_ruser_i                 (ruser_q),
      .tracker_response_o               (response),
      .tracker_response_host_o          (response_host),
      .response_tracker_credit_i        (staging_credit),
      .tracker_ingress_snoop_held_o     (snoop_held),
      .tracker_regs_event_o             (regs_event)
  );

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s, cycle %0d: %s", build_name, cycle, what);
      if (errors >= ERROR_LIMIT) $fatal(1, "%s: stopped after %0d errors", build_name, errors);
    end
  endtask

  function automatic logic [DATA_W-1:0] random_line_data();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  // what the testbench expects of every entry
  typedef struct {
    logic                   busy;
    logic                   is_log;
    logic [LOG_INDEX_W-1:0] index;
    int unsigned            host;
    logic [TAG_W-1:0]       tag;
    opcode_e                opcode;
    logic [POOL_LINE_W-1:0] line;
    int unsigned            slot;
    logic                   epoch;
    logic                   first_class;
    logic                   done;
    logic [DATA_W-1:0]      data;
    logic                   poison;
    wdata_t                 sent;
    error_e                 error;
    logic                   completed;
    int unsigned            issue_cycle;
    int unsigned            r_cycle;
  } expect_t;

  expect_t expected[TRACKERS];
  logic [DATA_W-1:0] memory[logic [POOL_LINE_W-1:0]];
  logic [POOL_LINE_W-1:0] line_busy[$];
  logic [TAG_W-1:0] tag_busy[NUM_HOSTS][$];
  logic [NUM_HOSTS-1:0][DATA_SLOTS-1:0] slot_busy;
  wdata_t bank[NUM_HOSTS][DATA_SLOTS];
  int unsigned issue_order[$];
  int unsigned granted_waiting[$];
  int unsigned staging[NUM_HOSTS][$];
  int unsigned responses = 0;
  int unsigned grants = 0;
  int unsigned total_grants = 0;
  int unsigned log_grants = 0;
  int unsigned log_done = 0;
  int unsigned total_log_grants = 0;
  int unsigned bank_reads = 0;
  int unsigned model_bank_reads = 0;
  int unsigned model_log_writes = 0;

  // log commands in flight, by ring line index
  int unsigned log_index_entry[logic [LOG_INDEX_W-1:0]];
  int unsigned log_write_issued[$];
  int unsigned model_log_used = 0;
  int unsigned max_log_used = 0;
  int unsigned model_used[NUM_HOSTS];
  int unsigned max_borrowed = 0;
  int unsigned first_issue_latency = 0;
  int unsigned first_response_latency = 0;

  function automatic logic tag_in_use(int unsigned host, logic [TAG_W-1:0] tag);
    for (int i = 0; i < tag_busy[host].size(); i++) if (tag_busy[host][i] == tag) return 1'b1;
    return 1'b0;
  endfunction

  // EVICT_RESERVE 0 is held back as 1, where the filter is built
  function automatic int unsigned shared_size();
    int unsigned reserved;
    reserved = int'(log_reserve);
    if (COHERENT) reserved += (evict_reserve == '0) ? 1 : int'(evict_reserve);
    for (int h = 0; h < NUM_HOSTS; h++) reserved += int'(reserve[h]);
    return (reserved < TRACKERS) ? TRACKERS - reserved : 0;
  endfunction

  function automatic int unsigned borrowed_now();
    int unsigned borrowed;
    borrowed = 0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (model_used[h] > int'(reserve[h])) borrowed += model_used[h] - int'(reserve[h]);
    end
    return borrowed;
  endfunction

  function automatic logic line_in_use(logic [POOL_LINE_W-1:0] line);
    foreach (line_busy[i]) if (line_busy[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  // a response is matched before the next allocation, which may reuse its entry
  expect_t port_expect[NUM_HOSTS][logic [TAG_W-1:0]];

  task automatic take_response();
    if (response.valid) begin
      int found;
      int unsigned host;
      host  = int'(response_host);
      found = -1;
      for (int e = 0; e < TRACKERS; e++) begin
        if (expected[e].busy && expected[e].completed && expected[e].host == host &&
            expected[e].tag == response.tag)
          found = e;
      end
      check(host < NUM_HOSTS, "response host");
      check(found >= 0, $sformatf("response host %0d tag %0d matches no entry", host, response.tag
            ));
      if (found >= 0) begin
        expect_t want;
        want = expected[found];
        if (want.error != ERR_NONE) begin
          check(response.opcode == RSP_ERR && response.error == want.error, "error response");
        end else if (want.opcode == OP_RD) begin
          check(response.opcode == RSP_DATA, "data opcode");
          check(response.data == want.data, "read data");
          check(response.poison == want.poison, "poison");
        end else begin
          check(response.opcode == RSP_CMP, "write completion opcode");
        end
        if (!WITH_RESPONSE && first_response_latency == 0 && want.opcode == OP_RD)
          first_response_latency = cycle - want.r_cycle;
        if (WITH_RESPONSE) begin
          check(!port_expect[host].exists(want.tag), "tag answered twice");
          port_expect[host][want.tag] = want;
        end
        check(!want.is_log, "response for a log command");
        expected[found].busy = 1'b0;
        if (model_used[host] > 0) model_used[host]--;
        for (int i = 0; i < tag_busy[host].size(); i++) begin
          if (tag_busy[host][i] == want.tag) begin
            tag_busy[host].delete(i);
            break;
          end
        end
        for (int i = 0; i < line_busy.size(); i++) begin
          if (line_busy[i] == want.line) begin
            line_busy.delete(i);
            break;
          end
        end
        responses++;
      end
      if (!WITH_RESPONSE) begin
        staging[host].push_back(found);
        check(staging[host].size() <= STAGING_DEPTH, "staging overflow");
      end
    end
  endtask

  // arbiter model: alloc in the pick cycle from the registered entry_ok
  logic want_alloc_q;
  logic want_log_q;
  int unsigned want_host_q;
  opcode_e want_opcode_q;

  assign alloc = rst_n && want_alloc_q && (want_log_q ? log_entry_ok : entry_ok[want_host_q]);
  assign alloc_requester = want_log_q ? REQUESTER_ID_W'(NUM_HOSTS) : REQUESTER_ID_W'(want_host_q);

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_q <= '0;
      want_alloc_q <= 1'b0;
      want_log_q <= 1'b0;
      want_host_q <= 0;
      want_opcode_q <= OP_RD;
    end else begin
      take_response();

      // Host entries are released one cycle before their response is seen, so the use
      // counts here stand for the cycle before, when no allocation of this cycle counts.
      if (shared_watch) begin
        int unsigned borrowed;
        borrowed = borrowed_now();
        check(borrowed <= shared_size(), $sformatf(
              "%0d entries borrowed from a shared pool of %0d", borrowed, shared_size()));
        if (borrowed > max_borrowed) max_borrowed = borrowed;
      end

      grant_q.valid <= 1'b0;
      if (alloc) begin
        int unsigned entry;
        logic [TAG_W-1:0] tag;
        logic [POOL_LINE_W-1:0] line;
        logic [LOG_INDEX_W-1:0] index;
        int unsigned slot;
        wdata_t sent;
        entry = int'(free_entry);
        check(free_entry < TRACKER_ID_W'(TRACKERS), "free entry out of range");
        check(!expected[entry].busy, $sformatf("entry %0d offered while allocated", entry));
        do line = POOL_LINE_W'($urandom_range(LINE_SPACE - 1)); while (line_in_use(line));
        line_busy.push_back(line);
        slot  = 0;
        index = '0;
        if (want_log_q) begin
          do index = LOG_INDEX_W'($urandom); while (log_index_entry.exists(index));
          log_index_entry[index] = entry;
          tag = index[TAG_W-1:0];
          slot = int'(index[LOG_INDEX_W-1:TAG_W]);
          sent = '{poison: 1'b0, mask: '1, data: random_line_data()};
        end else begin
          do tag = TAG_W'($urandom); while (tag_in_use(want_host_q, tag));
          tag_busy[want_host_q].push_back(tag);
          if (want_opcode_q != OP_RD) begin
            while (slot_busy[want_host_q][slot]) slot++;
            slot_busy[want_host_q][slot]   = 1'b1;
            bank[want_host_q][slot].data   = random_line_data();
            bank[want_host_q][slot].mask   = {$urandom, $urandom};
            bank[want_host_q][slot].poison = 1'($urandom);
          end
          sent = bank[want_host_q][slot];
        end
        expected[entry] = '{
            busy: 1'b1,
            is_log: want_log_q,
            index: index,
            host: want_log_q ? NUM_HOSTS : want_host_q,
            tag: tag,
            opcode: want_opcode_q,
            line: line,
            slot: slot,
            epoch: 1'($urandom),
            first_class: first_class_mix ? 1'($urandom) : 1'b0,
            done: 1'b0,
            data: '0,
            poison: 1'b0,
            sent: sent,
            error: ERR_NONE,
            completed: 1'b0,
            issue_cycle: 0,
            r_cycle: 0
        };
        grant_q.valid <= 1'b1;
        grant_q.requester <= alloc_requester;
        grant_q.header.opcode <= want_opcode_q;
        grant_q.header.tag <= tag;
        grant_q.header.line <= line;
        grant_q.header.slot <= DATA_SLOT_W'(slot);
        grant_q.header.epoch <= expected[entry].epoch;
        grant_q.first_class <= expected[entry].first_class;
        grant_q.entry <= free_entry;
        if (want_log_q) begin
          log_grants++;
          model_log_used++;
          if (model_log_used > max_log_used) max_log_used = model_log_used;
        end else begin
          grants++;
          model_used[want_host_q]++;
        end
        requests_left--;
      end

      // next wish, only where a slot and a line are free
      want_alloc_q <= 1'b0;
      if (requests_left > 1 && $urandom_range(
              99
          ) < grant_percent && line_busy.size() < LINE_SPACE / 2) begin
        int unsigned host;
        int unsigned choice;
        opcode_e opcode;
        // A faulty design that reuses entries leaks tags and ring indices here, so the
        // draws below stop short of exhausting them rather than searching for ever.
        if ($urandom_range(99) < log_percent) begin
          want_alloc_q  <= (log_index_entry.size() < LOG_INDEXES - 2);
          want_log_q    <= 1'b1;
          want_host_q   <= NUM_HOSTS;
          want_opcode_q <= ($urandom_range(99) < log_read_percent) ? OP_RD : OP_WR;
        end else begin
          host   = single_host ? 0 : $urandom_range(NUM_HOSTS - 1);
          choice = reads_only ? 0 : $urandom_range(2);
          if (choice == 0) opcode = OP_RD;
          else if (choice == 1) opcode = OP_WR;
          else opcode = OP_WRM;
          if ((opcode == OP_RD || !(&slot_busy[host])) && tag_busy[host].size() < TAGS - 2) begin
            want_alloc_q  <= 1'b1;
            want_log_q    <= 1'b0;
            want_host_q   <= host;
            want_opcode_q <= opcode;
          end
        end
      end
    end
  end

  // Log reserve: the offer is exact whenever free entries are plenty, and never above it.
  // Checked between edges, where the offer and the model both stand after the last edge,
  // from the third cycle after a reset or a change of the reserve.
  int unsigned model_free;
  int unsigned settled = 0;
  logic [TRACKER_COUNT_W-1:0] log_reserve_seen;

  always @(negedge clk) begin
    if (!rst_n || log_reserve != log_reserve_seen) settled = 0;
    else if (settled < 3) settled++;
    log_reserve_seen = log_reserve;
    if (settled == 3) begin
      model_free = 0;
      for (int e = 0; e < TRACKERS; e++) model_free += int'(!expected[e].busy);
      check(model_log_used <= int'(log_reserve), $sformatf(
            "log requester holds %0d entries over a reserve of %0d", model_log_used, log_reserve));
      if (log_entry_ok)
        check(model_log_used < int'(log_reserve), "log entry offered at the reserve");
      if (model_free >= 4) begin
        check(log_entry_ok == (model_log_used < int'(log_reserve)), $sformatf(
              "log entry_ok %0b with %0d of %0d in use", log_entry_ok, model_log_used, log_reserve
              ));
      end
    end
  end

  // hazard model: an entry can issue from the cycle after its registered
  // grant, in a shuffled order, valid held until ready, released in the cycle
  // the issue register takes it
  issue_t release_q;

  assign release_entry.valid = release_q.valid && (!issue_q.valid || issue_ready);
  assign release_entry.entry = release_q.entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= '0;
      release_q <= '0;
    end else begin
      if (grant_q.valid) granted_waiting.push_back(int'(grant_q.entry));
      if (issue_q.valid && issue_ready) begin
        issue_order.push_back(int'(issue_q.entry));
        expected[issue_q.entry].issue_cycle = cycle;
        if (expected[issue_q.entry].is_log && expected[issue_q.entry].opcode == OP_WR) begin
          log_write_issued.push_back(int'(issue_q.entry));
          model_log_writes++;
        end
        if (!expected[issue_q.entry].is_log && expected[issue_q.entry].opcode != OP_RD) begin
          model_bank_reads++;
        end
        issue_q.valid <= 1'b0;
      end
      if (release_entry.valid) begin
        issue_q <= release_q;
        release_q.valid <= 1'b0;
      end
      if ((!release_q.valid || release_entry.valid) && granted_waiting.size() > 0 && $urandom_range(
              99
          ) < issue_percent) begin
        int unsigned pick;
        int unsigned entry;
        pick  = $urandom_range(granted_waiting.size() - 1);
        entry = granted_waiting[pick];
        granted_waiting.delete(pick);
        release_q.valid <= 1'b1;
        release_q.entry <= TRACKER_ID_W'(entry);
        release_q.line  <= expected[entry].line;
      end
    end
  end

  // write-data banks, read data two cycles after the request
  wdata_read_t wdata_read_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      wdata_read_q <= '0;
    end else begin
      wdata_read_q <= wdata_read;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        wdata_q[h].data   <= random_line_data();
        wdata_q[h].mask   <= {$urandom, $urandom};
        wdata_q[h].poison <= 1'($urandom);
      end
      if (wdata_read_q.valid) begin
        bank_reads++;
        check(slot_busy[wdata_read_q.host][wdata_read_q.slot], "bank read of a free slot");
        wdata_q[wdata_read_q.host] <= bank[wdata_read_q.host][wdata_read_q.slot];
        slot_busy[wdata_read_q.host][wdata_read_q.slot] = 1'b0;
      end
    end
  end

  // Trace ring: a spill line is asked for in issue order and held one cycle after the
  // read pulse. Every other cycle shows another line, so data taken a cycle early or late
  // fails the beat check.
  int unsigned log_reads = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      log_wdata_q <= '0;
    end else begin
      log_wdata_q.data   <= random_line_data();
      log_wdata_q.mask   <= {$urandom, $urandom};
      log_wdata_q.poison <= 1'($urandom);
      if (log_wdata_read.valid) begin
        int unsigned entry;
        log_reads++;
        check(log_write_issued.size() > 0, "spill line asked for with no spill write issued");
        if (log_write_issued.size() > 0) begin
          entry = log_write_issued.pop_front();
          check(log_wdata_read.index == expected[entry].index, $sformatf(
                "spill line %0h asked for, %0h issued", log_wdata_read.index, expected[entry].index
                ));
          log_wdata_q <= expected[entry].sent;
        end
      end
    end
  end

  // memory model
  typedef struct {
    int unsigned id;
    logic        write;
    int unsigned due;
  } pending_t;

  pending_t pending[$];
  int unsigned aw_waiting[$];
  wdata_t w_beats[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      arready_q <= 1'b0;
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      rvalid_q  <= 1'b0;
      bvalid_q  <= 1'b0;
    end else begin
      arready_q <= ($urandom_range(99) < ready_percent);
      awready_q <= ($urandom_range(99) < ready_percent);
      wready_q  <= ($urandom_range(99) < ready_percent);

      if (arvalid && arready_q) begin
        int unsigned id;
        id = int'(arid);
        check(issue_order.size() > 0 && issue_order[0] == id, "ar out of issue order");
        if (issue_order.size() > 0) void'(issue_order.pop_front());
        check(expected[id].busy && expected[id].opcode == OP_RD, "ar for a non-read entry");
        check(araddr == {expected[id].line, 6'd0}, "araddr");
        check(arlen == 8'd0 && arsize == 3'd6 && arburst == 2'b01, "ar constants");
        if (first_issue_latency == 0) first_issue_latency = cycle - expected[id].issue_cycle;
        pending.push_back('{id: id, write: 1'b0, due: cycle + $urandom_range(latency_max)});
      end

      if (awvalid && awready_q) begin
        int unsigned id;
        id = int'(awid);
        check(issue_order.size() > 0 && issue_order[0] == id, "aw out of issue order");
        if (issue_order.size() > 0) void'(issue_order.pop_front());
        check(expected[id].busy && expected[id].opcode != OP_RD, "aw for a read entry");
        check(awaddr == {expected[id].line, 6'd0}, "awaddr");
        check(awlen == 8'd0 && awsize == 3'd6 && awburst == 2'b01, "aw constants");
        aw_waiting.push_back(id);
      end

      // memory may take a beat presented with its aw before the aw itself
      if (wvalid && wready_q) begin
        w_beats.push_back('{poison: wuser, mask: wstrb, data: wdata});
        check(wlast, "wlast");
        check(w_beats.size() <= aw_waiting.size() + int'(awvalid && !awready_q),
              "w beat presented ahead of its aw");
      end
      while (aw_waiting.size() > 0 && w_beats.size() > 0) begin
        int unsigned id;
        wdata_t sent;
        wdata_t beat;
        logic [MASK_W-1:0] strobe;
        logic [DATA_W-1:0] line_data;
        id = aw_waiting.pop_front();
        beat = w_beats.pop_front();
        sent = expected[id].sent;
        strobe = (expected[id].opcode == OP_WR) ? '1 : sent.mask;
        check(beat.data == sent.data, $sformatf("wdata of entry %0d", id));
        check(beat.mask == strobe, $sformatf("wstrb of entry %0d", id));
        check(beat.poison == sent.poison, "wuser");
        line_data = memory.exists(expected[id].line) ? memory[expected[id].line] : '0;
        for (int b = 0; b < MASK_W; b++) if (strobe[b]) line_data[8*b+:8] = sent.data[8*b+:8];
        memory[expected[id].line] = line_data;
        pending.push_back('{id: id, write: 1'b1, due: cycle + $urandom_range(latency_max)});
      end

      // one r and one b per cycle, any due one, out of order
      rvalid_q <= 1'b0;
      bvalid_q <= 1'b0;
      for (int kind = 0; kind < 2; kind++) begin
        int found;
        found = -1;
        foreach (pending[i]) begin
          if (pending[i].write == kind[0] && pending[i].due <= cycle &&
              (found < 0 || $urandom_range(
                  1
              ) == 0)) begin
            found = i;
          end
        end
        if (found >= 0) begin
          int unsigned id;
          logic [1:0] resp;
          id = pending[found].id;
          pending.delete(found);
          resp = ($urandom_range(99) < error_percent) ? ($urandom_range(1) ? 2'b10 : 2'b11) : 2'b00;
          expected[id].error = (resp == 2'b10) ? ERR_SLVERR : (resp == 2'b11) ? ERR_DECERR : ERR_NONE;
          expected[id].r_cycle = cycle + 1;
          if (kind == 0) begin
            rvalid_q <= 1'b1;
            rid_q <= TRACKER_ID_W'(id);
            rresp_q <= resp;
            expected[id].data   = memory.exists(expected[id].line) ? memory[expected[id].line] : '0;
            expected[id].poison = 1'($urandom);
            rdata_q <= expected[id].data;
            ruser_q <= expected[id].poison;
          end else begin
            bvalid_q <= 1'b1;
            bid_q <= TRACKER_ID_W'(id);
            bresp_q <= resp;
          end
        end
      end
    end
  end

  // completions toward the hazard unit, the extent table and the arbiter
  int unsigned completions = 0;
  int unsigned extent_dones = 0;
  int unsigned second_dones = 0;
  int unsigned expected_second = 0;
  int unsigned log_errors = 0;

  // A log command answers the trace ring in the cycle after its completion, and its
  // entry is free from then on.
  task automatic finish_log(input int unsigned id, input int side);
    if (side == 0) begin
      check(log_rdata.valid && log_rdata.index == expected[id].index, $sformatf(
            "log read of entry %0d not answered with its ring line", id));
      check(log_rdata.data == expected[id].data, "log read data");
    end else begin
      check(log_write_done, $sformatf("spill write of entry %0d not reported done", id));
    end
    check(cycle == expected[id].r_cycle + 2, "log command answered late");
    if (expected[id].error != ERR_NONE) log_errors++;
    expected[id].busy = 1'b0;
    log_index_entry.delete(expected[id].index);
    for (int i = 0; i < line_busy.size(); i++) begin
      if (line_busy[i] == expected[id].line) begin
        line_busy.delete(i);
        break;
      end
    end
    if (model_log_used > 0) model_log_used--;
    log_done++;
  endtask

  int log_answer_q[2] = '{-1, -1};

  always @(posedge clk) begin
    if (!rst_n) begin
      log_answer_q = '{-1, -1};
    end else begin
      int log_answer[2];
      log_answer = '{-1, -1};
      check(!complete[COMPLETE_QUIET].valid && !extent_done[COMPLETE_QUIET].valid &&
            !second_done[COMPLETE_QUIET], "completion without a command for a non-coherent entry");
      check(!evicted.valid, "eviction reported without an eviction");
      check(COHERENT || !evict_entry_ok, "eviction entry offered in a build without the filter");
      for (int side = 0; side < 2; side++) begin
        if (complete[side].valid) begin
          int unsigned id;
          id = int'(complete[side].entry);
          check(expected[id].busy && !expected[id].completed, "completion of an idle entry");
          check((expected[id].opcode == OP_RD) == (side == 0), "completion on the wrong side");
          expected[id].completed = 1'b1;
          if (!expected[id].first_class) expected_second++;
          completions++;
          if (expected[id].is_log) log_answer[side] = int'(id);
        end
        if (extent_done[side].valid) extent_dones++;
        if (second_done[side]) second_dones++;
      end
      check(log_rdata.valid == (log_answer_q[0] >= 0), "log read data without a log read");
      check(log_write_done == (log_answer_q[1] >= 0), "spill write done without a spill write");
      for (int side = 0; side < 2; side++) begin
        if (log_answer_q[side] >= 0) finish_log(log_answer_q[side], side);
      end
      log_answer_q = log_answer;
    end
  end

  // the response unit itself, or a model of its staging
  int unsigned port_responses = 0;

  if (WITH_RESPONSE) begin : g_response
    logic [NUM_HOSTS-1:0] rsp_credit_q;
    logic [NUM_HOSTS-1:0] rsp_valid;
    logic [NUM_HOSTS-1:0][RSP_OPCODE_W-1:0] rsp_opcode;
    logic [NUM_HOSTS-1:0][TAG_W-1:0] rsp_tag;
    logic [NUM_HOSTS-1:0][DATA_W-1:0] rsp_data;
    logic [NUM_HOSTS-1:0] rsp_poison;
    logic [NUM_HOSTS-1:0][ERROR_W-1:0] rsp_error;
    logic [NUM_HOSTS-1:0][LOAD_CLASS_W-1:0] rsp_load_class;
    logic [NUM_HOSTS-1:0] error_pop;
    tag_release_t [NUM_HOSTS-1:0] release_tag;
    logic [NUM_HOSTS-1:0] credit_overflow;
    logic [NUM_HOSTS-1:0] response_timeout;
    host_event_t [NUM_HOSTS-1:0] host_event;
    int unsigned held[NUM_HOSTS];

    edg_response #(
        .NUM_HOSTS   (NUM_HOSTS),
        .NUM_CHANNELS(1)
    ) u_response (
        .clk                               (clk),
        .rst_n                             (rst_n),
        .tracker_response_i                (response),
        .tracker_response_host_i           (response_host),
        .response_tracker_credit_o         (staging_credit),
        .ingress_response_error_i          ('0),
        .response_ingress_error_pop_o      (error_pop),
        .response_ingress_release_o        (release_tag),
        .ingress_fatal_i                   ('0),
        .ingress_active_i                  ('1),
        .response_ingress_credit_overflow_o(credit_overflow),
        .response_ingress_timeout_o        (response_timeout),
        .qos_response_load_class_i         ('0),
        .regs_response_timeout_i           ('0),
        .host_pool_rsp_credit_i            (rsp_credit_q),
        .pool_host_rsp_valid_o             (rsp_valid),
        .pool_host_rsp_opcode_o            (rsp_opcode),
        .pool_host_rsp_tag_o               (rsp_tag),
        .pool_host_rsp_data_o              (rsp_data),
        .pool_host_rsp_poison_o            (rsp_poison),
        .pool_host_rsp_error_o             (rsp_error),
        .pool_host_rsp_load_class_o        (rsp_load_class),
        .response_regs_event_o             (host_event)
    );

    // host ports: a response credit per cycle at the pop rate, at most 128 held
    always @(posedge clk) begin
      if (!rst_n) begin
        rsp_credit_q <= '0;
        for (int h = 0; h < NUM_HOSTS; h++) held[h] = 0;
      end else begin
        for (int h = 0; h < NUM_HOSTS; h++) begin
          if (rsp_valid[h]) begin
            expect_t want;
            check(held[h] > 0, "response without a credit");
            if (held[h] > 0) held[h]--;
            check(port_expect[h].exists(rsp_tag[h]), "port response for an idle tag");
            if (port_expect[h].exists(rsp_tag[h])) begin
              want = port_expect[h][rsp_tag[h]];
              port_expect[h].delete(rsp_tag[h]);
              if (want.error != ERR_NONE) begin
                check(rsp_opcode[h] == RSP_ERR && rsp_error[h] == want.error, "port error");
              end else if (want.opcode == OP_RD) begin
                check(rsp_opcode[h] == RSP_DATA, "port data opcode");
                check(rsp_data[h] == want.data, "port read data");
                check(rsp_poison[h] == want.poison, "port poison");
              end else begin
                check(rsp_opcode[h] == RSP_CMP, "port write completion");
              end
              if (first_response_latency == 0 && want.opcode == OP_RD)
                first_response_latency = cycle - want.r_cycle;
            end
            check(release_tag[h].valid && release_tag[h].tag == rsp_tag[h], "tag release");
            port_responses++;
          end
          check(!credit_overflow[h] && !response_timeout[h] && error_pop == '0, "port fault");
          rsp_credit_q[h] <= 1'b0;
          if (held[h] < RSP_CREDIT_MAX && $urandom_range(99) < pop_percent) begin
            rsp_credit_q[h] <= 1'b1;
            held[h]++;
          end
        end
      end
    end
  end else begin : g_staging
    assign staging_credit = credit_q;
  end

  // tags-short flags of the hosts, flipped at random
  always @(posedge clk) begin
    if (!rst_n) begin
      tags_short_q <= '0;
    end else begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if ($urandom_range(99) < 5) tags_short_q[h] <= !tags_short_q[h];
      end
    end
  end

  // staging model: two per host, popped at random, a credit pulse per pop
  always @(posedge clk) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        credit_q[h] <= 1'b0;
        if (staging[h].size() > 0 && $urandom_range(99) < pop_percent) begin
          void'(staging[h].pop_front());
          credit_q[h] <= 1'b1;
        end
      end
    end
  end

  // register events against the memory model's own counts
  int unsigned event_grants = 0;
  int unsigned event_reads = 0;
  int unsigned event_writes = 0;
  int unsigned event_errors = 0;
  int unsigned event_poison = 0;
  int unsigned model_reads = 0;
  int unsigned model_writes = 0;
  int unsigned model_errors = 0;
  int unsigned model_poison = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      event_grants += int'(regs_event.grant);
      event_reads += int'(regs_event.read_beat);
      event_writes += int'(regs_event.write_beat);
      event_errors += int'(regs_event.mem_error);
      event_poison += int'(regs_event.poison);
      model_reads += int'(rvalid_q && rready);
      model_writes += int'(wvalid && wready_q);
      model_errors += int'(rvalid_q && rready && rresp_q[1]) + int'(bvalid_q && bready && bresp_q[1]);
      model_poison += int'(rvalid_q && rready && ruser_q);
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // runs of moves from one host's list in consecutive cycles
  int unsigned moves = 0;
  int unsigned move_run = 0;
  int unsigned longest_run = 0;
  logic last_move_valid_q = 1'b0;
  logic [HOST_ID_W-1:0] last_move_host_q;

  always @(posedge clk) begin
    int unsigned run;
    run = 0;
    if (response.valid) begin
      run = (last_move_valid_q && response_host == last_move_host_q) ? move_run + 1 : 1;
    end
    moves += int'(response.valid);
    move_run <= run;
    if (run > longest_run) longest_run = run;
    last_move_valid_q <= response.valid;
    last_move_host_q  <= response_host;
  end

  int unsigned commands = 0;
  logic stall_watch = 1'b0;
  int unsigned issue_stalls = 0;

  always @(posedge clk) if (stall_watch) issue_stalls += int'(issue_q.valid && !issue_ready);

  always @(posedge clk) commands += int'(arvalid && arready_q) + int'(awvalid && awready_q);

  task automatic run_phase(input string name, input int unsigned count);
    int unsigned start;
    int unsigned last_command;
    int unsigned command_cycles;
    start = cycle;
    last_command = 0;
    requests_left = count + 1;
    while (requests_left > 1) begin
      @(posedge clk);
      if (cycle - start > CYCLE_LIMIT) begin
        $error("%s, %s: watchdog, %0d requests not granted", build_name, name, requests_left - 1);
        errors++;
        return;
      end
    end
    while (responses != grants || (WITH_RESPONSE && port_responses != grants) ||
           log_done != log_grants) begin
      @(posedge clk);
      if (cycle - start > CYCLE_LIMIT) begin
        $error("%s, %s: watchdog, %0d responses and %0d log completions missing", build_name, name,
               grants - responses, log_grants - log_done);
        errors++;
        return;
      end
    end
    last_command   = cycle;
    command_cycles = last_command - start;
    repeat (10) @(posedge clk);
    $display("%s, %s: %0d requests in %0d cycles, %0d commands", build_name, name, count,
             command_cycles, commands);
    check(log_write_issued.size() == 0, $sformatf(
          "%s: %0d spill lines never asked for", name, log_write_issued.size()));
    if (stall_watch) begin
      check(issue_stalls == 0, $sformatf(
            "%s: %0d issue stalls with memory ready", name, issue_stalls));
    end
    commands = 0;
  endtask

  task automatic final_checks();
    check(completions == grants + log_grants, "every grant completed at memory");
    check(log_done == log_grants, "every log command answered");
    check(extent_dones == grants, "every host entry reported to the extent table");
    check(second_dones == expected_second, "second-class completions");
    check($countones(dut.u_entries.pool_q) + int'(dut.u_entries.offer_valid_q) == TRACKERS,
          "free list refilled");
    check(entry_ok != '0, "entries available after drain");
    @(posedge clk);
    @(posedge clk);
    check(log_entry_ok == (log_reserve != '0), "log entry available after drain");
    check(model_log_used == 0, "log entries all released");
    check(event_grants == grants, "grant events count host grants only");
    check(bank_reads == model_bank_reads, "bank reads for host writes only");
    check(log_reads == model_log_writes, "one spill line read per spill write");
    check(event_reads == model_reads, "read beat events");
    check(event_writes == model_writes, "write beat events");
    check(event_errors == model_errors, "memory error events");
    check(event_poison == model_poison, "poison events");

  endtask

  // testbench state is dropped with the design's at a reset
  task automatic clear_models();
    for (int e = 0; e < TRACKERS; e++) expected[e].busy = 1'b0;
    line_busy.delete();
    log_index_entry.delete();
    log_write_issued.delete();
    model_log_used = 0;
    for (int h = 0; h < NUM_HOSTS; h++) model_used[h] = 0;
    total_log_grants += log_grants;
    log_grants = 0;
    log_done = 0;
    bank_reads = 0;
    model_bank_reads = 0;
    log_reads = 0;
    model_log_writes = 0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      tag_busy[h].delete();
      staging[h].delete();
      port_expect[h].delete();
    end
    slot_busy = '0;
    issue_order.delete();
    granted_waiting.delete();
    pending.delete();
    aw_waiting.delete();
    w_beats.delete();
    commands = 0;
    total_grants += grants;
    grants = 0;
    responses = 0;
    port_responses = 0;
    completions = 0;
    extent_dones = 0;
    second_dones = 0;
    expected_second = 0;
    event_grants = 0;
    event_reads = 0;
    event_writes = 0;
    event_errors = 0;
    event_poison = 0;
    model_reads = 0;
    model_writes = 0;
    model_errors = 0;
    model_poison = 0;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int h = 0; h < NUM_HOSTS; h++) begin
      reserve[h] = TRACKER_COUNT_W'(TRACKERS / (2 * NUM_HOSTS));
      cap[h] = TRACKER_COUNT_W'(TRACKERS);
    end
    // host traffic alone first, with every entry outside the host reserves shared
    log_reserve = '0;
    evict_reserve = '0;
    log_percent = 0;
    log_read_percent = 0;
    shared_watch = 1'b0;
    slot_busy = '0;
    grant_percent = 0;
    issue_percent = 100;
    ready_percent = 100;
    pop_percent = 100;
    error_percent = 0;
    latency_max = 0;
    first_class_mix = 1'b0;
    reads_only = 1'b1;
    single_host = 1'b0;
    requests_left = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // single requests on an idle tracker, for the latency figures
    grant_percent = 100;
    latency_max   = 0;
    run_phase("idle latency", 1);
    $display("%s, issue to ar: %0d cycles, r to %s: %0d cycles", build_name, first_issue_latency,
             WITH_RESPONSE ? "host port" : "staging", first_response_latency);

    // full rate, no back-pressure
    reads_only = 1'b0;
    grant_percent = 100;
    first_class_mix = 1'b1;
    latency_max = 20;

    // with memory always ready the issue path takes a command every cycle
    stall_watch = 1'b1;
    run_phase("full rate", 2000);
    stall_watch = 1'b0;

    // One host with slow memory builds long ready lists, which must drain
    // with a move in every cycle.
    single_host = 1'b1;
    reads_only = 1'b1;
    latency_max = 100;
    moves = 0;
    longest_run = 0;
    run_phase("one host", 1000);
    $display("%s, one host: %0d moves, longest run of moves in consecutive cycles %0d", build_name,
             moves, longest_run);
    check(moves == 1000, "one host: every response moved once");
    check(longest_run >= ONE_HOST_RUN, "one host: no long run of moves in consecutive cycles");
    single_host = 1'b0;
    reads_only = 1'b0;
    latency_max = 20;

    // issue stalls from the hazard unit
    issue_percent = 60;
    run_phase("issue gaps", 1000);
    issue_percent = 100;

    // back-pressure everywhere, memory errors
    ready_percent = 40;
    pop_percent   = 30;
    error_percent = 10;
    latency_max   = 60;
    run_phase("back-pressure", 2000);

    // every entry in use, slow memory
    ready_percent = 90;
    pop_percent   = 90;
    error_percent = 0;
    latency_max   = 300;
    run_phase("entries exhausted", 1000);

    // reserves and caps
    for (int h = 0; h < NUM_HOSTS; h++) begin
      reserve[h] = TRACKER_COUNT_W'(h == 0 ? TRACKERS / 2 : 1);
      cap[h] = TRACKER_COUNT_W'(h == 0 ? TRACKERS : TRACKERS / 4);
    end
    run_phase("reserve and cap", 1000);
    final_checks();

    // spill writes alone, then log reads of what they wrote
    log_reserve = TRACKER_COUNT_W'(LOG_RESERVE_RESET);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      reserve[h] = TRACKER_COUNT_W'(TRACKERS / (2 * NUM_HOSTS));
      cap[h] = TRACKER_COUNT_W'(TRACKERS);
    end
    ready_percent = 100;
    pop_percent = 100;
    latency_max = 20;
    log_percent = 100;
    log_read_percent = 0;
    run_phase("spill writes", 500);
    log_read_percent = 100;
    run_phase("log reads", 500);

    // log commands among host traffic, with back-pressure and memory errors
    log_percent = 30;
    log_read_percent = 50;
    ready_percent = 40;
    pop_percent = 30;
    error_percent = 10;
    latency_max = 60;
    run_phase("log mixed", 2000);
    check(log_errors > 0, "no log command met a memory error");

    // the log requester against a small reserve, with slow memory
    log_reserve   = TRACKER_COUNT_W'(5);
    log_percent   = 100;
    ready_percent = 90;
    pop_percent   = 90;
    error_percent = 0;
    latency_max   = 300;
    max_log_used  = 0;
    run_phase("log reserve limit", 600);
    check(max_log_used == 5, $sformatf("log requester reached %0d of a reserve of 5", max_log_used
          ));

    // every entry reserved for the log requester
    for (int h = 0; h < NUM_HOSTS; h++) reserve[h] = '0;
    log_reserve  = TRACKER_COUNT_W'(TRACKERS);
    latency_max  = 1000;
    max_log_used = 0;
    run_phase("log every entry", 3 * TRACKERS);
    check(max_log_used == TRACKERS, $sformatf(
          "log requester reached %0d of %0d entries", max_log_used, TRACKERS));

    // Hosts borrow the whole shared pool while the log requester keeps its reserve,
    // which the pool leaves out.
    for (int h = 0; h < NUM_HOSTS; h++) reserve[h] = TRACKER_COUNT_W'(SHARED_TEST_RESERVE);
    log_reserve = TRACKER_COUNT_W'(TRACKERS / 4);
    log_percent = 20;
    log_read_percent = 50;
    max_log_used = 0;
    max_borrowed = 0;
    repeat (8) @(posedge clk);
    shared_watch = 1'b1;
    run_phase("shared pool", 3 * TRACKERS);
    shared_watch = 1'b0;
    check(max_borrowed == shared_size(), $sformatf(
          "hosts borrowed at most %0d of a shared pool of %0d", max_borrowed, shared_size()));
    check(max_log_used == TRACKERS / 4, $sformatf(
          "log requester reached %0d of a reserve of %0d", max_log_used, TRACKERS / 4));

    // without a reserve the log requester never takes an entry
    for (int h = 0; h < NUM_HOSTS; h++) reserve[h] = TRACKER_COUNT_W'(TRACKERS / (2 * NUM_HOSTS));
    log_reserve = '0;
    latency_max = 40;
    begin
      int unsigned log_before;
      log_before = log_grants;
      run_phase("no log reserve", 500);
      check(log_grants == log_before, "log command granted without a reserve");
    end
    log_reserve = TRACKER_COUNT_W'(LOG_RESERVE_RESET);
    final_checks();

    // reset in mid-traffic, then a full run from the cleared state
    for (int h = 0; h < NUM_HOSTS; h++) begin
      reserve[h] = TRACKER_COUNT_W'(TRACKERS / (2 * NUM_HOSTS));
      cap[h] = TRACKER_COUNT_W'(TRACKERS);
    end
    ready_percent = 70;
    latency_max   = 40;
    error_percent = 5;
    log_percent   = 20;
    requests_left = 1000000;
    repeat (300) @(posedge clk);
    requests_left = 0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    clear_models();
    rst_n <= 1'b1;
    @(posedge clk);
    run_phase("after reset", 2000);

    final_checks();

    $display("%s: %0d host grants, %0d log grants, %0d checks, %0d errors", build_name,
             total_grants + grants, total_log_grants + log_grants, checks, errors);
    finished = 1'b1;
  end

endmodule
