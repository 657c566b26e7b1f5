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
  import "DPI-C" function void edg_share_solve(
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

    function new(int id, virtual edg_host_if vif, int channel_bits);
      this.id = id;
      this.vif = vif;
      read_allowance = reset_read_allowance();
      write_allowance = reset_write_allowance();
      next_read_allowance = read_allowance;
      next_write_allowance = write_allowance;
      this.stream = id;
      this.channel_bits = channel_bits;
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
      if (op == 0) return held_read > 0;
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
      last_opcode = opcode;
      last_error  = error;
      last_poison = int'(vif.rsp_poison);
      if (!tag_busy[tag]) return;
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
      vif.req_opcode = 3'(opcode);
      vif.req_tag    = 8'(tag);
      vif.req_line   = 36'(request.line);
      vif.req_mask   = request.op == 2 ? request.mask : '1;
      vif.req_data   = request.data;
      vif.req_poison = request.poison;
    endfunction

    function void send_request(request_t request);
      int tag;
      tag = free_tag();
      send(request, tag, request.op);
      tag_busy[tag] = 1'b1;
      tag_sent[tag] = cycle_now;
      tag_op[tag] = request.op;
      tag_channel[tag] = -1;
      if (measure) begin
        longint pool;
        pool = edg_model_pool_line(id, request.line);
        if (pool >= 0) tag_channel[tag] = edg_channel_of(pool);
      end
      outstanding++;
      sent++;
      if (request.op == 0) held_read--;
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
          send(request, free_tag(), 3 + edg_rand_below(stream, 5));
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
      if (!active || violation_sent) return;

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
        next_request = random_request();
        have_next = 1'b1;
      end
      // a greedy host sends the other kind rather than wait for a credit
      if (greedy && !can_send(next_request.op) && can_send(next_request.op == 0 ? 1 : 0)) begin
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
      if (vif.rsp_valid === 1'b1 && vif.active === 1'b1) begin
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
      if (vif.req_valid === 1'b1) begin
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
        while (queue.size() != 0 || (reissue_pause_at >= 0 && i >= reissue_pause_at)) begin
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

    function void stop_reissue();
      reissue_generation++;
      reissue_left = 0;
    endfunction

    function bit reissue_done();
      return reissue_left == 0 && queue.size() == 0;
    endfunction
  endclass

endpackage
