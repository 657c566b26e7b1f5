package edg_tb_pkg;

  // reference model, memory model and register header
  import "DPI-C" function int edg_header(input string name);

  // allowances after reset, from the CREDITS reset value of the register header
  function automatic int reset_read_allowance();
    return (edg_header("EDG_HOST_CREDITS_RESET") & edg_header("EDG_HOST_CREDITS_READ_MASK"))
        >> edg_header("EDG_HOST_CREDITS_READ_SHIFT");
  endfunction

  function automatic int reset_write_allowance();
    return (edg_header("EDG_HOST_CREDITS_RESET") & edg_header("EDG_HOST_CREDITS_WRITE_MASK"))
        >> edg_header("EDG_HOST_CREDITS_WRITE_SHIFT");
  endfunction
  import "DPI-C" function int edg_host_reg(
    input int host,
    input int offset
  );
  import "DPI-C" function int edg_channel_reg(
    input int channel,
    input int offset
  );
  import "DPI-C" function int edg_filter_reg(
    input int channel,
    input int offset
  );
  import "DPI-C" function int edg_host_min_rate_reg(
    input int host,
    input int channel
  );
  import "DPI-C" function int edg_build_value(
    input int hosts,
    input int channels,
    input int trackers,
    input int records
  );
  import "DPI-C" function int edg_tracker_reset(
    input int trackers,
    input int hosts
  );
  import "DPI-C" function int edg_rand32(input int stream);
  import "DPI-C" function int edg_rand_below(
    input int stream,
    input int limit
  );
  import "DPI-C" function void edg_rand_line(
    input int stream,
    output bit [511:0] data
  );
  import "DPI-C" function int edg_channel_of(input longint pool);
  import "DPI-C" function void edg_model_init(
    input int seed,
    input int hosts,
    input int channels,
    input int trackers
  );
  import "DPI-C" function void edg_model_coherent_build(
    input int sets,
    input int ways
  );
  import "DPI-C" function void edg_mem_config(
    input int latency,
    input int jitter,
    input int stall_permille,
    input int gap_permille
  );
  import "DPI-C" function void edg_mem_hold(
    input int channel,
    input longint release_cycle
  );
  import "DPI-C" function void edg_mem_inject(
    input longint pool,
    input int kind
  );
  import "DPI-C" function void edg_mem_fault(
    input int channel,
    input longint address,
    input int write,
    input int resp,
    input int poison,
    input int data_mode
  );
  import "DPI-C" function int edg_mem_faults_pending();
  import "DPI-C" function void edg_mem_round_trip_restart(input int channel);
  import "DPI-C" function real edg_mem_round_trip_mean(input int channel);
  import "DPI-C" function int edg_tracker_host_most(
    input int trackers,
    input int hosts
  );
  import "DPI-C" function int edg_model_errors();
  import "DPI-C" function int edg_model_ext_begin(
    input int cmd,
    input int owners,
    input int index,
    input int pool_extent,
    input int read,
    input int write,
    input int init_done,
    input longint cycle
  );
  import "DPI-C" function void edg_model_ext_end(input longint cycle);
  import "DPI-C" function void edg_model_ext_armed(input longint access_cycle);
  import "DPI-C" function void edg_model_ext_settled(input longint access_cycle);
  import "DPI-C" function void edg_model_set_trace_base(input int base);
  import "DPI-C" function longint edg_model_pool_line(
    input int host,
    input longint host_line
  );
  import "DPI-C" function void edg_model_request(
    input int host,
    input int tag,
    input int op,
    input longint host_line,
    input longint mask,
    input bit [511:0] data,
    input int poison,
    input longint cycle
  );
  import "DPI-C" function void edg_model_response(
    input int host,
    input int tag,
    input int opcode,
    input bit [511:0] data,
    input int poison,
    input int error,
    input int load_class,
    input longint cycle
  );
  import "DPI-C" function int edg_model_ext_begin_coherent(
    input int     cmd,
    input int     owners,
    input int     index,
    input int     pool_extent,
    input int     read,
    input int     write,
    input int     coherent,
    input int     init_done,
    input longint cycle
  );
  import "DPI-C" function void edg_model_snoop(
    input int     host,
    input int     opcode,
    input longint host_line,
    input int     snoop_id,
    input longint cycle
  );
  import "DPI-C" function void edg_model_answer(
    input int         host,
    input int         opcode,
    input int         snoop_id,
    input bit [511:0] data,
    input int         poison,
    input longint     cycle
  );
  import "DPI-C" function void edg_model_lost_line(
    input int     host,
    input longint host_line
  );
  import "DPI-C" function void edg_model_host_down(
    input int host,
    input longint cycle
  );
  import "DPI-C" function void edg_mem_ar(
    input int channel,
    input int id,
    input longint address,
    input int len,
    input int size,
    input int burst,
    input longint cycle
  );
  import "DPI-C" function void edg_mem_aw(
    input int channel,
    input int id,
    input longint address,
    input int len,
    input int size,
    input int burst,
    input longint cycle
  );
  import "DPI-C" function void edg_mem_w(
    input int channel,
    input bit [511:0] data,
    input longint strobe,
    input int last,
    input int user,
    input longint cycle
  );
  import "DPI-C" function void edg_mem_tick(
    input int channel,
    input longint cycle
  );
  import "DPI-C" function int edg_mem_aw_waiting(input int channel);
  import "DPI-C" function longint edg_mem_same_line_gap(input int gap);
  import "DPI-C" function void edg_mem_first_class_extent(
    input int pool_extent,
    input int first_class
  );
  import "DPI-C" function int edg_mem_inflight(
    input int channel,
    input int second_class,
    input int most
  );
  import "DPI-C" function void edg_mem_inflight_restart(input int channel);
  import "DPI-C" function int edg_mem_last_read_cycles(input int channel);
  import "DPI-C" function int edg_mem_last_write_cycles(input int channel);
  import "DPI-C" function int edg_mem_ready(
    input int channel,
    input longint cycle
  );
  import "DPI-C" function int edg_mem_r_peek(
    input int channel,
    output int id,
    output bit [511:0] data,
    output int resp,
    output int user
  );
  import "DPI-C" function void edg_mem_r_pop(
    input int channel,
    input longint cycle
  );
  import "DPI-C" function int edg_mem_b_peek(
    input  int channel,
    output int id,
    output int resp
  );
  import "DPI-C" function void edg_mem_b_pop(
    input int channel,
    input longint cycle
  );
  import "DPI-C" function longint edg_mem_count(
    input int channel,
    input int which
  );
  import "DPI-C" function longint edg_model_host_count(
    input int host,
    input int which
  );
  import "DPI-C" function void edg_model_seed_line(
    input longint pool,
    output bit [511:0] data
  );
  import "DPI-C" function void edg_model_reset(input longint cycle);
  import "DPI-C" function void edg_model_final(input longint cycle);
  import "DPI-C" function void edg_mem_report();
  import "DPI-C" function void edg_share_set(
    input int  host,
    input real weight,
    input real ceiling
  );
  import "DPI-C" function real edg_share_solve(
    input int  hosts,
    input real capacity
  );
  import "DPI-C" function real edg_share_get(input int host);

  localparam int LINE_BITS = 512;
  localparam int TAG_COUNT = 256;
  localparam int INJECT_SLVERR = 1;
  localparam int INJECT_DECERR = 2;
  localparam int INJECT_POISON = 3;
  localparam int INJECT_EXOKAY = 4;

  // data of a chosen read answered by edg_mem_fault
  localparam int FAULT_DATA_KEEP = 0;
  localparam int FAULT_DATA_ZERO = 1;
  localparam int FAULT_DATA_START = 2;

  // memory-side counters kept by the model
  localparam int COUNT_READS = 0;
  localparam int COUNT_WRITES = 1;
  localparam int COUNT_MEM_ERRORS = 2;
  localparam int COUNT_POISON = 3;
  localparam int COUNT_COMMANDS = 4;
  localparam int COUNT_DOWN_GRANTS_CERTAIN = 5;
  localparam int COUNT_DOWN_GRANTS_POSSIBLE = 6;

  longint cycle_now;
  int tb_errors;
  bit reset_in_progress;

  function automatic void tb_error(string message);
    tb_errors++;
    $error("cycle %0d: %s", cycle_now, message);
    if (tb_errors >= 40) $fatal(1, "TEST FAILED after %0d testbench errors", tb_errors);
  endfunction

  typedef enum int {
    VIOLATE_NONE,
    VIOLATE_CREDIT,
    VIOLATE_OPCODE,
    VIOLATE_TAG_BUSY,
    VIOLATE_OUTSTANDING,
    VIOLATE_RSP_CREDIT,
    VIOLATE_LINK_DOWN
  } violation_e;

  // host view of a coherent line, as the messages received for it give it
  localparam int LINE_NONE = 0;
  localparam int LINE_HOLDER = 1;
  localparam int LINE_OWNER = 2;
  localparam int LINE_OWNER_INVALID = 3;

  localparam int OP_RDS = 3;
  localparam int OP_RDO = 4;
  localparam int OP_WB = 5;
  localparam int OP_EVC = 6;
  localparam int OP_SNP_ACK = 8;
  localparam int OP_SNP_DATA_ACK = 9;
  localparam int RSP_SNP_INV = 4;
  localparam int RSP_SNP_DATA = 5;

  function automatic bit read_credit_op(int op);
    return op == 0 || op == OP_RDS || op == OP_RDO || op == OP_EVC;
  endfunction

  typedef struct {
    int         state;
    bit         present;
    bit         dirty;
    bit [511:0] data;
    bit         poison;
    bit [63:0]  written;
    int         pending_op;
    bit         giving_up;
    bit [511:0] kept_data;
    bit         kept_poison;
    bit         snooped;
  } cache_line_t;

  typedef struct {
    int     opcode;
    longint line;
    int     snoop_id;
    longint cycle;
  } snoop_seen_t;

  typedef struct {
    int         opcode;
    longint     line;
    int         snoop_id;
    bit [511:0] data;
    bit         poison;
    longint     due;
    int         kind;
  } answer_t;

  typedef struct {
    int         op;
    longint     line;
    bit [63:0]  mask;
    bit [511:0] data;
    bit         poison;
    longint     not_before;
  } request_t;

  class edg_apb_driver;
    virtual edg_apb_if vif;
    int wait_limit = 16;
    longint access_cycle;

    function new(virtual edg_apb_if vif);
      this.vif = vif;
    endfunction

    task idle();
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.paddr   = '0;
      vif.pwdata  = '0;
      vif.pstrb   = '0;
      vif.pprot   = '0;
    endtask

    // one transfer, waiting at most wait_limit cycles for PREADY
    task transfer(bit write, int address, int wdata, output int rdata, output bit slverr);
      int waits;
      @(negedge vif.clk);
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = write;
      vif.paddr   = 16'(address);
      vif.pwdata  = wdata;
      vif.pstrb   = write ? 4'hF : 4'h0;
      vif.pprot   = 3'b000;
      @(negedge vif.clk);
      vif.penable = 1'b1;
      access_cycle = cycle_now;
      waits = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        waits++;
        if (waits > wait_limit) begin
          tb_error($sformatf("APB access to 0x%03x got no PREADY", address));
          break;
        end
      end
      if (waits != 0 && !reset_in_progress)
        tb_error($sformatf("APB access to 0x%03x took %0d wait states", address, waits));
      rdata  = int'(vif.prdata);
      slverr = vif.pslverr;
      @(negedge vif.clk);
      idle();
    endtask

    task write(int address, int wdata);
      int rdata;
      bit slverr;
      transfer(1'b1, address, wdata, rdata, slverr);
      if (slverr) tb_error($sformatf("APB write to 0x%03x answered PSLVERR", address));
    endtask

    task read(int address, output int rdata);
      bit slverr;
      transfer(1'b0, address, 0, rdata, slverr);
      if (slverr) tb_error($sformatf("APB read of 0x%03x answered PSLVERR", address));
    endtask
  endclass

  class edg_host_agent;
    int                         id;
    virtual edg_host_if         vif;
    int                         stream;

    // credits, tags, activity
    int                         held_read;
    int                         held_write;
    int                         read_allowance                   = 8;
    int                         write_allowance                  = 8;
    longint                     allowance_from;
    int                         next_read_allowance              = 8;
    int                         next_write_allowance             = 8;
    int                         pool_rsp_credits;
    int                         rsp_credit_target                = 128;
    int                         rsp_credit_permille              = 1000;
    bit                         tag_busy            [TAG_COUNT];
    longint                     tag_sent            [TAG_COUNT];
    int                         tag_op              [TAG_COUNT];
    int                         outstanding;
    bit                         active;
    bit                         link_up                          = 1'b1;
    bit                         expect_down;
    int                         went_down;
    int                         came_up;
    int                         read_pulses;
    int                         write_pulses;
    int                         stale_cycles;

    // directed and random streams
    request_t                   queue               [        $];
    bit                         random_on;
    int                         send_permille                    = 1000;
    bit                         greedy;
    int                         read_permille                    = 500;
    int                         write_permille                   = 300;
    int                         poison_permille                  = 0;
    int                         unmapped_permille                = 0;
    int                         unmapped_index                   = 4000;
    int                         extent_index        [        $];
    int                         extent_pool         [        $];
    int                         offset_mask                      = 'hFFFFFF;
    int                         target_channel                   = -1;
    int                         channel_bits;
    longint                     hot_line                         = -1;
    longint                     hot_lines           [        $];
    bit                         have_next;
    request_t                   next_request;
    int                         data_count;

    // protocol breaks
    violation_e                 violation;
    bit                         violation_sent;
    bit                         poke;

    // statistics
    longint                     sent;
    longint                     answered;
    longint                     served_lines;
    longint                     errors_seen;
    bit                         measure;
    int                         latencies           [        $];
    int                         latency_channels    [        $];
    int                         tag_channel         [TAG_COUNT];
    longint                     outstanding_sum;
    longint                     round_trip_sum;
    longint                     measure_cycles;
    bit                         first_error_valid;
    int                         first_error_code;
    int                         first_error_tag;
    int                         load_class_seen     [        4];
    bit                         min_rate_set;
    int                         late_sends;
    bit                 [511:0] last_data;
    int                         last_opcode;
    int                         last_error;
    int                         last_poison;
    longint                     last_request_cycle;
    longint                     last_response_cycle;

    // requests at the port with their cycle in not_before, kept while a test asks for them
    bit                         log_sends;
    request_t                   sent_log            [        $];

    // coherent cache, snoops and answers
    static edg_host_agent       agents              [8];
    static int                  agent_count;
    static bit          [511:0] line_value          [longint];
    cache_line_t                cache               [longint];
    longint                     tag_line            [TAG_COUNT];
    longint                     coherent_lines      [        $];
    int                         coherent_permille                = 0;
    int                         cache_lines                      = 4;
    bit                         auto_answer                      = 1'b1;
    int                         answer_delay_most                = 6;
    int                         answer_stream;
    snoop_seen_t                snoops_seen         [        $];
    answer_t                    answers             [        $];
    longint                     snoops_taken;
    longint                     answers_sent;
    longint                     data_answers;
    longint                     answer_time_sum;
    int                         answer_time_most;
    int                         answer_times;
    longint                     coherent_sent;
    int                         cache_errors;

    // stores made only as an RDO's DATA arrives, with data fixed by the host, the line and the fill
    bit                         store_on_fill;
    int                         fills               [longint];

    function new(int id, virtual edg_host_if vif, int channel_bits);
      this.id = id;
      this.vif = vif;
      read_allowance = reset_read_allowance();
      write_allowance = reset_write_allowance();
      next_read_allowance = read_allowance;
      next_write_allowance = write_allowance;
      this.stream = id;
      this.channel_bits = channel_bits;
      answer_stream = 16 + id;
      cache_lines = 2 + edg_rand_below(answer_stream, 7);
      answer_delay_most = edg_rand_below(answer_stream, 12);
      foreach (tag_line[t]) tag_line[t] = -1;
      agents[id] = this;
      if (id + 1 > agent_count) agent_count = id + 1;
    endfunction

    function void cache_error(string message);
      cache_errors++;
      tb_error($sformatf("host %0d: %s", id, message));
    endfunction

    function cache_line_t cache_get(longint line);
      cache_line_t entry;
      if (cache.exists(line)) return cache[line];
      entry.state = LINE_NONE;
      entry.present = 1'b0;
      entry.dirty = 1'b0;
      entry.data = '0;
      entry.poison = 1'b0;
      entry.written = '0;
      entry.pending_op = -1;
      entry.giving_up = 1'b0;
      entry.kept_data = '0;
      entry.kept_poison = 1'b0;
      entry.snooped = 1'b0;
      return entry;
    endfunction

    function int line_state(longint line);
      return cache_get(line).state;
    endfunction

    // lines that the host holds in the pool's view and has not begun to give up
    function int held_count();
      int count;
      foreach (cache[line])
      if (cache[line].state != LINE_NONE && !cache[line].giving_up &&
          (cache[line].present || cache[line].state != LINE_HOLDER))
        count++;
      return count;
    endfunction

    // a host whose copy may still be used, other than a line being given up
    static function int usable_other(int host, longint line, bit owners_only);
      for (int h = 0; h < agent_count; h++) begin
        cache_line_t entry;
        if (h == host || agents[h] == null || !agents[h].active) continue;
        if (!agents[h].cache.exists(line)) continue;
        entry = agents[h].cache[line];
        if (entry.giving_up || entry.state == LINE_NONE) continue;
        if (!owners_only || entry.state == LINE_OWNER || entry.state == LINE_OWNER_INVALID) return h;
      end
      return -1;
    endfunction

    // the state a coherent request leaves, from the messages received for the line
    function void cache_response(int tag, int opcode, int error, bit [511:0] data, bit poison);
      longint line;
      cache_line_t entry;
      int op;
      bit decode_error;
      int other;
      line = tag_line[tag];
      tag_line[tag] = -1;
      if (line < 0) return;
      entry = cache_get(line);
      op = tag_op[tag];
      decode_error = opcode == 2 && (error == 1 || error == 2 || error == 3 || error == 6);
      entry.pending_op = -1;
      if (decode_error) begin
        entry.giving_up = 1'b0;
        cache[line] = entry;
        return;
      end
      case (op)
        OP_RDO, OP_RDS: begin
          other = usable_other(id, line, op == OP_RDS);
          if (other >= 0)
            cache_error($sformatf(
                        "%s of line 0x%09x answered while host %0d still holds it in state %0d",
                        op == OP_RDO ? "RDO" : "RDS", line, other, agents[other].cache[line].state));
          if (op == OP_RDO || entry.state == LINE_OWNER || entry.state == LINE_OWNER_INVALID) begin
            entry.state = opcode == 0 ? LINE_OWNER : LINE_OWNER_INVALID;
          end else entry.state = LINE_HOLDER;
          entry.written = '0;
          entry.dirty = 1'b0;
          entry.present = opcode == 0;
          entry.data = data;
          entry.poison = opcode == 0 ? poison : 1'b1;
          if (opcode == 0 && !poison && line_value.exists(line) && line_value[line] != data)
            cache_error($sformatf(
                        "%s of line 0x%09x returned word0 0x%08x, the latest store left 0x%08x",
                        op == OP_RDO ? "RDO" : "RDS", line, data[31:0], line_value[line][31:0]));
          if (store_on_fill && op == OP_RDO && opcode == 0) begin
            cache[line] = entry;
            store_data(line, fill_data(line));
            return;
          end
        end
        1, 2, OP_WB, OP_EVC: begin
          entry.state = LINE_NONE;
          entry.present = 1'b0;
          entry.giving_up = 1'b0;
          entry.dirty = 1'b0;
        end
        default: ;
      endcase
      cache[line] = entry;
    endfunction

    // a snoop at the port, judged against the host's view of the line and answered after a seeded delay
    function void take_snoop();
      snoop_seen_t seen;
      answer_t     answer;
      cache_line_t entry;
      seen.opcode = int'(vif.rsp_opcode);
      seen.line = longint'(vif.rsp_line);
      seen.snoop_id = int'(vif.rsp_snoop_id);
      seen.cycle = cycle_now;
      snoops_seen.push_back(seen);
      snoops_taken++;
      if (pool_rsp_credits <= 0) cache_error("got a snoop without a response credit");
      pool_rsp_credits--;
      load_class_seen[vif.rsp_load_class]++;
      edg_model_snoop(id, seen.opcode, seen.line, seen.snoop_id, cycle_now);
      entry = cache_get(seen.line);
      answer.opcode = OP_SNP_ACK;
      answer.line = seen.line;
      answer.snoop_id = seen.snoop_id;
      answer.kind = seen.opcode;
      answer.data = '0;
      answer.poison = 1'b0;
      answer.due = cycle_now + 1 + edg_rand_below(answer_stream, answer_delay_most + 1);
      if (entry.snooped)
        cache_error($sformatf("a second snoop of line 0x%09x before the first was answered", seen.line));
      case (entry.state)
        LINE_NONE:
        cache_error($sformatf(
                    "snoop opcode %0d id 0x%03x for line 0x%09x, which the host does not hold",
                    seen.opcode, seen.snoop_id, seen.line));
        LINE_HOLDER:
        if (seen.opcode == RSP_SNP_DATA)
          cache_error($sformatf("SNP_DATA for line 0x%09x, which the host holds without owning", seen.line));
        default: answer.opcode = OP_SNP_DATA_ACK;
      endcase
      entry.snooped = 1'b1;
      cache[seen.line] = entry;
      if (auto_answer) answers.push_back(answer);
    endfunction

    // the answer takes the line as held when it leaves, and applies the host's new state
    function void send_answer(answer_t answer);
      cache_line_t entry;
      bit          legal;

      // an answer written by a test counts as the host's own only when it names a snoop that
      // waits for it and has the kind that the host's view asks for; any other makes it fatal
      if (answer.kind == 0) begin
        legal = 1'b0;
        for (int i = snoops_seen.size() - 1; i >= 0 && !legal; i--)
        if (snoops_seen[i].snoop_id == answer.snoop_id && cache_get(snoops_seen[i].line).snooped) begin
          entry = cache_get(snoops_seen[i].line);
          legal = (answer.opcode == OP_SNP_DATA_ACK) ==
              (entry.state == LINE_OWNER || entry.state == LINE_OWNER_INVALID);
          if (legal) begin
            answer.line = snoops_seen[i].line;
            answer.kind = snoops_seen[i].opcode;
            foreach (answers[j])
            if (answers[j].line == answer.line && answers[j].kind != 0) answers.delete(j);
          end
        end
        if (!legal) begin
          vif.req_valid    = 1'b1;
          vif.req_opcode   = 4'(answer.opcode);
          vif.req_tag      = '0;
          vif.req_line     = '0;
          vif.req_mask     = '0;
          vif.req_data     = answer.data;
          vif.req_poison   = answer.poison;
          vif.req_snoop_id = 10'(answer.snoop_id);
          answers_sent++;
          return;
        end
      end
      entry = cache_get(answer.line);
      if (answer.opcode == OP_SNP_DATA_ACK && answer.data == '0) begin
        answer.data = entry.giving_up ? entry.kept_data : entry.data;
        answer.poison = entry.state == LINE_OWNER_INVALID ? 1'b1 :
            entry.giving_up ? entry.kept_poison : entry.poison;
      end
      vif.req_valid    = 1'b1;
      vif.req_opcode   = 4'(answer.opcode);
      vif.req_tag      = '0;
      vif.req_line     = '0;
      vif.req_mask     = '0;
      vif.req_data     = answer.data;
      vif.req_poison   = answer.poison;
      vif.req_snoop_id = 10'(answer.snoop_id);
      answers_sent++;
      if (answer.opcode == OP_SNP_DATA_ACK) data_answers++;

      // snoop at the port to answer at the port
      for (int i = snoops_seen.size() - 1; i >= 0; i--)
      if (snoops_seen[i].snoop_id == answer.snoop_id && snoops_seen[i].line == answer.line) begin
        int time_taken;
        time_taken = int'(cycle_now - snoops_seen[i].cycle);
        answer_time_sum += time_taken;
        answer_times++;
        if (time_taken > answer_time_most) answer_time_most = time_taken;
        break;
      end
      edg_model_answer(id, answer.opcode, answer.snoop_id, answer.data, int'(answer.poison), cycle_now);
      entry.snooped = 1'b0;
      if (answer.kind == RSP_SNP_DATA && entry.state != LINE_NONE) begin
        entry.state = LINE_HOLDER;
        entry.dirty = 1'b0;
      end else begin
        entry.state = LINE_NONE;
        entry.present = 1'b0;
        entry.dirty = 1'b0;
      end
      cache[answer.line] = entry;
    endfunction

    // an answer written by a test, sent as given at the next free slot of the request lane
    function void push_answer(int opcode, int snoop_id, bit [511:0] data = '0, bit poison = 1'b0);
      answer_t answer;
      answer.opcode = opcode;
      answer.line = -1;
      answer.snoop_id = snoop_id;
      answer.data = data;
      answer.poison = poison;
      answer.due = cycle_now;
      answer.kind = 0;
      answers.push_back(answer);
    endfunction

    // the same data in every run that fills the line in the same order
    function bit [511:0] fill_data(longint line);
      bit [511:0] data;
      longint unsigned mixed;
      int count;
      count = fills.exists(line) ? fills[line] : 0;
      fills[line] = count + 1;
      for (int i = 0; i < 16; i++) begin
        mixed = longint'(line) * 64'h9E3779B97F4A7C15 ^ (longint'(id) << 56) ^ (longint'(count) << 32) ^ i;
        mixed = (mixed ^ (mixed >> 29)) * 64'hBF58476D1CE4E5B9;
        mixed = mixed ^ (mixed >> 32);
        data[32*i+:32] = mixed[31:0];
      end
      data[31:0] = {8'(id), 8'hF0, 16'(count)};
      return data;
    endfunction

    // a store of the owner that the pool never sees
    function void silent_store(longint line);
      store_data(line, new_data());
    endfunction

    function void store_data(longint line, bit [511:0] data);
      cache_line_t entry;
      entry = cache_get(line);
      if (entry.state != LINE_OWNER || !entry.present || entry.giving_up || entry.snooped) return;
      entry.data = data;
      entry.poison = 1'b0;
      entry.dirty = 1'b1;
      entry.written = '1;
      cache[line] = entry;

      // a write of another host in flight may still discard this store
      line_value[line] = data;
      for (int h = 0; h < agent_count; h++)
      if (h != id && agents[h] != null && agents[h].cache.exists(line) &&
          (agents[h].cache[line].pending_op == 1 || agents[h].cache[line].pending_op == 2))
        line_value.delete(line);
    endfunction

    // the cache's side of a coherent request leaving the port
    function void cache_send(ref request_t request, input int tag);
      cache_line_t entry;
      if (!is_coherent_line(request.line)) return;
      entry = cache_get(request.line);
      tag_line[tag] = request.line;
      entry.pending_op = request.op;
      case (request.op)
        OP_WB: begin
          if (entry.state != LINE_NONE) begin
            request.data = entry.data;
            request.poison = entry.state == LINE_OWNER_INVALID ? 1'b1 : entry.poison;
          end
          entry.giving_up = 1'b1;
          entry.kept_data = request.data;
          entry.kept_poison = request.poison;
          entry.present = 1'b0;
        end
        OP_EVC: begin
          // a modified line given up by EVC keeps its stores only if a snoop committed first takes it
          if (entry.dirty && line_value.exists(request.line)) line_value.delete(request.line);
          entry.giving_up = 1'b1;
          entry.kept_data = entry.data;
          entry.kept_poison = entry.state == LINE_OWNER_INVALID ? 1'b1 : entry.poison;
          entry.present = 1'b0;
        end
        1, 2: if (line_value.exists(request.line)) line_value.delete(request.line);
        default: ;
      endcase
      cache[request.line] = entry;
    endfunction

    // a step prepared while it waited for a credit may no longer fit the line
    function bit coherent_still_valid(request_t request);
      cache_line_t entry;
      if (!is_coherent_line(request.line)) return 1'b1;
      entry = cache_get(request.line);
      if (entry.pending_op >= 0 || entry.snooped || entry.giving_up) return 1'b0;
      case (request.op)
        OP_RDS: return entry.state == LINE_NONE;
        OP_RDO: return entry.state == LINE_NONE || entry.state == LINE_HOLDER;
        OP_WB: return entry.state == LINE_OWNER || entry.state == LINE_OWNER_INVALID;
        OP_EVC: return entry.state != LINE_NONE && !entry.dirty;
        default: return request.op == 0 || entry.state == LINE_NONE;
      endcase
    endfunction

    function bit is_coherent_line(longint line);
      foreach (coherent_lines[i]) if (coherent_lines[i] == line) return 1'b1;
      return 1'b0;
    endfunction

    // one random step on a coherent line (fill, upgrade, store, give back or drop)
    function bit coherent_request(output request_t request);
      longint line;
      cache_line_t entry;
      int roll;
      if (coherent_lines.size() == 0) return 1'b0;
      line = coherent_lines[edg_rand_below(stream, coherent_lines.size())];
      entry = cache_get(line);
      if (entry.pending_op >= 0 || entry.snooped || entry.giving_up) return 1'b0;
      roll = edg_rand_below(stream, 1000);
      request.line = line;
      request.mask = '1;
      request.data = new_data();
      request.poison = 1'b0;
      request.not_before = 0;
      case (entry.state)
        LINE_NONE: begin
          if (held_count() >= cache_lines) return drop_one(request);
          request.op = roll < 400 ? OP_RDS : roll < 800 ? OP_RDO : roll < 880 ? 0 : roll < 940 ? 1 : 2;
          if (request.op == 2) request.mask = {edg_rand32(stream), edg_rand32(stream)};
        end
        LINE_HOLDER: begin
          if (roll < 250) begin
            entry.present = 1'b0;
            cache[line] = entry;
            return 1'b0;
          end
          request.op = roll < 600 ? OP_EVC : roll < 900 ? OP_RDO : 0;
        end
        LINE_OWNER: begin
          if (roll < 450) begin
            if (!store_on_fill) silent_store(line);
            return 1'b0;
          end
          if (roll < 750) return 1'b0;

          // a clean line goes back by EVC, so two WBs never carry the same data
          request.op = entry.dirty ? OP_WB : OP_EVC;
        end
        default: request.op = OP_WB;
      endcase
      return 1'b1;
    endfunction

    // room in the cache, an owned line given back by WB or EVC and a shared one by EVC or silently
    function bit drop_one(output request_t request);
      foreach (cache[line]) begin
        if (cache[line].state == LINE_NONE || cache[line].giving_up || cache[line].pending_op >= 0 ||
            cache[line].snooped || (cache[line].state == LINE_HOLDER && !cache[line].present))
          continue;
        if (cache[line].state == LINE_HOLDER && edg_rand_below(stream, 2) == 0) begin
          cache[line].present = 1'b0;
          return 1'b0;
        end
        request.op = cache[line].state == LINE_HOLDER ||
            (cache[line].state == LINE_OWNER && !cache[line].dirty) ? OP_EVC : OP_WB;
        request.line = line;
        request.mask = '1;
        request.data = '0;
        request.poison = 1'b0;
        request.not_before = 0;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function void clear_state();
      held_read = 0;
      held_write = 0;
      pool_rsp_credits = 0;
      outstanding = 0;
      have_next = 1'b0;
      read_pulses = 0;
      write_pulses = 0;
      foreach (tag_busy[t]) tag_busy[t] = 1'b0;

      // an inactive port drops its lines and its unanswered snoops
      cache.delete();
      answers.delete();
      foreach (tag_line[t]) tag_line[t] = -1;
    endfunction

    function void set_allowance(int read, int write, longint from);
      next_read_allowance = read;
      next_write_allowance = write;
      allowance_from = from;

      // either value may be in force around the commit
      if (read > read_allowance) read_allowance = read;
      if (write > write_allowance) write_allowance = write;
    endfunction

    function bit idle();
      return queue.size() == 0 && !random_on && outstanding == 0;
    endfunction

    function int free_tag();
      for (int t = 0; t < TAG_COUNT; t++) if (!tag_busy[t]) return t;
      return -1;
    endfunction

    function bit can_send(int op);
      if (!active || !link_up || outstanding >= 128 || free_tag() < 0) return 1'b0;
      if (read_credit_op(op)) return held_read > 0;
      return held_write > 0;
    endfunction

    function bit [511:0] new_data();
      bit [511:0] data;
      edg_rand_line(stream, data);
      data[31:0] = {8'(id), 24'(data_count)};
      data_count++;
      return data;
    endfunction

    // a random line of a mapped extent, steered to one channel when asked
    function longint random_line();
      int     pick;
      longint offset;
      longint pool;
      int     channel;
      if (hot_line >= 0) return hot_line;
      if (hot_lines.size() != 0) return hot_lines[edg_rand_below(stream, hot_lines.size())];
      if (unmapped_permille != 0 && edg_rand_below(stream, 1000) < unmapped_permille)
        return (longint'(unmapped_index) << 24) | longint'(edg_rand32(stream) & 'hFFFFFF);
      pick   = edg_rand_below(stream, extent_index.size());
      offset = longint'(edg_rand32(stream) & offset_mask);
      if (target_channel >= 0 && channel_bits > 0) begin
        pool = (longint'(extent_pool[pick]) << 24) | offset;
        channel = edg_channel_of(pool);
        offset = offset ^ longint'((channel ^ target_channel) & ((1 << channel_bits) - 1));
      end
      return (longint'(extent_index[pick]) << 24) | offset;
    endfunction

    function request_t random_request();
      request_t request;
      int roll;
      roll = edg_rand_below(stream, 1000);
      request.op = roll < read_permille ? 0 : roll < read_permille + write_permille ? 1 : 2;
      request.line = random_line();
      request.mask = request.op == 2 ? {edg_rand32(stream), edg_rand32(stream)} : '1;
      if (request.op == 2 && request.mask == 0) request.mask = 64'h1;
      request.data = new_data();
      request.poison = request.op != 0 && poison_permille != 0 &&
          edg_rand_below(stream, 1000) < poison_permille;
      request.not_before = 0;
      return request;
    endfunction

    function void push(int op, longint line, bit [63:0] mask = '1, bit poison = 1'b0,
                       longint not_before = 0);
      request_t request;
      request.op = op;
      request.line = line;
      request.mask = op == 2 ? mask : '1;
      request.data = new_data();
      request.poison = op != 0 ? poison : 1'b0;
      request.not_before = not_before;
      queue.push_back(request);
    endfunction

    function void push_data(int op, longint line, bit [511:0] data, bit [63:0] mask = '1,
                            longint not_before = 0);
      request_t request;
      request.op = op;
      request.line = line;
      request.mask = op == 2 ? mask : '1;
      request.data = data;
      request.poison = 1'b0;
      request.not_before = not_before;
      queue.push_back(request);
    endfunction

    function void go_down();
      if (!expect_down && !reset_in_progress)
        tb_error($sformatf("host %0d went inactive without a cause", id));
      went_down++;

      // a line that the host owned, or was taking, may be poisoned for it
      if (!reset_in_progress)
        foreach (cache[line])
        if (cache[line].state == LINE_OWNER || cache[line].state == LINE_OWNER_INVALID ||
            cache[line].pending_op == OP_RDO || cache[line].pending_op == OP_RDS || cache[line].giving_up)
          edg_model_lost_line(id, line);
      if (!reset_in_progress) edg_model_host_down(id, cycle_now);
      clear_state();
      expect_down = 1'b0;
    endfunction

    function void take_response();
      int tag;
      int opcode;
      int error;
      tag = int'(vif.rsp_tag);
      opcode = int'(vif.rsp_opcode);
      error = int'(vif.rsp_error);
      if (pool_rsp_credits <= 0)
        tb_error($sformatf("host %0d got a response without a response credit", id));
      pool_rsp_credits--;
      load_class_seen[vif.rsp_load_class]++;
      if (vif.rsp_load_class == 2'd0 && !min_rate_set)
        tb_error($sformatf("host %0d without a min rate got load class 0 (below minimum)", id));
      edg_model_response(id, tag, opcode, vif.rsp_data, int'(vif.rsp_poison), error,
                         int'(vif.rsp_load_class), cycle_now);
      last_data   = vif.rsp_data;
      last_response_cycle = cycle_now;
      last_opcode = opcode;
      last_error  = error;
      last_poison = int'(vif.rsp_poison);
      if (!tag_busy[tag]) return;
      cache_response(tag, opcode, error, vif.rsp_data, vif.rsp_poison);
      tag_busy[tag] = 1'b0;
      outstanding--;
      answered++;
      if (opcode == 2) begin
        errors_seen++;
        if (!first_error_valid) begin
          first_error_valid = 1'b1;
          first_error_code  = error;
          first_error_tag   = tag;
        end
      end else if (measure) begin
        served_lines++;
        round_trip_sum += cycle_now - tag_sent[tag];
        if (tag_op[tag] == 0) begin
          latencies.push_back(int'(cycle_now - tag_sent[tag]));
          latency_channels.push_back(tag_channel[tag]);
        end
      end
    endfunction

    // outputs of the previous cycle, seen at the edge
    function void sample ();
      bit now_active;
      now_active = vif.active === 1'b1;
      if (cycle_now >= allowance_from) begin
        read_allowance  = next_read_allowance;
        write_allowance = next_write_allowance;
      end
      if (active && !now_active) begin
        if (expect_down) $display("host %0d: pool_host_active_o low in cycle %0d", id, cycle_now);
        go_down();
      end
      if (!active && now_active) begin
        clear_state();
        came_up++;
      end
      active = now_active;
      if (vif.rsp_valid === 1'b1) begin
        if (!active)
          tb_error($sformatf(
                   "host %0d got a response (opcode %0d tag %0d) while pool_host_active_o was low",
                   id,
                   vif.rsp_opcode,
                   vif.rsp_tag
                   ));
        else if (vif.rsp_opcode == 3'(RSP_SNP_INV) || vif.rsp_opcode == 3'(RSP_SNP_DATA)) take_snoop();
        else take_response();
      end
      if (vif.read_credit === 1'b1) begin
        if (!active) tb_error($sformatf("host %0d got a read credit while inactive", id));
        else if (held_read >= read_allowance)
          tb_error($sformatf(
                   "host %0d got a read credit beyond its allowance of %0d", id, read_allowance));
        held_read++;
        read_pulses++;
      end
      if (vif.write_credit === 1'b1) begin
        if (!active) tb_error($sformatf("host %0d got a write credit while inactive", id));
        else if (held_write >= write_allowance)
          tb_error($sformatf(
                   "host %0d got a write credit beyond its allowance of %0d", id, write_allowance));
        held_write++;
        write_pulses++;
      end
      if (measure) begin
        outstanding_sum += outstanding;
        measure_cycles++;
      end
    endfunction

    function void send(request_t request, int tag, int opcode);
      vif.req_valid  = 1'b1;
      vif.req_opcode = 4'(opcode);
      vif.req_tag    = 8'(tag);
      vif.req_line   = 36'(request.line);
      vif.req_mask   = request.op == 2 ? request.mask : '1;
      vif.req_data   = request.data;
      vif.req_poison = request.poison;
      vif.req_snoop_id = '0;
    endfunction

    function void send_request(request_t request);
      int tag;
      tag = free_tag();
      cache_send(request, tag);
      if (request.op >= OP_RDS) coherent_sent++;
      send(request, tag, request.op);
      tag_busy[tag] = 1'b1;
      tag_sent[tag] = cycle_now;
      last_request_cycle = cycle_now;
      if (log_sends) begin
        request_t logged;
        logged = request;
        logged.not_before = cycle_now;
        sent_log.push_back(logged);
      end
      tag_op[tag] = request.op;
      tag_channel[tag] = -1;
      if (measure) begin
        longint pool;
        pool = edg_model_pool_line(id, request.line);
        if (pool >= 0) tag_channel[tag] = edg_channel_of(pool);
      end
      outstanding++;
      sent++;
      if (read_credit_op(request.op)) held_read--;
      else held_write--;
      edg_model_request(id, tag, request.op, request.line, longint'(request.mask), request.data,
                        int'(request.poison), cycle_now);
    endfunction

    // a message that breaks the protocol once its condition holds
    function bit try_violation();
      request_t request;
      int       tag;
      request = random_request();
      request.op = 0;
      case (violation)
        VIOLATE_CREDIT: begin
          // a credit pulse of this cycle already counts at the pool
          if (held_read != 0 || vif.read_credit === 1'b1 || free_tag() < 0) return 1'b0;
          send(request, free_tag(), 0);
        end
        VIOLATE_OPCODE: begin
          if (held_read == 0 || held_write == 0 || free_tag() < 0) return 1'b0;
          // 7 and 10 to 15 are unknown, 3 to 6 and the answers are not
          tag = edg_rand_below(stream, 7);
          send(request, free_tag(), tag == 0 ? 7 : 9 + tag);
        end
        VIOLATE_TAG_BUSY: begin
          longint newest;
          if (held_read == 0 || outstanding == 0) return 1'b0;
          tag = -1;
          newest = -1;
          for (int t = 0; t < TAG_COUNT; t++)
          if (tag_busy[t] && tag_sent[t] > newest) begin
            newest = tag_sent[t];
            tag = t;
          end
          send(request, tag, 0);
        end
        VIOLATE_OUTSTANDING: begin
          if (held_read == 0 || outstanding < 128 || free_tag() < 0) return 1'b0;
          send(request, free_tag(), 0);
        end
        default: return 1'b0;
      endcase
      return 1'b1;
    endfunction

    function void drive();
      vif.req_valid = 1'b0;
      vif.rsp_credit = 1'b0;
      vif.link_up = link_up;
      if (poke && !active) begin
        send(random_request(), 0, 0);
        vif.rsp_credit = 1'b1;
        poke = 1'b0;
        return;
      end

      // a host that kept its old credits sends on them
      if (stale_cycles > 0 && !active) begin
        request_t request;
        request = random_request();
        send(request, stale_cycles, request.op);
        vif.rsp_credit = 1'b1;
        stale_cycles--;
        return;
      end
      // A reset asserted at this edge is not yet seen in active, and the model has already
      // forgotten the snoops that an answer now would name.
      if (!active || violation_sent || reset_in_progress) return;

      // response credits
      if (violation == VIOLATE_RSP_CREDIT) begin
        vif.rsp_credit = 1'b1;
        pool_rsp_credits++;
        if (pool_rsp_credits > 128) begin
          $display("host %0d breaks the protocol (%s) in cycle %0d", id, violation.name(),
                   cycle_now);
          violation_sent = 1'b1;
          expect_down = 1'b1;
          violation = VIOLATE_NONE;
        end
      end else if (pool_rsp_credits < rsp_credit_target &&
                   (rsp_credit_permille >= 1000 || edg_rand_below(
              stream, 1000
          ) < rsp_credit_permille)) begin
        vif.rsp_credit = 1'b1;
        pool_rsp_credits++;
      end

      // requests
      if (violation == VIOLATE_LINK_DOWN) begin
        $display("host %0d breaks the protocol (%s) in cycle %0d", id, violation.name(), cycle_now);
        link_up = 1'b0;
        vif.link_up = 1'b0;
        expect_down = 1'b1;
        violation_sent = 1'b1;
        violation = VIOLATE_NONE;
        return;
      end
      if (violation != VIOLATE_NONE && violation != VIOLATE_RSP_CREDIT && try_violation()) begin
        $display("host %0d breaks the protocol (%s) in cycle %0d", id, violation.name(), cycle_now);
        expect_down = 1'b1;
        violation_sent = 1'b1;
        violation = VIOLATE_NONE;
        return;
      end
      if (poke) begin
        send(random_request(), 0, 0);
        poke = 1'b0;
        return;
      end

      // answers go ahead of requests, the oldest due one each cycle
      foreach (answers[i])
      if (answers[i].due <= cycle_now) begin
        answer_t answer;
        answer = answers[i];
        answers.delete(i);
        send_answer(answer);
        return;
      end
      if (queue.size() != 0) begin
        if (queue[0].not_before <= cycle_now && can_send(queue[0].op)) begin
          if (queue[0].not_before != 0 && queue[0].not_before != cycle_now) late_sends++;
          send_request(queue.pop_front());
        end
        return;
      end
      if (!random_on) return;
      if (!have_next) begin
        if (send_permille < 1000 && edg_rand_below(stream, 1000) >= send_permille) return;
        if (coherent_permille != 0 && edg_rand_below(stream, 1000) < coherent_permille) begin
          if (!coherent_request(next_request)) return;
        end else next_request = random_request();
        have_next = 1'b1;
      end
      // a greedy host sends the other kind rather than wait for a credit
      if (!coherent_still_valid(next_request)) begin
        have_next = 1'b0;
        return;
      end
      if (greedy && next_request.op < OP_RDS && !can_send(next_request.op) &&
          can_send(next_request.op == 0 ? 1 : 0)) begin
        next_request.op   = next_request.op == 0 ? 1 : 0;
        next_request.mask = '1;
      end
      if (can_send(next_request.op)) begin
        send_request(next_request);
        have_next = 1'b0;
      end
    endfunction

    task run();
      vif.req_valid = 1'b0;
      vif.rsp_credit = 1'b0;
      vif.link_up = link_up;
      vif.req_opcode = '0;
      vif.req_tag = '0;
      vif.req_line = '0;
      vif.req_mask = '0;
      vif.req_data = '0;
      vif.req_poison = 1'b0;
      vif.req_snoop_id = '0;
      forever begin
        @(posedge vif.clk);
        sample ();
        @(negedge vif.clk);
        drive();
      end
    endtask

    // restart after a fatal cause
    function void rearm();
      violation_sent = 1'b0;
      violation = VIOLATE_NONE;
      link_up = 1'b1;
      rsp_credit_target = 128;
    endfunction

    function void start_measure();
      measure = 1'b1;
      answer_time_sum = 0;
      answer_time_most = 0;
      answer_times = 0;
      served_lines = 0;
      latencies.delete();
      latency_channels.delete();
      outstanding_sum = 0;
      round_trip_sum  = 0;
      measure_cycles  = 0;
    endfunction

    // channel -1 takes every read
    function int latency_percentile(int percent, int channel = -1);
      int sorted[$];
      int index;
      foreach (latencies[i])
      if (channel < 0 || latency_channels[i] == channel) sorted.push_back(latencies[i]);
      sorted.sort();
      if (sorted.size() == 0) return -1;
      index = (sorted.size() * percent + 99) / 100 - 1;
      if (index < 0) index = 0;
      return sorted[index];
    endfunction

    // requests seen at the port from a given cycle on, each with its response
    typedef struct {
      request_t   request;
      int         tag;
      longint     cycle;
      bit         answered;
      int         rsp_opcode;
      bit [511:0] rsp_data;
      bit         rsp_poison;
      int         rsp_error;
    } stream_entry_t;

    stream_entry_t recorded[$];
    int            record_generation;
    int            record_slot        [TAG_COUNT];
    int            reissue_generation;
    int            reissue_left;
    int            reissue_pause_at = -1;

    task record_stream(longint from);
      int generation;
      record_generation++;
      generation = record_generation;
      recorded.delete();
      foreach (record_slot[t]) record_slot[t] = -1;
      fork
        begin
          forever begin
            @(posedge vif.clk);
            if (generation != record_generation) break;
            if (cycle_now >= from) record_port();
          end
        end
      join_none
    endtask

    function void stop_recording();
      record_generation++;
    endfunction

    // a response frees its tag before a request of the same cycle takes it again
    function void record_port();
      int slot;
      // snoops and answers carry no tag
      if (vif.rsp_valid === 1'b1 && vif.active === 1'b1 && vif.rsp_opcode < 3'(RSP_SNP_INV)) begin
        slot = record_slot[vif.rsp_tag];
        if (slot >= 0) begin
          recorded[slot].answered   = 1'b1;
          recorded[slot].rsp_opcode = int'(vif.rsp_opcode);
          recorded[slot].rsp_data   = vif.rsp_data;
          recorded[slot].rsp_poison = vif.rsp_poison;
          recorded[slot].rsp_error  = int'(vif.rsp_error);
          record_slot[vif.rsp_tag]  = -1;
        end
      end
      if (vif.req_valid === 1'b1 && vif.req_opcode < 4'(OP_SNP_ACK)) begin
        stream_entry_t entry;
        entry.request.op         = int'(vif.req_opcode);
        entry.request.line       = longint'(vif.req_line);
        entry.request.mask       = vif.req_mask;
        entry.request.data       = vif.req_data;
        entry.request.poison     = vif.req_poison;
        entry.request.not_before = 0;
        entry.tag                = int'(vif.req_tag);
        entry.cycle              = cycle_now;
        entry.answered           = 1'b0;
        record_slot[vif.req_tag] = recorded.size();
        recorded.push_back(entry);
      end
    endfunction

    function void recorded_requests(output request_t requests[$], input longint from = 0,
                                    input longint end_cycle = -1);
      requests.delete();
      foreach (recorded[i])
      if (recorded[i].cycle >= from && (end_cycle < 0 || recorded[i].cycle < end_cycle))
        requests.push_back(recorded[i].request);
    endfunction

    // send requests again in order, each after a random gap, with new response-credit timing
    task reissue(request_t requests[$], int gap_permille, int gap_most,
                 int credit_permille, int credit_target);
      int generation;
      reissue_generation++;
      generation          = reissue_generation;
      reissue_left        = requests.size();
      rsp_credit_permille = credit_permille;
      rsp_credit_target   = credit_target;
      fork
        reissue_run(requests, generation, gap_permille, gap_most);
      join_none
    endtask

    task reissue_run(request_t requests[$], int generation, int gap_permille, int gap_most);
      foreach (requests[i]) begin
        while (queue.size() != 0 || (reissue_pause_at >= 0 && i >= reissue_pause_at) ||
               coherent_line_busy(requests[i].line)) begin
          @(posedge vif.clk);
          if (generation != reissue_generation) return;
        end
        if (gap_most > 0 && edg_rand_below(stream, 1000) < gap_permille) begin
          repeat (1 + edg_rand_below(stream, gap_most)) @(posedge vif.clk);
          if (generation != reissue_generation) return;
        end
        queue.push_back(requests[i]);
        reissue_left--;
      end
    endtask

    // a coherent step left only once the host's earlier step on the line had its response and
    // no snoop of the line was waiting, so a replayed step must wait for the same
    function bit coherent_line_busy(longint line);
      cache_line_t entry;
      if (!is_coherent_line(line)) return 1'b0;
      entry = cache_get(line);
      return entry.pending_op >= 0 || entry.giving_up || entry.snooped;
    endfunction

    function void stop_reissue();
      reissue_generation++;
      reissue_left = 0;
    endfunction

    function bit reissue_done();
      return reissue_left == 0 && queue.size() == 0;
    endfunction
  endclass

endpackage
