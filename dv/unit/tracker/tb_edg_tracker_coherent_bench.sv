module tb_edg_tracker_coherent_bench
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS    = 2,
    parameter int unsigned TRACKERS     = 64,
    parameter int unsigned NUM_CHANNELS = 1,
    parameter int unsigned CHANNEL      = 0
);

  localparam int unsigned ENTRY_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam int CHANNEL_BITS = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 0;
  localparam int unsigned WATCHDOG = 4000;
  localparam int unsigned EVICTOR = NUM_HOSTS + 1;
  localparam int unsigned ERROR_LIMIT = 50;
  localparam logic [EXTENT_INDEX_W-1:0] HOST_INDEX = 12'h5a3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  string build_name = $sformatf(
      "coherent, %0d hosts, %0d entries, channel %0d of %0d",
      NUM_HOSTS,
      TRACKERS,
      CHANNEL,
      NUM_CHANNELS
  );
  logic finished = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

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

  // dut ports
  logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] reserve;
  logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] cap;
  logic [TRACKER_COUNT_W-1:0] evict_reserve;
  logic [NUM_HOSTS-1:0] entry_ok;
  logic log_entry_ok;
  logic evict_entry_ok;
  logic [TRACKER_ID_W-1:0] free_entry;
  logic alloc = 1'b0;
  logic [REQUESTER_ID_W-1:0] alloc_requester = '0;
  grant_t grant = '0;
  logic [COMPLETE_PORTS-1:0] second_done;
  issue_t issue_q;
  logic issue_ready;
  complete_t release_entry;
  complete_t [COMPLETE_PORTS-1:0] complete;
  epoch_done_t [COMPLETE_PORTS-1:0] extent_done;
  filter_plan_t plan = '0;
  answer_t [NUM_HOSTS-1:0] answer_q;
  logic [NUM_HOSTS-1:0] fatal = '0;
  complete_t evicted;
  coherent_event_t coherent_event;
  wdata_read_t wdata_read;
  wdata_t [NUM_HOSTS-1:0] wdata_q;
  log_wdata_read_t log_wdata_read;
  log_rdata_t log_rdata;
  logic log_write_done;
  logic awvalid;
  logic [TRACKER_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic wvalid;
  logic [DATA_W-1:0] wdata;
  logic [MASK_W-1:0] wstrb;
  logic wuser;
  logic bvalid_q;
  logic bready;
  logic [TRACKER_ID_W-1:0] bid_q;
  logic [1:0] bresp_q;
  logic arvalid;
  logic [TRACKER_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic rvalid_q;
  logic rready;
  logic [TRACKER_ID_W-1:0] rid_q;
  logic [DATA_W-1:0] rdata_q;
  logic [1:0] rresp_q;
  logic ruser_q;
  response_t response;
  logic [HOST_ID_W-1:0] response_host;
  logic [NUM_HOSTS-1:0] credit_q;
  channel_event_t regs_event;
  logic [NUM_HOSTS-1:0] snoop_held;
  logic [NUM_HOSTS-1:0] tags_short_q;

  // verilator lint_off PINCONNECTEMPTY
  edg_tracker #(
      .NUM_HOSTS(NUM_HOSTS),
      .TRACKERS(TRACKERS),
      .COHERENT(1'b1),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CHANNEL(CHANNEL)
  ) dut (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .regs_tracker_reserve_i           (reserve),
      .regs_tracker_cap_i               (cap),
      .regs_tracker_log_reserve_i       ('0),
      .regs_tracker_evict_reserve_i     (evict_reserve),
      .tracker_arbiter_entry_ok_o       (entry_ok),
      .tracker_arbiter_log_entry_ok_o   (log_entry_ok),
      .tracker_arbiter_evict_entry_ok_o (evict_entry_ok),
      .tracker_arbiter_free_entry_o     (free_entry),
      .arbiter_tracker_alloc_i          (alloc),
      .arbiter_tracker_alloc_requester_i(alloc_requester),
      .arbiter_tracker_grant_i          (grant),
      .tracker_arbiter_second_done_o    (second_done),
      .hazard_tracker_issue_i           (issue_q),
      .tracker_hazard_issue_ready_o     (issue_ready),
      .hazard_tracker_release_i         (release_entry),
      .tracker_hazard_complete_o        (complete),
      .tracker_extent_done_o            (extent_done),
      .filter_tracker_plan_i            (plan),
      .ingress_tracker_answer_i         (answer_q),
      .ingress_tracker_fatal_i          (fatal),
      .ingress_tracker_tags_short_i     (tags_short_q),
      .tracker_filter_evicted_o         (evicted),
      .tracker_regs_coherent_o          (coherent_event),
      .tracker_ingress_wdata_read_o     (wdata_read),
      .ingress_tracker_wdata_i          (wdata_q),
      .tracker_log_wdata_read_o         (log_wdata_read),
      .log_tracker_wdata_i              ('0),
      .tracker_log_rdata_o              (log_rdata),
      .tracker_log_write_done_o         (log_write_done),
      .tracker_log_write_index_o        (),
      .tracker_log_write_resp_o         (),
      .pool_mem_awvalid_o               (awvalid),
      .mem_pool_awready_i               (1'b1),
      .pool_mem_awid_o                  (awid),
      .pool_mem_awaddr_o                (awaddr),
      .pool_mem_awlen_o                 (),
      .pool_mem_awsize_o                (),
      .pool_mem_awburst_o               (),
      .pool_mem_wvalid_o                (wvalid),
      .mem_pool_wready_i                (1'b1),
      .pool_mem_wdata_o                 (wdata),
      .pool_mem_wstrb_o                 (wstrb),
      .pool_mem_wlast_o                 (),
      .pool_mem_wuser_o                 (wuser),
      .mem_pool_bvalid_i                (bvalid_q),
      .pool_mem_bready_o                (bready),
      .mem_pool_bid_i                   (bid_q),
      .mem_pool_bresp_i                 (bresp_q),
      .pool_mem_arvalid_o               (arvalid),
      .mem_pool_arready_i               (1'b1),
      .pool_mem_arid_o                  (arid),
      .pool_mem_araddr_o                (araddr),
      .pool_mem_arlen_o                 (),
      .pool_mem_arsize_o                (),
      .pool_mem_arburst_o               (),
      .mem_pool_rvalid_i                (rvalid_q),
      .pool_mem_rready_o                (rready),
      .mem_pool_rid_i                   (rid_q),
      .mem_pool_rdata_i                 (rdata_q),
      .mem_pool_rresp_i                 (rresp_q),
      .mem_pool_rlast_i                 (1'b1),
      .mem_pool_ruser_i                 (ruser_q),
      .tracker_response_o               (response),
      .tracker_response_host_o          (response_host),
      .response_tracker_credit_i        (credit_q),
      .tracker_ingress_snoop_held_o     (snoop_held),
      .tracker_regs_event_o             (regs_event)
  );
  // verilator lint_on PINCONNECTEMPTY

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

  // reference model of the outcome table

  typedef enum int {
    LINE_ABSENT,
    LINE_SHARED,
    LINE_OWNED
  } line_state_e;

  typedef struct {
    line_state_e          state;
    logic [MAX_HOSTS-1:0] holders;
    int                   owner;
    logic                 lost;
  } line_view_t;

  typedef struct {
    logic              write;
    logic [DATA_W-1:0] data;
    logic [MASK_W-1:0] strobe;
    logic              wuser;
  } command_t;

  // the snoops and the plan a filter that keeps the table gives a commit by host a
  function automatic filter_plan_t table_plan(input opcode_e opcode, input int a,
                                              input line_view_t view, input int entry);
    filter_plan_t result;
    logic [MAX_HOSTS-1:0] others;
    result = '0;
    result.valid = 1'b1;
    result.entry = TRACKER_ID_W'(entry);
    result.eviction = (opcode == OP_EVICT);
    result.host_index = HOST_INDEX;
    others = view.holders;
    if (a >= 0 && a < MAX_HOSTS) others[a] = 1'b0;
    case (opcode)
      OP_RD, OP_RDS: begin
        if (view.state == LINE_OWNED && view.owner != a) begin
          result.snoop[view.owner] = SNOOP_DATA;
          result.owner_valid = 1'b1;
          result.owner = HOST_ID_W'(view.owner);
        end
      end
      OP_WR, OP_WRM, OP_RDO, OP_EVICT: begin
        if (view.state == LINE_SHARED) begin
          for (int h = 0; h < MAX_HOSTS; h++) if (others[h]) result.snoop[h] = SNOOP_INV;
        end else if (view.state == LINE_OWNED && view.owner != a) begin
          result.snoop[view.owner] = SNOOP_INV;
          result.owner_valid = 1'b1;
          result.owner = HOST_ID_W'(view.owner);
        end
      end
      OP_WB:   result.lands = (view.state == LINE_OWNED && view.owner == a);
      default: ;
    endcase
    result.poison = view.lost && (opcode != OP_WB) && (opcode != OP_EVC);
    return result;
  endfunction

  // memory commands of a commit: the owner's write-back, a poison write for a lost line or
  // after a failed write-back, then the commit's own access
  function automatic void table_commands(
      input opcode_e opcode, input filter_plan_t planned, input logic owner_answered,
      input logic [DATA_W-1:0] owner_data, input logic owner_poison, input logic writeback_fails,
      input wdata_t bank_line, output command_t commands[$]);
    command_t command;
    logic owner_line;
    commands.delete();
    owner_line = planned.owner_valid && opcode != OP_WR;
    if (owner_line && owner_answered) begin
      command = '{write: 1'b1, data: owner_data, strobe: '1, wuser: owner_poison};
      commands.push_back(command);
      if (writeback_fails) begin
        command = '{write: 1'b1, data: '0, strobe: '1, wuser: 1'b1};
        commands.push_back(command);
      end
    end else if ((owner_line || planned.poison) && opcode != OP_WR) begin
      command = '{write: 1'b1, data: '0, strobe: '1, wuser: 1'b1};
      commands.push_back(command);
    end
    case (opcode)
      OP_RD, OP_RDS, OP_RDO: begin
        command = '{write: 1'b0, data: '0, strobe: '0, wuser: 1'b0};
        commands.push_back(command);
      end
      OP_WR, OP_WRM: begin
        command = '{
            write: 1'b1,
            data: bank_line.data,
            strobe: (opcode == OP_WRM) ? bank_line.mask : '1,
            wuser: bank_line.poison
        };
        commands.push_back(command);
      end
      OP_WB: begin
        if (planned.lands) begin
          command = '{write: 1'b1, data: bank_line.data, strobe: '1, wuser: bank_line.poison};
          commands.push_back(command);
        end
      end
      default: ;
    endcase
  endfunction

  // memory after a write beat, poison as the testbench memory keeps it
  logic [DATA_W-1:0] memory[logic [POOL_LINE_W-1:0]];
  logic memory_poison[logic [POOL_LINE_W-1:0]];

  task automatic memory_write(input logic [POOL_LINE_W-1:0] line, input command_t command);
    logic [DATA_W-1:0] value;
    logic poisoned;
    value = memory.exists(line) ? memory[line] : '0;
    poisoned = memory_poison.exists(line) ? memory_poison[line] : 1'b0;
    for (int b = 0; b < MASK_W; b++) if (command.strobe[b]) value[8*b+:8] = command.data[8*b+:8];
    if (&command.strobe) poisoned = command.wuser;
    else if (command.wuser) poisoned = 1'b1;
    memory[line] = value;
    memory_poison[line] = poisoned;
  endtask

  // arbiter and hazard models

  typedef struct {
    logic                   busy;
    int                     host;
    opcode_e                opcode;
    logic [TAG_W-1:0]       tag;
    logic [POOL_LINE_W-1:0] line;
    int                     slot;
    int                     grant_cycle;
    logic                   released;
    logic                   issued;
    logic                   completed;
    int                     complete_port;
    int                     complete_cycle;
    int                     evicted_cycle;
    logic                   responded;
    response_t              rsp;
    int                     rsp_cycle;
  } entry_t;

  entry_t entries[TRACKERS];
  int commit_order[$];
  filter_plan_t plan_at[int];
  grant_t grant_at[int];
  logic [TAG_W-1:0] next_tag[NUM_HOSTS];
  semaphore commit_lock = new(1);

  // drives of the current cycle, applied just after the edge
  always @(posedge clk) begin
    #1;
    grant = grant_at.exists(cycle) ? grant_at[cycle] : '0;
    plan  = plan_at.exists(cycle) ? plan_at[cycle] : '0;
  end

  task automatic commit(input int requester, input opcode_e opcode,
                        input logic [POOL_LINE_W-1:0] line, input line_view_t view,
                        input logic strict, input int slot, output int entry,
                        output filter_plan_t planned);
    grant_t g;
    int start;
    commit_lock.get();
    start = cycle;
    forever begin
      @(negedge clk);
      if (requester == EVICTOR ? evict_entry_ok : entry_ok[requester]) break;
      // every later case waits on the same free entry, so stop here
      if (cycle - start > WATCHDOG)
        $fatal(1, "%s, cycle %0d: watchdog, no entry for requester %0d", build_name, cycle,
               requester);
    end
    entry = int'(free_entry);
    alloc = 1'b1;
    alloc_requester = REQUESTER_ID_W'(requester);
    planned = table_plan(opcode, (requester < NUM_HOSTS) ? requester : -1, view, entry);
    g = '0;
    g.valid = 1'b1;
    g.requester = REQUESTER_ID_W'(requester);
    g.header.opcode = opcode;
    g.header.line = line;
    g.header.slot = DATA_SLOT_W'(slot);
    g.header.coherent = 1'b1;
    g.header.lost = view.lost;
    g.first_class = 1'b1;
    g.strict = strict;
    g.entry = TRACKER_ID_W'(entry);
    if (requester < NUM_HOSTS) begin
      g.header.tag = next_tag[requester];
      next_tag[requester]++;
    end
    check(!entries[entry].busy, $sformatf("entry %0d offered while busy", entry));
    entries[entry] = '{
        busy: 1'b1,
        host: requester,
        opcode: opcode,
        tag: g.header.tag,
        line: line,
        slot: slot,
        grant_cycle: cycle + 1,
        released: 1'b0,
        issued: 1'b0,
        completed: 1'b0,
        complete_port: -1,
        complete_cycle: -1,
        evicted_cycle: -1,
        responded: 1'b0,
        rsp: '0,
        rsp_cycle: -1
    };
    grant_at[cycle+1] = g;
    plan_at[cycle+3] = planned;
    commit_order.push_back(entry);
    @(posedge clk);
    #1;
    alloc = 1'b0;
    commit_lock.put();
  endtask

  // the hazard model lists a commit two cycles after its plan, behind every uncompleted earlier
  // commit of its line
  issue_t candidate_q = '0;
  int issue_log[$];

  assign release_entry.valid = candidate_q.valid && (!issue_q.valid || issue_ready);
  assign release_entry.entry = candidate_q.entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= '0;
      candidate_q <= '0;
    end else begin
      issue_t next;
      if (issue_q.valid && issue_ready) entries[issue_q.entry].issued = 1'b1;
      for (int k = 0; k < COMPLETE_PORTS; k++) begin
        if (complete[k].valid) begin
          int e;
          e = int'(complete[k].entry);
          check(entries[e].busy && entries[e].issued && !entries[e].completed, $sformatf(
                "completion of entry %0d out of place", e));
          check(k != COMPLETE_QUIET || entries[e].opcode inside {OP_WB, OP_EVC, OP_EVICT},
                $sformatf("entry %0d completes without a command", e));
          entries[e].completed = 1'b1;
          entries[e].complete_port = k;
          entries[e].complete_cycle = cycle;
        end
      end
      if (issue_q.valid && issue_ready) begin
        entries[issue_q.entry].issued = 1'b1;
        issue_log.push_back(int'(issue_q.entry));
        issue_q.valid <= 1'b0;
      end
      if (release_entry.valid) begin
        issue_q <= candidate_q;
        entries[candidate_q.entry].released = 1'b1;
        for (int i = 0; i < commit_order.size(); i++) begin
          if (commit_order[i] == int'(candidate_q.entry)) begin
            commit_order.delete(i);
            break;
          end
        end
      end
      next = '0;
      foreach (commit_order[i]) begin
        int   e;
        logic blocked;
        e = commit_order[i];
        blocked = (cycle + 1 < entries[e].grant_cycle + 3);
        for (int f = 0; f < TRACKERS; f++) begin
          if (f != e && entries[f].busy && !entries[f].completed &&
              entries[f].line == entries[e].line &&
              entries[f].grant_cycle < entries[e].grant_cycle) begin
            blocked = 1'b1;
          end
        end
        if (!blocked) begin
          next.valid = 1'b1;
          next.entry = TRACKER_ID_W'(e);
          next.line  = entries[e].line;
          break;
        end
      end
      if (!candidate_q.valid || release_entry.valid) candidate_q <= next;
    end
  end

  // memory model, every channel ready, one r and one b per cycle after a latency

  typedef struct {
    int                     entry;
    logic                   write;
    logic [POOL_LINE_W-1:0] line;
    logic [DATA_W-1:0]      data;
    logic [MASK_W-1:0]      strobe;
    logic                   wuser;
    int                     command_cycle;
    int                     done_cycle;
    logic [1:0]             resp;
  } memory_command_t;

  typedef struct {
    int index;
    int due;
  } pending_t;

  memory_command_t commands[$];
  pending_t pending[$];
  int aw_order[$];
  logic [1:0] forced_resp[int][$];
  int memory_latency = 4;

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
      bvalid_q <= 1'b0;
    end else begin
      if (arvalid) begin
        memory_command_t command;
        command = '{
            entry: int'(arid),
            write: 1'b0,
            line: araddr[AXI_ADDR_W-1:LINE_OFFSET_W],
            data: '0,
            strobe: '0,
            wuser: 1'b0,
            command_cycle: cycle,
            done_cycle: -1,
            resp: 2'b00
        };
        commands.push_back(command);
        pending.push_back('{index: commands.size() - 1, due: cycle + memory_latency});
      end
      if (awvalid) begin
        memory_command_t command;
        command = '{
            entry: int'(awid),
            write: 1'b1,
            line: awaddr[AXI_ADDR_W-1:LINE_OFFSET_W],
            data: '0,
            strobe: '0,
            wuser: 1'b0,
            command_cycle: cycle,
            done_cycle: -1,
            resp: 2'b00
        };
        commands.push_back(command);
        aw_order.push_back(commands.size() - 1);
      end
      if (wvalid) begin
        int index;
        check(aw_order.size() > 0, "w beat without an aw");
        if (aw_order.size() > 0) begin
          command_t beat;
          index = aw_order.pop_front();
          commands[index].data = wdata;
          commands[index].strobe = wstrb;
          commands[index].wuser = wuser;
          beat = '{write: 1'b1, data: wdata, strobe: wstrb, wuser: wuser};
          memory_write(commands[index].line, beat);
          pending.push_back('{index: index, due: cycle + memory_latency});
        end
      end
      rvalid_q <= 1'b0;
      bvalid_q <= 1'b0;
      for (int kind = 0; kind < 2; kind++) begin
        for (int i = 0; i < pending.size(); i++) begin
          int index;
          index = pending[i].index;
          if (commands[index].write == kind[0] && pending[i].due <= cycle) begin
            logic [1:0] resp;
            int e;
            e = commands[index].entry;
            resp = 2'b00;
            if (forced_resp.exists(e) && forced_resp[e].size() > 0)
              resp = forced_resp[e].pop_front();
            commands[index].resp = resp;
            commands[index].done_cycle = cycle + 1;
            if (kind == 0) begin
              rvalid_q <= 1'b1;
              rid_q <= TRACKER_ID_W'(e);
              rresp_q <= resp;
              rdata_q <= memory.exists(commands[index].line) ? memory[commands[index].line] : '0;
              ruser_q <= memory_poison.exists(
                  commands[index].line
              ) ? memory_poison[commands[index].line] : 1'b0;
            end else begin
              bvalid_q <= 1'b1;
              bid_q <= TRACKER_ID_W'(e);
              bresp_q <= resp;
            end
            pending.delete(i);
            break;
          end
        end
      end
    end
  end

  // host banks: data slots and the owner slots that answers fill

  wdata_t bank[NUM_HOSTS][DATA_SLOTS];
  wdata_t owner_bank[NUM_HOSTS][OWNER_SLOTS];
  logic owner_filled[NUM_HOSTS][OWNER_SLOTS];
  wdata_read_t wdata_read_q;

  typedef struct {
    wdata_read_t read;
    int          cycle;
  } bank_read_t;

  bank_read_t bank_reads[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      wdata_read_q <= '0;
      wdata_q <= '0;
    end else begin
      wdata_read_q <= wdata_read;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        wdata_q[h] <= '{poison: 1'b0, mask: '0, data: random_line_data()};
      end
      if (wdata_read.valid) bank_reads.push_back('{read: wdata_read, cycle: cycle});
      if (wdata_read_q.valid) begin
        if (wdata_read_q.owner) begin
          check(owner_filled[wdata_read_q.host][wdata_read_q.slot[0]],
                "owner slot read before its answer filled it");
          wdata_q[wdata_read_q.host] <= owner_bank[wdata_read_q.host][wdata_read_q.slot[0]];
          owner_filled[wdata_read_q.host][wdata_read_q.slot[0]] = 1'b0;
        end else begin
          wdata_q[wdata_read_q.host] <= bank[wdata_read_q.host][wdata_read_q.slot];
        end
      end
    end
  end

  // host ports: staging drained at once, snoops answered after a delay unless held

  typedef struct {
    int                     host;
    int                     entry;
    snoop_e                 kind;
    snoop_answer_t          answer;
    logic [HOST_LINE_W-1:0] line;
    int                     cycle;
    int                     answer_cycle;
  } snoop_seen_t;

  snoop_seen_t snoops[$];
  int answer_queue[NUM_HOSTS][$];
  logic [NUM_HOSTS-1:0] answer_hold = '0;
  logic [NUM_HOSTS-1:0] credit_hold = '0;
  int credit_owed[NUM_HOSTS];
  int answer_pass[NUM_HOSTS];
  int answer_delay = 3;
  logic [DATA_W-1:0] owner_data[int];
  logic owner_poison[int];
  int owner_transfers_model = 0;
  int owner_transfers_seen = 0;
  int poisoned_seen = 0;
  int evicted_seen[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_q <= '0;
      answer_q <= '0;
    end else begin
      credit_q <= '0;
      answer_q <= '0;
      // a held host keeps the staging credits of its messages and gets them back one a cycle
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (!credit_hold[h] && credit_owed[h] > 0 && !(response.valid && response_host == h)) begin
          credit_q[h] <= 1'b1;
          credit_owed[h]--;
        end
      end
      owner_transfers_seen += int'(coherent_event.owner_transfers);
      poisoned_seen += int'(coherent_event.poisoned_line);
      if (evicted.valid) begin
        int e;
        e = int'(evicted.entry);
        check(entries[e].busy && entries[e].opcode == OP_EVICT && entries[e].completed, $sformatf(
              "eviction report of entry %0d out of place", e));
        entries[e].evicted_cycle = cycle;
        evicted_seen.push_back(e);
      end
      if (response.valid) begin
        int h;
        h = int'(response_host);
        if (credit_hold[h]) credit_owed[h]++;
        else credit_q[h] <= 1'b1;
        if (response.opcode == RSP_SNP_INV || response.opcode == RSP_SNP_DATA) begin
          snoop_seen_t seen;
          seen = '{
              host: h,
              entry: int'(response.snoop_entry),
              kind: (response.opcode == RSP_SNP_DATA) ? SNOOP_DATA : SNOOP_INV,
              answer: response.answer,
              line: response.line,
              cycle: cycle,
              answer_cycle: cycle + answer_delay
          };
          snoops.push_back(seen);
          answer_queue[h].push_back(snoops.size() - 1);
        end else begin
          int found;
          found = -1;
          for (int e = 0; e < TRACKERS; e++) begin
            if (entries[e].busy && entries[e].host == h && entries[e].tag == response.tag &&
                entries[e].completed && !entries[e].responded)
              found = e;
          end
          check(found >= 0, $sformatf("response to host %0d tag %0d of no entry", h, response.tag));
          if (found >= 0) begin
            entries[found].responded = 1'b1;
            entries[found].rsp = response;
            entries[found].rsp_cycle = cycle;
          end
        end
      end
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (fatal[h]) answer_queue[h].delete();
        for (int q = 0; q < answer_queue[h].size(); q++) begin
          int index;
          int e;
          index = answer_queue[h][q];
          e = snoops[index].entry;
          if (snoops[index].answer_cycle > cycle || (answer_hold[h] && e != answer_pass[h]))
            continue;
          answer_queue[h].delete(q);
          answer_q[h].valid <= 1'b1;
          answer_q[h].entry <= TRACKER_ID_W'(e);
          answer_q[h].data  <= snoops[index].answer.expects_data;
          snoops[index].answer_cycle = cycle + 1;
          if (snoops[index].answer.owner_slot_valid) begin
            owner_bank[h][snoops[index].answer.owner_slot] = '{
                poison: owner_poison[e],
                mask: '1,
                data: owner_data[e]
            };
            owner_filled[h][snoops[index].answer.owner_slot] = 1'b1;
            owner_transfers_model++;
          end
          break;
        end
      end
    end
  end

  // directed cases

  function automatic line_view_t view_of(input line_state_e state,
                                         input logic [MAX_HOSTS-1:0] holders, input int owner,
                                         input logic lost);
    line_view_t view;
    view.state = state;
    view.holders = holders;
    view.owner = owner;
    view.lost = lost;
    return view;
  endfunction

  // A pool line of this channel, whose channel bits are the hash of the address interface
  // section, and the channel line that the grant carries. The snoop names the pool line's offset.
  logic [POOL_LINE_W-1:0] pool_of[logic [POOL_LINE_W-1:0]];

  function automatic logic [POOL_LINE_W-1:0] new_line();
    logic [POOL_LINE_W-1:0] pool_line;
    logic [POOL_LINE_W-1:0] channel_line;
    pool_line = POOL_LINE_W'({$urandom, $urandom});
    for (int b = 0; b < CHANNEL_BITS; b++) begin
      pool_line[b] = CHANNEL[b] ^ pool_line[12+b] ^ pool_line[24+b];
    end
    channel_line = pool_line >> CHANNEL_BITS;
    pool_of[channel_line] = pool_line;
    return channel_line;
  endfunction

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_finished(input int e, input string name);
    int start;
    start = cycle;
    while (!(entries[e].completed &&
             (entries[e].opcode == OP_EVICT ? entries[e].evicted_cycle >= 0 :
                                              entries[e].responded))) begin
      @(posedge clk);
      if (cycle - start > WATCHDOG) begin
        check(1'b0, $sformatf("%s: entry %0d never finished", name, e));
        return;
      end
    end
    @(posedge clk);
  endtask

  // the snoops of one entry against its plan
  task automatic check_snoops(input string name, input int e, input filter_plan_t planned,
                              input logic [NUM_HOSTS-1:0] skipped);
    logic [NUM_HOSTS-1:0] seen;
    seen = '0;
    foreach (snoops[i]) begin
      if (snoops[i].entry == e && snoops[i].cycle >= entries[e].grant_cycle) begin
        int   h;
        logic owner;
        h = snoops[i].host;
        owner = planned.owner_valid && planned.owner == HOST_ID_W'(h);
        check(!seen[h], $sformatf("%s: second snoop of entry %0d to host %0d", name, e, h));
        seen[h] = 1'b1;
        check(planned.snoop[h] != SNOOP_NONE, $sformatf(
              "%s: snoop to host %0d not in the table", name, h));
        check(snoops[i].kind == planned.snoop[h], $sformatf("%s: snoop kind to host %0d", name, h));
        check(snoops[i].answer.expects_data == owner, $sformatf("%s: expected answer kind", name));
        check(snoops[i].answer.owner_slot_valid == (owner && entries[e].opcode != OP_WR), $sformatf(
              "%s: owner slot of the snoop to host %0d", name, h));
        check(snoops[i].line == {HOST_INDEX, pool_of[entries[e].line][EXTENT_OFFSET_W-1:0]},
              $sformatf("%s: host line of the snoop", name));
        check(snoops[i].cycle > entries[e].grant_cycle + 2, $sformatf(
              "%s: snoop before its plan", name));
      end
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      check(seen[h] == (planned.snoop[h] != SNOOP_NONE && !skipped[h]), $sformatf(
            "%s: snoop to host %0d %s", name, h, seen[h] ? "not expected" : "missing"));
    end
  endtask

  // the memory commands of one entry, in order, against the table
  task automatic check_commands(input string name, input int e, input command_t want[$],
                                output int command_index[$]);
    command_index.delete();
    foreach (commands[i]) begin
      if (commands[i].entry == e && commands[i].command_cycle >= entries[e].grant_cycle) begin
        command_index.push_back(i);
      end
    end
    check(command_index.size() == want.size(), $sformatf(
          "%s: %0d memory commands, the table gives %0d", name, command_index.size(), want.size()));
    for (int k = 0; k < want.size() && k < command_index.size(); k++) begin
      memory_command_t got;
      got = commands[command_index[k]];
      check(got.write == want[k].write, $sformatf("%s: command %0d direction", name, k));
      check(got.line == entries[e].line, $sformatf("%s: command %0d line", name, k));
      if (want[k].write) begin
        check(got.data == want[k].data, $sformatf("%s: command %0d write data", name, k));
        check(got.strobe == want[k].strobe, $sformatf("%s: command %0d strobes", name, k));
        check(got.wuser == want[k].wuser, $sformatf("%s: command %0d wuser", name, k));
      end
      if (k > 0) begin
        check(got.command_cycle > commands[command_index[k-1]].done_cycle, $sformatf(
              "%s: command %0d before the b of the one ahead", name, k));
      end
    end
  endtask

  task automatic check_response(input string name, input int e, input opcode_e opcode,
                                input command_t want[$], input int command_index[$],
                                input logic [DATA_W-1:0] read_data, input logic read_poison);
    error_e error;
    error = ERR_NONE;
    foreach (command_index[k]) begin
      logic [1:0] resp;
      resp = commands[command_index[k]].resp;
      if (error == ERR_NONE && resp == AXI_RESP_SLVERR) error = ERR_SLVERR;
      if (error == ERR_NONE && resp == AXI_RESP_DECERR) error = ERR_DECERR;
    end
    check(entries[e].responded, $sformatf("%s: no response", name));
    if (error != ERR_NONE) begin
      check(entries[e].rsp.opcode == RSP_ERR && entries[e].rsp.error == error, $sformatf(
            "%s: response %0d, the first failed command gives ERR %0d",
            name,
            entries[e].rsp.opcode,
            error
            ));
    end else if (opcode inside {OP_RD, OP_RDS, OP_RDO}) begin
      check(entries[e].rsp.opcode == RSP_DATA, $sformatf("%s: DATA response", name));
      check(entries[e].rsp.data == read_data, $sformatf("%s: read data", name));
      check(entries[e].rsp.poison == read_poison, $sformatf("%s: read poison", name));
    end else begin
      check(entries[e].rsp.opcode == RSP_CMP, $sformatf("%s: CMP response", name));
    end
  endtask

  logic latency_shown = 1'b0;

  // one commit from commit to response, with the owner's answer as given
  task automatic run_one(input string name, input int requester, input opcode_e opcode,
                         input line_view_t view, input logic owner_answers,
                         input logic owner_answer_poison, input logic writeback_fails,
                         output int e);
    logic [POOL_LINE_W-1:0] line;
    filter_plan_t planned;
    command_t want[$];
    int index[$];
    wdata_t bank_line;
    logic [DATA_W-1:0] data;
    logic [DATA_W-1:0] initial_data;
    logic initial_poison;
    logic [DATA_W-1:0] read_data;
    logic read_poison;
    int slot;

    line = new_line();
    initial_data = random_line_data();
    memory[line] = initial_data;
    memory_poison[line] = 1'b0;
    slot = $urandom_range(DATA_SLOTS - 1);
    bank_line = '{poison: 1'($urandom), mask: {$urandom, $urandom}, data: random_line_data()};
    if (requester < NUM_HOSTS) bank[requester][slot] = bank_line;
    data = random_line_data();

    commit(requester, opcode, line, view, 1'b0, slot, e, planned);
    owner_data[e]   = data;
    owner_poison[e] = owner_answer_poison;
    if (writeback_fails && planned.owner_valid) forced_resp[e].push_back(AXI_RESP_SLVERR);
    if (!owner_answers) begin
      int start;
      start = cycle;
      answer_hold[planned.owner] = 1'b1;
      while (!(snoops.size() > 0 && snoops[$].entry == e &&
               snoops[$].cycle >= entries[e].grant_cycle) && cycle - start < WATCHDOG) begin
        @(posedge clk);
      end
      wait_cycles(2);
      #1 fatal[planned.owner] = 1'b1;
      @(posedge clk);
      #1 fatal[planned.owner] = 1'b0;
      answer_hold[planned.owner] = 1'b0;
    end
    wait_finished(e, name);

    table_commands(opcode, planned, owner_answers, data, owner_answer_poison, writeback_fails,
                   bank_line, want);
    check_snoops(name, e, planned, '0);
    check_commands(name, e, want, index);
    if (!latency_shown && opcode == OP_RD && planned.owner_valid && index.size() == 2) begin
      int answer_at;
      answer_at = -1;
      foreach (snoops[k]) begin
        if (snoops[k].entry == e && snoops[k].cycle >= entries[e].grant_cycle) begin
          answer_at = snoops[k].answer_cycle;
        end
      end
      $display("%s: answer to write-back aw %0d cycles, write-back b to own ar %0d cycles",
               build_name, commands[index[0]].command_cycle - answer_at,
               commands[index[1]].command_cycle - commands[index[0]].done_cycle);
      // the latency table: write-back b (OKAY) to the commit's own ar, 6 cycles, and pick to
      // snoop at the port, 9 cycles, which is the grant plus 6 at the ready-list output
      check(commands[index[1]].command_cycle - commands[index[0]].done_cycle == 6,
            "write-back b to the commit's own ar is not 6 cycles");
      foreach (snoops[k]) begin
        if (snoops[k].entry == e && snoops[k].cycle >= entries[e].grant_cycle) begin
          check(snoops[k].cycle - entries[e].grant_cycle == 6, $sformatf(
                "snoop %0d cycles after the grant at the ready-list output, not 6",
                snoops[k].cycle - entries[e].grant_cycle
                ));
        end
      end
      latency_shown = 1'b1;
    end

    // the read returns memory after the commands ahead of it, as the table orders them
    read_data   = initial_data;
    read_poison = 1'b0;
    foreach (want[k]) begin
      if (want[k].write) begin
        for (int b = 0; b < MASK_W; b++) begin
          if (want[k].strobe[b]) read_data[8*b+:8] = want[k].data[8*b+:8];
        end
        if (&want[k].strobe) read_poison = want[k].wuser;
        else if (want[k].wuser) read_poison = 1'b1;
      end
    end
    if (opcode == OP_EVICT) begin
      check(!entries[e].responded, $sformatf("%s: response to an eviction", name));
      if (want.size() > 0) begin
        check(entries[e].complete_port == COMPLETE_B, $sformatf("%s: eviction completes on b", name
              ));
        check(entries[e].evicted_cycle == commands[index[$]].done_cycle + 2, $sformatf(
              "%s: eviction reported at %0d, b at %0d",
              name,
              entries[e].evicted_cycle,
              commands[index[$]].done_cycle
              ));
      end else begin
        check(entries[e].complete_port == COMPLETE_QUIET, $sformatf(
              "%s: eviction completes quiet", name));
      end
    end else begin
      check_response(name, e, opcode, want, index, read_data, read_poison);
    end
    entries[e].busy = 1'b0;
  endtask


  int unsigned cases = 0;

  task automatic case_writeback_before_read();
    int e;
    for (int poison = 0; poison < 2; poison++) begin
      run_one($sformatf("write-back before a read, answer poison %0d", poison), 0, OP_RD, view_of(
              LINE_OWNED, 1 << 1, 1, 1'b0), 1'b1, 1'(poison), 1'b0, e);
    end
    run_one("RDS of an owned line", 0, OP_RDS, view_of(LINE_OWNED, 1 << 1, 1, 1'b0), 1'b1, 1'b0,
            1'b0, e);
    run_one("RDO of an owned line", 0, OP_RDO, view_of(LINE_OWNED, 1 << 1, 1, 1'b0), 1'b1, 1'b0,
            1'b0, e);
    run_one("WRM of an owned line", 0, OP_WRM, view_of(LINE_OWNED, 1 << 1, 1, 1'b0), 1'b1, 1'b0,
            1'b0, e);
    run_one("RDO of a shared line", 0, OP_RDO, view_of(LINE_SHARED, 2'b11, -1, 1'b0), 1'b1, 1'b0,
            1'b0, e);
    run_one("RD of a line the requester owns", 1, OP_RD, view_of(LINE_OWNED, 1 << 1, 1, 1'b0), 1'b1,
            1'b0, 1'b0, e);
    cases++;
  endtask

  task automatic case_write_drops_owner();
    int e;
    int reads_before;
    reads_before = 0;
    foreach (bank_reads[i]) if (bank_reads[i].read.owner) reads_before++;
    run_one("WR drops the owner's data", 0, OP_WR, view_of(LINE_OWNED, 1 << 1, 1, 1'b0), 1'b1, 1'b0,
            1'b0, e);
    begin
      int reads_after;
      reads_after = 0;
      foreach (bank_reads[i]) if (bank_reads[i].read.owner) reads_after++;
      check(reads_after == reads_before, "WR drops the owner's data: owner slot read");
    end
    run_one("WR of a shared line", 0, OP_WR, view_of(LINE_SHARED, 2'b10, -1, 1'b0), 1'b1, 1'b0,
            1'b0, e);
    cases++;
  endtask

  task automatic case_evictions();
    int e;
    run_one("eviction with holders", EVICTOR, OP_EVICT, view_of(LINE_SHARED, 2'b11, -1, 1'b0), 1'b1,
            1'b0, 1'b0, e);
    run_one("eviction with an owner", EVICTOR, OP_EVICT, view_of(LINE_OWNED, 1 << 1, 1, 1'b0), 1'b1,
            1'b0, 1'b0, e);
    run_one("eviction without holders", EVICTOR, OP_EVICT, view_of(LINE_ABSENT, '0, -1, 1'b0), 1'b1,
            1'b0, 1'b0, e);
    run_one("eviction with a failed write-back", EVICTOR, OP_EVICT, view_of(
            LINE_OWNED, 1 << 0, 0, 1'b0), 1'b1, 1'b0, 1'b1, e);
    run_one("poison eviction", EVICTOR, OP_EVICT, view_of(LINE_ABSENT, '0, -1, 1'b1), 1'b1, 1'b0,
            1'b0, e);
    cases++;
  endtask

  task automatic case_fatal_owner();
    int e;
    int poisoned_before;
    poisoned_before = poisoned_seen;
    run_one("fatal owner", 0, OP_RD, view_of(LINE_OWNED, 1 << 1, 1, 1'b0), 1'b0, 1'b0, 1'b0, e);
    run_one("WR to a fatal owner's line", 0, OP_WR, view_of(LINE_OWNED, 1 << 1, 1, 1'b0), 1'b0,
            1'b0, 1'b0, e);
    run_one("lost line read", 1, OP_RD, view_of(LINE_ABSENT, '0, -1, 1'b1), 1'b1, 1'b0, 1'b0, e);
    run_one("lost line written", 1, OP_WR, view_of(LINE_ABSENT, '0, -1, 1'b1), 1'b1, 1'b0, 1'b0, e);
    wait_cycles(2);
    check(poisoned_seen - poisoned_before == 2, $sformatf(
          "poison writes for lost lines: %0d events, the table gives 2",
          poisoned_seen - poisoned_before
          ));
    cases++;
  endtask

  task automatic case_failed_writeback();
    int e;
    int poisoned_before;
    poisoned_before = poisoned_seen;
    run_one("failed write-back then poison", 0, OP_RD, view_of(LINE_OWNED, 1 << 1, 1, 1'b0), 1'b1,
            1'b0, 1'b1, e);
    run_one("failed write-back before a masked write", 0, OP_WRM, view_of(
            LINE_OWNED, 1 << 1, 1, 1'b0), 1'b1, 1'b0, 1'b1, e);
    wait_cycles(2);
    check(poisoned_seen == poisoned_before,
          "poison write after a failed write-back counted as a lost line");
    cases++;
  endtask

  task automatic case_quiet();
    int e;
    int reads_before;
    run_one("WB that lands", 0, OP_WB, view_of(LINE_OWNED, 1 << 0, 0, 1'b0), 1'b1, 1'b0, 1'b0, e);
    reads_before = bank_reads.size();
    run_one("stale WB", 0, OP_WB, view_of(LINE_SHARED, 2'b11, -1, 1'b0), 1'b1, 1'b0, 1'b0, e);
    check(entries[e].complete_port == COMPLETE_QUIET, "stale WB completes without a command");
    check(
        bank_reads.size() == reads_before + 1 && !bank_reads[$].read.owner &&
          bank_reads[$].read.host == HOST_ID_W'(0) &&
          bank_reads[$].read.slot == DATA_SLOT_W'(entries[e].slot) &&
          bank_reads[$].cycle == entries[e].rsp_cycle,
        "stale WB: its data slot is read once, as its CMP goes to staging");
    run_one("EVC", 1, OP_EVC, view_of(LINE_SHARED, 2'b11, -1, 1'b0), 1'b1, 1'b0, 1'b0, e);
    check(entries[e].complete_port == COMPLETE_QUIET, "EVC completes without a command");
    // the latency table: pick to CMP at the port 9 cycles, the grant plus 6 at the ready-list
    // output, and the commit completes toward the hazard unit no later than the CMP leaves it
    check(entries[e].rsp_cycle - entries[e].grant_cycle == 6, $sformatf(
          "EVC: CMP %0d cycles after the grant at the ready-list output, not 6",
          entries[e].rsp_cycle - entries[e].grant_cycle
          ));
    check(entries[e].complete_cycle < entries[e].rsp_cycle, "EVC: CMP ahead of the completion");
    cases++;
  endtask

  // owner slots are given in commit order, and a third data snoop to one owner waits
  task automatic case_owner_slots();
    int e[4];
    filter_plan_t planned[4];
    logic [POOL_LINE_W-1:0] line[4];
    int first_slot_read;
    int third_snoop;
    int fourth_snoop;
    answer_hold[1] = 1'b1;
    for (int i = 0; i < 4; i++) begin
      line[i] = new_line();
      memory[line[i]] = random_line_data();
      memory_poison[line[i]] = 1'b0;
    end
    for (int i = 0; i < 3; i++) begin
      commit(0, OP_RD, line[i], view_of(LINE_OWNED, 1 << 1, 1, 1'b0), 1'b0, 0, e[i], planned[i]);
      owner_data[e[i]]   = random_line_data();
      owner_poison[e[i]] = 1'b0;
    end
    // an RDO of a shared line snoops without data and waits for nobody's owner slot
    commit(0, OP_RDO, line[3], view_of(LINE_SHARED, 2'b10, -1, 1'b0), 1'b0, 0, e[3], planned[3]);
    owner_data[e[3]]   = '0;
    owner_poison[e[3]] = 1'b0;
    wait_cycles(40);
    begin
      int seen[4];
      for (int i = 0; i < 4; i++) seen[i] = 0;
      foreach (snoops[k]) begin
        for (int i = 0; i < 4; i++) begin
          if (snoops[k].entry == e[i] && snoops[k].cycle >= entries[e[i]].grant_cycle) seen[i]++;
        end
      end
      check(seen[0] == 1 && seen[1] == 1, "owner slots: the first two data snoops are sent");
      check(seen[2] == 0, "owner slots: the third data snoop waits for a slot");
      check(seen[3] == 1, "owner slots: a snoop without data does not wait behind them");
      foreach (snoops[k]) begin
        if (snoops[k].entry == e[0] && snoops[k].cycle >= entries[e[0]].grant_cycle)
          check(snoops[k].answer.owner_slot == 1'b0, "first commit takes slot 0");
        if (snoops[k].entry == e[1] && snoops[k].cycle >= entries[e[1]].grant_cycle)
          check(snoops[k].answer.owner_slot == 1'b1, "second commit takes slot 1");
      end
    end
    // the first answer frees slot 0 when its write-back reads it
    answer_pass[1] = e[0];
    wait_finished(e[0], "owner slots, first commit");
    wait_cycles(20);
    first_slot_read = -1;
    foreach (bank_reads[k]) begin
      if (bank_reads[k].read.owner && bank_reads[k].cycle >= entries[e[0]].grant_cycle &&
          first_slot_read < 0) begin
        first_slot_read = bank_reads[k].cycle;
      end
    end
    third_snoop  = -1;
    fourth_snoop = -1;
    foreach (snoops[k]) begin
      if (snoops[k].entry == e[2] && snoops[k].cycle >= entries[e[2]].grant_cycle) begin
        third_snoop = snoops[k].cycle;
        check(snoops[k].answer.owner_slot == 1'b0, "third commit takes the freed slot 0");
      end
      if (snoops[k].entry == e[3] && snoops[k].cycle >= entries[e[3]].grant_cycle)
        fourth_snoop = snoops[k].cycle;
    end
    check(third_snoop > first_slot_read && first_slot_read >= 0, $sformatf(
          "owner slots: third snoop at %0d, slot read at %0d", third_snoop, first_slot_read));
    check(fourth_snoop >= 0 && fourth_snoop < third_snoop,
          "owner slots: the snoop without data went first");
    answer_hold[1] = 1'b0;
    answer_pass[1] = -1;
    for (int i = 1; i < 4; i++) wait_finished(e[i], "owner slots");
    for (int i = 0; i < 4; i++) begin
      command_t want[$];
      int index[$];
      table_commands(i == 3 ? OP_RDO : OP_RD, planned[i], 1'b1, owner_data[e[i]], 1'b0, 1'b0, '0,
                     want);
      check_snoops($sformatf("owner slots, commit %0d", i), e[i], planned[i], '0);
      check_commands($sformatf("owner slots, commit %0d", i), e[i], want, index);
      entries[e[i]].busy = 1'b0;
    end
    cases++;
  endtask

  // Owner slots go in commit order, not in entry order: the later of two waiting commits is
  // given the lower entry, and the slot freed first still goes to the earlier one.
  task automatic case_owner_slot_order();
    int e[4];
    int d;
    filter_plan_t planned[4];
    filter_plan_t d_plan;
    int earlier_snoop;
    int later_snoop;
    answer_hold = '1;
    for (int i = 0; i < 2; i++) begin
      commit(0, OP_RD, new_line(), view_of(LINE_OWNED, 1 << 1, 1, 1'b0), 1'b0, 0, e[i], planned[i]);
      owner_data[e[i]]   = random_line_data();
      owner_poison[e[i]] = 1'b0;
    end
    commit(1, OP_RD, new_line(), view_of(LINE_OWNED, 1 << 0, 0, 1'b0), 1'b0, 0, d, d_plan);
    owner_data[d]   = random_line_data();
    owner_poison[d] = 1'b0;
    commit(0, OP_RD, new_line(), view_of(LINE_OWNED, 1 << 1, 1, 1'b0), 1'b0, 0, e[2], planned[2]);
    owner_data[e[2]] = random_line_data();
    owner_poison[e[2]] = 1'b0;
    answer_pass[0] = d;
    wait_finished(d, "owner slot order, lower entry freed");
    entries[d].busy = 1'b0;
    wait_cycles(4);
    // the entry on offer goes to a plain read, so the freed lower entry is offered next
    begin
      int plain;
      filter_plan_t plain_plan;
      commit(1, OP_RD, new_line(), view_of(LINE_ABSENT, '0, -1, 1'b0), 1'b0, 0, plain, plain_plan);
      commit(0, OP_RD, new_line(), view_of(LINE_OWNED, 1 << 1, 1, 1'b0), 1'b0, 0, e[3], planned[3]);
      wait_finished(plain, "owner slot order, plain read");
      entries[plain].busy = 1'b0;
    end
    owner_data[e[3]]   = random_line_data();
    owner_poison[e[3]] = 1'b0;
    check(e[3] < e[2], $sformatf(
          "owner slot order: later commit took entry %0d, earlier %0d", e[3], e[2]));
    wait_cycles(20);
    answer_pass[1] = e[1];
    wait_finished(e[1], "owner slot order, second commit");
    wait_cycles(20);
    earlier_snoop = -1;
    later_snoop   = -1;
    foreach (snoops[k]) begin
      if (snoops[k].entry == e[2] && snoops[k].cycle >= entries[e[2]].grant_cycle)
        earlier_snoop = snoops[k].cycle;
      if (snoops[k].entry == e[3] && snoops[k].cycle >= entries[e[3]].grant_cycle)
        later_snoop = snoops[k].cycle;
    end
    check(earlier_snoop >= 0 && later_snoop < 0,
          "owner slot order: the freed slot did not go to the earlier waiting commit");
    answer_hold = '0;
    answer_pass[0] = -1;
    answer_pass[1] = -1;
    for (int i = 0; i < 4; i++) begin
      if (i != 1) wait_finished(e[i], "owner slot order");
      entries[e[i]].busy = 1'b0;
    end
    cases++;
  endtask

  // a strict commit that waits for its answer keeps a later commit's command behind its own
  task automatic case_strict();
    for (int strict = 0; strict < 2; strict++) begin
      int x;
      int y;
      filter_plan_t planned;
      filter_plan_t plain;
      int x_read;
      int y_read;
      logic [POOL_LINE_W-1:0] line_x;
      logic [POOL_LINE_W-1:0] line_y;
      line_x = new_line();
      line_y = new_line();
      answer_delay = 30;
      commit(0, OP_RD, line_x, view_of(LINE_OWNED, 1 << 1, 1, 1'b0), 1'(strict), 0, x, planned);
      owner_data[x]   = random_line_data();
      owner_poison[x] = 1'b0;
      commit(0, OP_RD, line_y, view_of(LINE_ABSENT, '0, -1, 1'b0), 1'(strict), 0, y, plain);
      wait_finished(x, "strict issue");
      wait_finished(y, "strict issue");
      answer_delay = 3;
      x_read = -1;
      y_read = -1;
      foreach (commands[k]) begin
        if (!commands[k].write &&
            commands[k].command_cycle >= entries[commands[k].entry].grant_cycle) begin
          if (commands[k].entry == x) x_read = commands[k].command_cycle;
          if (commands[k].entry == y) y_read = commands[k].command_cycle;
        end
      end
      if (strict)
        check(y_read > x_read, "strict issue: a later commit passed one waiting for its answer");
      else
        check(y_read < x_read,
              "live mode: a later commit waited behind one waiting for its answer");
      entries[x].busy = 1'b0;
      entries[y].busy = 1'b0;
    end
    cases++;
  endtask

  // An eviction that ends on its own write-back or poison write holds strict issue only until
  // that command is done, so a later strict commit still issues its read after it.
  task automatic case_strict_eviction();
    for (int kind = 0; kind < 3; kind++) begin
      int x;
      int y;
      filter_plan_t planned;
      filter_plan_t plain;
      command_t want[$];
      int index[$];
      int y_read;
      string name;
      line_view_t view;
      logic [POOL_LINE_W-1:0] line_x;
      logic [POOL_LINE_W-1:0] line_y;
      logic [DATA_W-1:0] data;
      name = (kind == 0) ? "strict eviction with an owner" :
          (kind == 1) ? "strict eviction with a failed write-back" : "strict poison eviction";
      view = (kind == 2) ? view_of(LINE_ABSENT, '0, -1, 1'b1) : view_of(LINE_OWNED, 1 << 1, 1, 1'b0);
      line_x = new_line();
      line_y = new_line();
      memory[line_x] = random_line_data();
      memory_poison[line_x] = 1'b0;
      memory[line_y] = random_line_data();
      memory_poison[line_y] = 1'b0;
      data = random_line_data();
      commit(EVICTOR, OP_EVICT, line_x, view, 1'b1, 0, x, planned);
      owner_data[x]   = data;
      owner_poison[x] = 1'b0;
      if (kind == 1) forced_resp[x].push_back(AXI_RESP_SLVERR);
      commit(0, OP_RD, line_y, view_of(LINE_ABSENT, '0, -1, 1'b0), 1'b1, 0, y, plain);
      wait_finished(x, name);
      wait_finished(y, $sformatf("%s, later read", name));
      table_commands(OP_EVICT, planned, 1'b1, data, 1'b0, 1'(kind == 1), '0, want);
      check_snoops(name, x, planned, '0);
      check_commands(name, x, want, index);
      y_read = -1;
      foreach (commands[k]) begin
        if (commands[k].entry == y && !commands[k].write &&
            commands[k].command_cycle >= entries[y].grant_cycle) begin
          y_read = commands[k].command_cycle;
        end
      end
      check(index.size() > 0 && y_read > commands[index[$]].command_cycle, $sformatf(
            "%s: the later read issued at %0d, ahead of the eviction's last command", name, y_read));
      entries[x].busy = 1'b0;
      entries[y].busy = 1'b0;
    end
    cases++;
  endtask

  // the eviction requester takes entries only within EVICT_RESERVE, 0 used as 1
  task automatic case_evict_reserve();
    int e;
    filter_plan_t planned;
    evict_reserve = '0;
    wait_cycles(4);
    check(evict_entry_ok, "eviction entry offered with EVICT_RESERVE 0");
    answer_hold[0] = 1'b1;
    commit(EVICTOR, OP_EVICT, new_line(), view_of(LINE_SHARED, 2'b01, -1, 1'b0), 1'b0, 0, e,
           planned);
    wait_cycles(4);
    check(!evict_entry_ok, "second eviction entry offered with EVICT_RESERVE 0");
    evict_reserve = TRACKER_COUNT_W'(2);
    wait_cycles(3);
    check(evict_entry_ok, "second eviction entry not offered with EVICT_RESERVE 2");
    answer_hold[0] = 1'b0;
    wait_finished(e, "eviction reserve");
    check_snoops("eviction reserve", e, planned, '0);
    entries[e].busy = 1'b0;
    evict_reserve   = '0;
    cases++;
  endtask

  // A host that returns no staging credit leaves its snoops waiting for room in the sequencer,
  // so several released commits wait for it at once and leave one a cycle once it has room again,
  // while further commits are released beside them. Its answers wait until every commit is in,
  // so no entry of the case is freed and given out again meanwhile.
  task automatic case_snoop_backlog();
    localparam int unsigned HELD = 12;
    localparam int unsigned COMMITS = 20;
    int e[COMMITS];
    filter_plan_t planned[COMMITS];
    int held_messages;
    int backlog_cycles;
    backlog_cycles = 0;
    credit_hold[1] = 1'b1;
    answer_hold[1] = 1'b1;
    for (int i = 0; i < COMMITS; i++) begin
      logic [POOL_LINE_W-1:0] line;
      if (i == HELD) begin
        repeat (40) begin
          @(posedge clk);
          if ($countones(dut.g_snoop.u_snoop.to_push_q[1] & dut.g_snoop.u_snoop.released_q) > 1)
            backlog_cycles++;
        end
        held_messages = 0;
        foreach (snoops[k]) begin
          for (int j = 0; j < HELD; j++) begin
            if (snoops[k].entry == e[j] && snoops[k].cycle >= entries[e[j]].grant_cycle)
              held_messages++;
          end
        end
        check(held_messages <= STAGING_DEPTH, $sformatf(
              "snoop backlog: %0d snoops left for a host without staging credits", held_messages));
        check(backlog_cycles > 0, "snoop backlog: no two released snoops waited for one host");
        credit_hold[1] = 1'b0;
      end
      line = new_line();
      memory[line] = random_line_data();
      memory_poison[line] = 1'b0;
      commit(0, OP_RDO, line, view_of(LINE_SHARED, 2'b10, -1, 1'b0), 1'b0, 0, e[i], planned[i]);
      owner_data[e[i]]   = '0;
      owner_poison[e[i]] = 1'b0;
    end
    answer_hold[1] = 1'b0;
    for (int i = 0; i < COMMITS; i++) wait_finished(e[i], "snoop backlog");
    for (int i = 0; i < COMMITS; i++) begin
      command_t want[$];
      int index[$];
      table_commands(OP_RDO, planned[i], 1'b1, '0, 1'b0, 1'b0, '0, want);
      check_snoops($sformatf("snoop backlog, commit %0d", i), e[i], planned[i], '0);
      check_commands($sformatf("snoop backlog, commit %0d", i), e[i], want, index);
      entries[e[i]].busy = 1'b0;
    end
    cases++;
  endtask

  initial begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      credit_owed[h] = 0;
      reserve[h] = TRACKER_COUNT_W'(TRACKERS / (2 * NUM_HOSTS));
      cap[h] = TRACKER_COUNT_W'(TRACKERS);
      next_tag[h] = '0;
      answer_pass[h] = -1;
      for (int s = 0; s < OWNER_SLOTS; s++) owner_filled[h][s] = 1'b0;
    end
    evict_reserve = '0;
    for (int e = 0; e < TRACKERS; e++) entries[e].busy = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    case_writeback_before_read();
    case_write_drops_owner();
    case_evictions();
    case_fatal_owner();
    case_failed_writeback();
    case_quiet();
    case_owner_slots();
    case_owner_slot_order();
    case_strict();
    case_strict_eviction();
    case_evict_reserve();
    case_snoop_backlog();

    wait_cycles(20);
    check(owner_transfers_seen == owner_transfers_model, $sformatf(
          "owner transfer events %0d, answers with data taken %0d",
          owner_transfers_seen,
          owner_transfers_model
          ));
    check($countones(dut.u_entries.pool_q) + int'(dut.u_entries.offer_valid_q) == TRACKERS,
          "every entry free after the coherent cases");
    check(cases == 12, "every coherent case ran");
    $display("%s: %0d cases, %0d snoops, %0d memory commands, %0d checks, %0d errors", build_name,
             cases, snoops.size(), commands.size(), checks, errors);
    finished = 1'b1;
  end

endmodule
