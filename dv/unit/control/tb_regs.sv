module tb_regs;
  import edg_pkg::*;

  localparam int unsigned BUILDS = 4;
  localparam int unsigned RANDOM_ACCESSES = 6000;

  // large, small and formal builds, and the large build without the filter, each with a
  // register block of its own
  function automatic int unsigned build_hosts(input int unsigned build);
    case (build)
      0, 3: return 8;
      1: return 2;
      default: return 2;
    endcase
  endfunction

  function automatic int unsigned build_channels(input int unsigned build);
    case (build)
      0, 3: return 4;
      1: return 1;
      default: return 2;
    endcase
  endfunction

  function automatic int unsigned build_trackers(input int unsigned build);
    case (build)
      0, 3: return 192;
      1: return 64;
      default: return 4;
    endcase
  endfunction

  function automatic int unsigned build_records(input int unsigned build);
    case (build)
      0, 3: return 8192;
      1: return 2048;
      default: return 512;
    endcase
  endfunction

  function automatic bit build_coherent(input int unsigned build);
    return build != 3;
  endfunction

  // BUILD, INFLIGHT_LIMIT, TRACKER and EVICT_RESERVE reset values as the register tables list them
  function automatic logic [31:0] build_listed(input int unsigned build);
    case (build)
      0: return 32'h2002_C048;
      1: return 32'h0802_4012;
      2: return 32'h0202_0422;
      default: return 32'h2000_C048;
    endcase
  endfunction

  function automatic logic [31:0] inflight_limit_listed(input int unsigned build);
    case (build)
      0, 3: return 32'd192;
      1: return 32'd64;
      default: return 32'd4;
    endcase
  endfunction

  function automatic logic [31:0] tracker_listed(input int unsigned build);
    case (build)
      0, 3: return 32'h00C0_0001;
      1: return 32'h0040_0001;
      default: return 32'h0004_0001;
    endcase
  endfunction

  function automatic logic [31:0] evict_reserve_listed(input int unsigned build);
    case (build)
      0: return 32'd16;
      1: return 32'd4;
      default: return 32'd1;
    endcase
  endfunction

  logic clk = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic [BUILDS-1:0] build_done = '0;
  int                build_errors    [BUILDS];

  for (genvar b = 0; b < BUILDS; b++) begin : g_build
    localparam int unsigned NUM_HOSTS = build_hosts(b);
    localparam int unsigned NUM_CHANNELS = build_channels(b);
    localparam int unsigned TRACKERS = build_trackers(b);
    localparam int unsigned LOG_RECORDS = build_records(b);
    localparam bit COHERENT = build_coherent(b);
    localparam int EVICT_RESERVE_RESET_RULE =
        ((2 * NUM_HOSTS < TRACKERS / 8) ? 2 * NUM_HOSTS : TRACKERS / 8) > 1 ?
        ((2 * NUM_HOSTS < TRACKERS / 8) ? 2 * NUM_HOSTS : TRACKERS / 8) : 1;
    localparam int RESERVE_RESET_VALUE = 1;
    localparam int INFLIGHT_LIMIT_RESET_VALUE = TRACKERS;
    localparam int CHANNEL_END = 'h400 + 'h40 * int'(NUM_CHANNELS);
    localparam int FILTER_END = 'h600 + 'h40 * int'(NUM_CHANNELS);
    localparam int SWEEP_END = 'h800;

    logic rst_n = 1'b1;

    // a falling edge at the start resets every flop before the first clock
    initial #1 rst_n = 1'b0;

    logic                                            psel;
    logic                                            penable;
    logic                                            pwrite;
    logic            [  APB_ADDR_W-1:0]              paddr;
    logic            [  APB_DATA_W-1:0]              pwdata;
    logic            [APB_DATA_W/8-1:0]              pstrb;
    logic            [  APB_DATA_W-1:0]              prdata;
    logic                                            pready;
    logic                                            pslverr;
    config_t                                         config_out;
    logic            [   NUM_HOSTS-1:0]              restart;
    logic                                            command_valid;
    extent_command_t                                 command;
    logic            [      TIME_W-1:0]              time_base;
    trace_config_t                                   trace_config;
    trace_command_t                                  trace_command;
    logic            [   TIMEOUT_W-1:0]              replay_timeout;
    logic            [NUM_CHANNELS-1:0][COUNT_W-1:0] replay_length;
    trace_status_t                                   trace_status;
    logic                                            trace_stopped;
    trace_counters_t [NUM_CHANNELS-1:0]              trace_counters;
    logic            [NUM_CHANNELS-1:0]              failed_reads;
    replay_status_t                                  replay_status;
    divergence_t                                     divergence;
    logic                                            replay_diverged;
    logic                                            replay_done;
    extent_state_t                                   extent_state;
    logic                                            extent_done;
    logic                                            init_done;
    host_state_t     [   NUM_HOSTS-1:0]              host_state;
    logic            [   NUM_HOSTS-1:0]              request;
    host_event_t     [   NUM_HOSTS-1:0]              host_events;
    channel_event_t  [NUM_CHANNELS-1:0]              channel_events;
    walk_status_t    [NUM_CHANNELS-1:0]              walk_status;
    filter_event_t   [NUM_CHANNELS-1:0]              filter_events;
    logic            [NUM_CHANNELS-1:0][HOST_ID_W:0] snoops_sent;
    coherent_event_t [NUM_CHANNELS-1:0]              coherent_events;
    logic                                            irq;

    edg_regs #(
        .NUM_HOSTS   (NUM_HOSTS),
        .NUM_CHANNELS(NUM_CHANNELS),
        .TRACKERS    (TRACKERS),
        .LOG_RECORDS (LOG_RECORDS),
        .COHERENT    (COHERENT)
    ) dut (
        .clk                        (clk),
        .rst_n                      (rst_n),
        .apb_psel_i                 (psel),
        .apb_penable_i              (penable),
        .apb_pwrite_i               (pwrite),
        .apb_paddr_i                (paddr),
        .apb_pwdata_i               (pwdata),
        .apb_pstrb_i                (pstrb),
        .apb_pprot_i                (3'b000),
        .apb_prdata_o               (prdata),
        .apb_pready_o               (pready),
        .apb_pslverr_o              (pslverr),
        .regs_config_o              (config_out),
        .regs_ingress_restart_o     (restart),
        .regs_extent_command_valid_o(command_valid),
        .regs_extent_command_o      (command),
        .regs_time_o                (time_base),
        .regs_trace_config_o        (trace_config),
        .regs_trace_command_o       (trace_command),
        .regs_replay_timeout_o      (replay_timeout),
        .regs_replay_length_o       (replay_length),
        .trace_regs_status_i        (trace_status),
        .trace_regs_stopped_i       (trace_stopped),
        .log_regs_counters_i        (trace_counters),
        .log_regs_failed_read_i     (failed_reads),
        .replay_regs_status_i       (replay_status),
        .replay_regs_divergence_i   (divergence),
        .replay_regs_diverged_i     (replay_diverged),
        .replay_regs_done_i         (replay_done),
        .extent_regs_state_i        (extent_state),
        .extent_regs_done_i         (extent_done),
        .extent_init_done_i         (init_done),
        .ingress_regs_state_i       (host_state),
        .ingress_regs_request_i     (request),
        .response_regs_event_i      (host_events),
        .tracker_regs_event_i       (channel_events),
        .filter_regs_walk_status_i  (walk_status),
        .filter_regs_event_i        (filter_events),
        .response_regs_snoops_i     (snoops_sent),
        .tracker_regs_coherent_i    (coherent_events),
        .pool_irq_o                 (irq)
    );

    // register reference, from the register map
    typedef enum {
      KIND_NONE,
      KIND_CONST,
      KIND_RW,
      KIND_SHADOW,
      KIND_WO,
      KIND_OTHER
    } kind_e;

    typedef struct {
      kind_e       kind;
      logic [31:0] mask;
      logic [31:0] reset;
    } reg_info_t;

    logic [31:0] pending_model[int];
    logic [31:0] active_model[int];
    logic [IRQ_W-1:0] irq_status_model;
    logic [31:0] host_counts[NUM_HOSTS][3];
    logic [31:0] channel_counts[NUM_CHANNELS][5];
    logic [31:0] filter_counts[NUM_CHANNELS][7];
    logic [31:0] error_log_model[NUM_HOSTS];
    logic [31:0] snoop_timeouts_model;

    // command pulses the block must show in the current cycle, and their totals
    logic [3:0] command_expected;
    int command_pulses_expected;
    int command_pulses_seen;

    int errors;
    int accesses;

    task automatic fail(input string message);
      errors++;
      $error("build %0d, cycle %0d: %s", b, cycle, message);
    endtask

    function automatic logic [31:0] build_value();
      return (32'(LOG_RECORDS / 16) << 20) | (32'(COHERENT) << 17) | (32'(TRACKERS) << 8)
           | (32'(NUM_CHANNELS) << 4) | 32'(NUM_HOSTS);
    endfunction

    function automatic logic [31:0] log_reserve_reset();
      return ((TRACKERS * 11 / 64) > 1) ? 32'(TRACKERS * 11 / 64) : 32'd1;
    endfunction

    function automatic logic [31:0] host_bits();
      return (32'd1 << NUM_HOSTS) - 1;
    endfunction

    function automatic reg_info_t info(input int address);
      reg_info_t r;
      int        offset;
      r = '{kind: KIND_NONE, mask: '0, reset: '0};
      if ((address % 4) != 0) return r;
      if (address < 'h100) begin
        case (address)
          'h000: r = '{KIND_CONST, '0, ID_VALUE};
          'h004: r = '{KIND_CONST, '0, build_value()};
          'h008: r = '{KIND_WO, '0, '0};
          'h00C: r = '{KIND_OTHER, '0, '0};
          'h010: r = '{KIND_OTHER, '0, '0};
          'h014: r = '{KIND_RW, 32'h7F, '0};
          'h018: r = '{KIND_SHADOW, 32'h1FF, 32'(INFLIGHT_LIMIT_RESET_VALUE)};
          'h01C: r = '{KIND_SHADOW, 32'hF_FFFF, 32'h1_0000};
          'h020: r = '{KIND_SHADOW, 32'hFFF, '0};
          'h024: r = '{KIND_OTHER, '0, '0};
          'h028: r = '{KIND_OTHER, '0, '0};
          'h040: r = '{KIND_RW, host_bits(), '0};
          'h044: r = '{KIND_RW, 32'h7FFF_0FFF, '0};
          'h048: r = '{KIND_WO, '0, '0};
          'h04C: r = '{KIND_OTHER, '0, '0};
          'h050: if (COHERENT) r = '{KIND_SHADOW, 32'hF_FFFF, 32'h1_0000};
          'h054: if (COHERENT) r = '{KIND_SHADOW, 32'h1FF, evict_reserve_listed(b)};
          'h058: if (COHERENT) r = '{KIND_OTHER, '0, '0};
          'h05C: if (COHERENT) r = '{KIND_OTHER, '0, '0};
          'h080: r = '{KIND_RW, 32'h74, '0};
          'h084: r = '{KIND_OTHER, '0, '0};
          'h088: r = '{KIND_RW, host_bits(), '0};
          'h090: r = '{KIND_RW, 32'hFFFF_FFFF, '0};
          'h094: r = '{KIND_RW, 32'hF, '0};
          'h098: r = '{KIND_RW, 32'hFFFF_FFFF, '0};
          'h09C: r = '{KIND_RW, 32'hF, '0};
          'h0A0: r = '{KIND_RW, 32'hFFFF_FFFF, '0};
          'h0A4: r = '{KIND_RW, 32'hFFFF, '0};
          'h0A8: r = '{KIND_RW, 32'hFFFF_FFFF, '0};
          'h0AC: r = '{KIND_RW, 32'hFFFF, '0};
          'h0B0: r = '{KIND_RW, 32'hFFFF_FFFF, '0};
          'h0B4: r = '{KIND_RW, 32'hFFF, 32'(LOG_RECORDS / 8)};
          'h0B8: r = '{KIND_SHADOW, 32'hFF, 32'd1};
          'h0BC: r = '{KIND_SHADOW, 32'h1FF, log_reserve_reset()};
          'h0C0: r = '{KIND_WO, '0, '0};
          'h0C4: r = '{KIND_OTHER, '0, '0};
          'h0C8: r = '{KIND_RW, 32'hF_FFFF, 32'h1_0000};
          'h0D0, 'h0D4, 'h0D8, 'h0DC: r = '{KIND_OTHER, '0, '0};
          default: ;
        endcase
        return r;
      end
      if ((address >= 'h100) && (address < 'h100 + 'h40 * int'(NUM_HOSTS))) begin
        offset = (address - 'h100) % 'h40;
        case (offset)
          'h00: r = '{KIND_WO, '0, '0};
          'h04: r = '{KIND_SHADOW, 32'hFF, 32'd1};
          'h08: r = '{KIND_SHADOW, 32'hF_FFFF, 32'h1_0000};
          'h0C: r = '{KIND_SHADOW, 32'hFFFF, 32'd64};
          'h10: r = '{KIND_SHADOW, 32'hFFFF, 32'd16};
          'h14:
          r = '{
              KIND_SHADOW,
              32'h01FF_01FF,
              (32'(TRACKERS) << 16) | 32'(RESERVE_RESET_VALUE)
          };
          'h18: r = '{KIND_SHADOW, 32'h1F1F, 32'h1010};
          'h1C, 'h30, 'h34, 'h38, 'h3C: r = '{KIND_OTHER, '0, '0};
          default: begin
            if ((offset >= 'h20) && (offset < 'h20 + 4 * int'(NUM_CHANNELS))) begin
              r = '{KIND_SHADOW, 32'hF_FFFF, '0};
            end
          end
        endcase
        return r;
      end
      if ((address >= 'h400) && (address < CHANNEL_END)) begin
        offset = (address - 'h400) % 'h40;
        if (offset == 'h1C) r = '{KIND_RW, 32'hFFFF_FFFF, '0};
        else if (offset <= 'h28) r = '{KIND_OTHER, '0, '0};
      end
      if (COHERENT && (address >= 'h600) && (address < FILTER_END)) begin
        offset = (address - 'h600) % 'h40;
        if (offset <= 'h18) r = '{KIND_OTHER, '0, '0};
      end
      return r;
    endfunction

    function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
      logic [31:0] mask;
      for (int i = 0; i < 4; i++) mask[8*i+:8] = {8{strobe[i]}};
      return mask;
    endfunction

    // the divergence record as the bit table of the replay section places its fields
    function automatic logic [127:0] divergence_bits();
      logic [127:0] bits;
      bits          = '0;
      bits[2:0]     = 3'(divergence.kind);
      bits[5:3]     = 3'(divergence.cause);
      bits[7:6]     = divergence.channel;
      bits[10:8]    = divergence.host;
      bits[13:11]   = divergence.expected_opcode;
      bits[16:14]   = divergence.observed_opcode;
      bits[17]      = divergence.observed_valid;
      bits[23:18]   = divergence.reserved_low;
      bits[47:24]   = divergence.seq;
      bits[83:48]   = divergence.expected_line;
      bits[119:84]  = divergence.observed_line;
      bits[127:120] = divergence.reserved_high;
      return bits;
    endfunction

    // value a read must return; time registers are checked on their own
    function automatic logic [31:0] expected_read(input int address);
      reg_info_t r;
      int        block;
      int        offset;
      r = info(address);
      case (r.kind)
        KIND_CONST: return r.reset;
        KIND_RW, KIND_SHADOW: return pending_model[address];
        KIND_WO, KIND_NONE: return '0;
        default: ;
      endcase
      case (address)
        'h00C: begin
          logic [7:0] fatal;
          fatal = '0;
          for (int h = 0; h < NUM_HOSTS; h++) fatal[h] = host_state[h].fatal;
          return {16'd0, fatal, 6'd0, extent_state.busy, init_done};
        end
        'h010: return 32'(irq_status_model);
        'h058: begin
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            if (walk_status[c].busy) begin
              return {
                25'd0,
                (walk_status[c].reason == WALK_FATAL) ? walk_status[c].host : 3'd0,
                3'(walk_status[c].reason),
                1'b1
              };
            end
          end
          return '0;
        end
        'h04C: return {25'd0, extent_state.status, 2'd0, extent_state.done, extent_state.busy};
        'h05C: return snoop_timeouts_model;
        'h084: begin
          return {
            22'd0,
            trace_status.damaged,
            trace_status.lost,
            1'b0,
            trace_status.stop_cause,
            trace_status.refused,
            trace_status.stopped,
            trace_status.capturing,
            trace_status.armed
          };
        end
        'h0C4: begin
          return {
            28'd0,
            replay_status.refused,
            replay_status.done,
            replay_status.diverged,
            replay_status.active
          };
        end
        'h0D0, 'h0D4, 'h0D8, 'h0DC: return divergence_bits() >> (8 * (address - 'h0D0));
        default: ;
      endcase
      if ((address >= 'h100) && (address < 'h400)) begin
        block  = (address - 'h100) / 'h40;
        offset = (address - 'h100) % 'h40;
        case (offset)
          'h1C:
          return {
            15'd0,
            host_state[block].outstanding,
            host_state[block].cause,
            1'b0,
            COHERENT && host_state[block].clearing,
            host_state[block].active,
            host_state[block].fatal
          };
          'h30: return error_log_model[block];
          'h34: return host_counts[block][0];
          'h38: return host_counts[block][1];
          'h3C: return host_counts[block][2];
          default: return 'x;
        endcase
      end
      if (address >= 'h600) begin
        block  = (address - 'h600) / 'h40;
        offset = (address - 'h600) % 'h40;
        return filter_counts[block][offset/4];
      end
      block  = (address - 'h400) / 'h40;
      offset = (address - 'h400) % 'h40;
      case (offset)
        'h14: return trace_counters[block].records;
        'h18: return trace_counters[block].dropped;
        'h20: return trace_counters[block].spilled;
        'h24: return trace_counters[block].damage.line[31:0];
        'h28:
        return {
          trace_counters[block].damage.valid, 27'd0, trace_counters[block].damage.line[35:32]
        };
        default: return channel_counts[block][offset/4];
      endcase
    endfunction

    function automatic int random_address();
      case ($urandom_range(
          11
      ))
        0: return 32'($urandom_range('h7F)) & ~3;
        1: return 32'($urandom_range('hFFFF));
        2: return 'h400 + 32'($urandom_range('h13F));
        3: return 32'($urandom_range('h0C, 'h20)) & ~3;
        4, 5: return 32'($urandom_range('h80, 'hFF)) & ~(($urandom_range(7) == 0) ? 0 : 3);
        6: return 'h400 + 'h40 * 32'($urandom_range(NUM_CHANNELS - 1)) + 'h1C;
        7: return 'h600 + 32'($urandom_range('h1FF)) & ~(($urandom_range(7) == 0) ? 0 : 3);
        8: return 32'($urandom_range('h4C, 'h5C)) & ~3;
        default: return 'h100 + 32'($urandom_range('h3FF)) & ~(($urandom_range(7) == 0) ? 0 : 3);
      endcase
    endfunction

    // commands a write must pulse, as {replay_abort, replay_start, stop, arm}
    function automatic logic [3:0] command_of(input logic write, input int address,
                                              input logic [31:0] data, input logic [3:0] strobe);
      if (!write || !strobe[0]) return '0;
      if (address == 'h080) return {2'b00, data[1], data[0]};
      if (address == 'h0C0) return {data[1], data[0], 2'b00};
      return '0;
    endfunction

    // every cycle: the pulses due now, and none otherwise
    always @(negedge clk) begin
      logic [3:0] seen;
      seen = {
        trace_command.replay_abort,
        trace_command.replay_start,
        trace_command.stop,
        trace_command.arm
      };
      if (rst_n) begin
        if (seen !== command_expected) begin
          fail($sformatf(
               "commands %b, expected %b (abort, start, stop, arm)", seen, command_expected));
        end
        command_pulses_seen += $countones(seen);
      end
      command_expected = '0;
    end

    // apb transfer, setup then access
    task automatic apb(input logic write, input int address, input logic [31:0] data,
                       input logic [3:0] strobe, output logic [31:0] read_data, output logic error);
      @(negedge clk);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = write;
      paddr   = APB_ADDR_W'(address);
      pwdata  = data;
      pstrb   = strobe;
      @(negedge clk);
      penable = 1'b1;
      #1;
      if (!pready) fail("pready low in the access phase");
      read_data = prdata;
      error     = pslverr;
      @(posedge clk);
      #1;
      psel             = 1'b0;
      penable          = 1'b0;
      command_expected = command_of(write, address, data, strobe);
      command_pulses_expected += $countones(command_expected);
      accesses++;
    endtask

    task automatic write_model(input int address, input logic [31:0] data,
                               input logic [3:0] strobe);
      reg_info_t r;
      logic [31:0] mask;
      r    = info(address);
      mask = strobe_mask(strobe) & r.mask;
      if ((r.kind == KIND_RW) || (r.kind == KIND_SHADOW)) begin
        pending_model[address] = (pending_model[address] & ~mask) | (data & mask);
      end
      if ((address == 'h008) && strobe[0] && data[0]) begin
        foreach (pending_model[a]) begin
          if (info(a).kind == KIND_SHADOW) active_model[a] = pending_model[a];
        end
      end
      if (address == 'h010) begin
        irq_status_model &= ~(data[IRQ_W-1:0] & strobe_mask(strobe) [IRQ_W-1:0]);
      end
      if ((address >= 'h100) && (address < 'h100 + 'h40 * int'(NUM_HOSTS))
          && (((address - 'h100) % 'h40) == 'h30)) begin
        error_log_model[(address-'h100)/'h40] = '0;
      end
    endtask

    task automatic check_access(input logic write, input int address, input logic [31:0] data,
                                input logic [3:0] strobe);
      logic      [31:0] seen;
      logic      [31:0] expected;
      logic             error;
      reg_info_t        r;
      r        = info(address);
      expected = expected_read(address);
      apb(write, address, data, strobe, seen, error);
      if (error != (r.kind == KIND_NONE)) begin
        fail($sformatf("address %h: pslverr %0d, expected %0d", address, error, r.kind == KIND_NONE
             ));
      end
      if (!write && (address != 'h024) && (address != 'h028) && (seen !== expected)) begin
        fail($sformatf("address %h: read %h, expected %h", address, seen, expected));
      end
      if (write) write_model(address, data, strobe);
    endtask

    // a credit allowance applies as 1 when written 0 and as 16 when written above 16
    function automatic logic [CREDIT_W-1:0] allowance_model(input int written);
      written = written & 'h1F;
      if (written == 0) return CREDIT_W'(1);
      if (written > 16) return CREDIT_W'(16);
      return CREDIT_W'(written);
    endfunction

    // the configuration output against the active copies
    function automatic host_config_t host_model(input int host);
      host_config_t value;
      int           base;
      base                  = 'h100 + 'h40 * host;
      value                 = '0;
      value.weight          = WEIGHT_W'(active_model[base+'h04]);
      value.max_rate        = RATE_W'(active_model[base+'h08]);
      value.max_depth       = DEPTH_W'(active_model[base+'h0C]);
      value.min_depth       = DEPTH_W'(active_model[base+'h10]);
      value.tracker_reserve = TRACKER_COUNT_W'(active_model[base+'h14]);
      value.tracker_cap     = TRACKER_COUNT_W'(active_model[base+'h14] >> 16);
      value.read_credits    = allowance_model(int'(active_model[base+'h18]));
      value.write_credits   = allowance_model(int'(active_model[base+'h18] >> 8));
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        value.min_rate[c] = RATE_W'(active_model[base+'h20+4*c]);
      end
      return value;
    endfunction

    function automatic host_config_t host_reset();
      host_config_t value;
      value                 = '0;
      value.weight          = 8'd1;
      value.max_rate        = 20'h1_0000;
      value.max_depth       = 16'd64;
      value.min_depth       = 16'd16;
      value.tracker_reserve = TRACKER_COUNT_W'(RESERVE_RESET_VALUE);
      value.tracker_cap     = TRACKER_COUNT_W'(TRACKERS);
      value.read_credits    = CREDIT_W'(16);
      value.write_credits   = CREDIT_W'(16);
      return value;
    endfunction

    // trace fields as written, not shadowed
    function automatic trace_config_t trace_model();
      trace_config_t value;
      value                = '0;
      value.best_effort    = pending_model['h080][2];
      value.host_trigger   = pending_model['h080][4];
      value.range_trigger  = pending_model['h080][5];
      value.window_trigger = pending_model['h080][6];
      value.host_mask      = MAX_HOSTS'(pending_model['h088]);
      value.range_base     = {pending_model['h094][3:0], pending_model['h090]};
      value.range_limit    = {pending_model['h09C][3:0], pending_model['h098]};
      value.window_start   = {pending_model['h0A4][15:0], pending_model['h0A0]};
      value.window_end     = {pending_model['h0AC][15:0], pending_model['h0A8]};
      value.record_limit   = pending_model['h0B0];
      value.urgent         = URGENT_W'(pending_model['h0B4]);
      return value;
    endfunction

    task automatic check_config();
      for (int h = 0; h < MAX_HOSTS; h++) begin
        host_config_t expected;
        expected = (h < NUM_HOSTS) ? host_model(h) : host_reset();
        if (config_out.host[h] !== expected) begin
          fail($sformatf("host %0d configuration %h, expected %h", h, config_out.host[h], expected
               ));
        end
      end
      if ((config_out.inflight_limit !== INFLIGHT_W'(active_model['h018]))
          || (config_out.rsp_timeout !== TIMEOUT_W'(active_model['h01C]))
          || (config_out.trace_base !== POOL_EXTENT_W'(active_model['h020]))
          || (config_out.log_weight !== WEIGHT_W'(active_model['h0B8]))
          || (config_out.log_reserve !== TRACKER_COUNT_W'(active_model['h0BC]))) begin
        fail("global configuration differs from the committed values");
      end
      if (COHERENT && ((config_out.snoop_timeout !== TIMEOUT_W'(active_model['h050]))
          || (config_out.evict_reserve !== TRACKER_COUNT_W'(active_model['h054])))) begin
        fail($sformatf(
             "snoop timeout %h and eviction reserve %h, expected %h and %h",
             config_out.snoop_timeout,
             config_out.evict_reserve,
             active_model['h050],
             active_model['h054]
             ));
      end
      if (!COHERENT && ((config_out.snoop_timeout !== TIMEOUT_W'(20'h1_0000))
          || (config_out.evict_reserve !== TRACKER_COUNT_W'(16)))) begin
        fail("snoop timeout or eviction reserve left its reset value without the filter");
      end
      if (trace_config !== trace_model()) begin
        fail($sformatf("trace configuration %h, expected %h", trace_config, trace_model()));
      end
      if (replay_timeout !== TIMEOUT_W'(pending_model['h0C8])) begin
        fail($sformatf("replay timeout %h, expected %h", replay_timeout, pending_model['h0C8]));
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (replay_length[c] !== pending_model['h400+'h40*c+'h1C]) begin
          fail($sformatf(
               "channel %0d replay length %h, expected %h",
               c,
               replay_length[c],
               pending_model['h400+'h40*c+'h1C]
               ));
        end
      end
    endtask

    task automatic reset_model();
      for (int a = 0; a < SWEEP_END; a += 4) begin
        reg_info_t r;
        r = info(a);
        if ((r.kind == KIND_RW) || (r.kind == KIND_SHADOW)) begin
          pending_model[a] = r.reset;
          active_model[a]  = r.reset;
        end
      end
      irq_status_model = '0;
      snoop_timeouts_model = '0;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        for (int i = 0; i < 3; i++) host_counts[h][i] = '0;
        error_log_model[h] = '0;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int i = 0; i < 5; i++) channel_counts[c][i] = '0;
        for (int i = 0; i < 7; i++) filter_counts[c][i] = '0;
      end
    endtask

    task automatic quiet_inputs();
      extent_state    = '0;
      extent_done     = 1'b0;
      init_done       = 1'b0;
      host_state      = '0;
      request         = '0;
      host_events     = '0;
      channel_events  = '0;
      walk_status     = '0;
      filter_events   = '0;
      snoops_sent     = '0;
      coherent_events = '0;
      trace_status    = '0;
      trace_stopped   = 1'b0;
      trace_counters  = '0;
      failed_reads    = '0;
      replay_status   = '0;
      divergence      = '0;
      replay_diverged = 1'b0;
      replay_done     = 1'b0;
      psel            = 1'b0;
      penable         = 1'b0;
      pwrite          = 1'b0;
      paddr           = '0;
      pwdata          = '0;
      pstrb           = '0;
    endtask

    // status of the capture and replay units, held steady across an access
    task automatic randomize_status();
      trace_status = trace_status_t'($bits(trace_status_t)'($urandom));
      replay_status = replay_status_t'($bits(replay_status_t)'($urandom));
      divergence = divergence_t'({$urandom, $urandom, $urandom, $urandom});
      for (int h = 0; h < NUM_HOSTS; h++) host_state[h].clearing = 1'($urandom);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        walk_status[c].busy   = ($urandom_range(2) == 0);
        walk_status[c].reason = walk_reason_e'($urandom_range(4));
        walk_status[c].host   = HOST_ID_W'($urandom);
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        trace_counters[c] = trace_counters_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
      end
    endtask

    // one-cycle events of the capture and replay units
    task automatic pulse_trace_events(input logic [2:0] events);
      @(negedge clk);
      {replay_done, replay_diverged, trace_stopped} = events;
      irq_status_model |= IRQ_W'(events) << IRQ_TRACE_STOPPED;
      @(negedge clk);
      {replay_done, replay_diverged, trace_stopped} = '0;
    endtask

    // hosts made fatal in the cycle after the next falling edge, cause 10 counted once each
    task automatic make_fatal(input logic [7:0] hosts, input fatal_e cause);
      @(negedge clk);
      set_fatal(hosts, cause);
    endtask

    function automatic void set_fatal(input logic [7:0] hosts, input fatal_e cause);
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (hosts[h] && !host_state[h].fatal) begin
          host_state[h].fatal = 1'b1;
          host_state[h].cause = cause;
          irq_status_model[IRQ_HOST_FATAL] = 1'b1;
          if (cause == FATAL_SNOOP_TIMEOUT) snoop_timeouts_model++;
        end
      end
    endfunction

    function automatic void set_restarted(input logic [7:0] hosts);
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (hosts[h]) begin
          host_state[h].fatal = 1'b0;
          host_state[h].cause = FATAL_NONE;
        end
      end
    endfunction

    task automatic restart_hosts(input logic [7:0] hosts);
      @(negedge clk);
      set_restarted(hosts);
    endtask

    // the count read at 0x05C against a value the test states
    task automatic expect_snoop_timeouts(input logic [31:0] value);
      if (snoop_timeouts_model !== value) begin
        fail($sformatf("snoop timeout model %h, test expects %h", snoop_timeouts_model, value));
      end
      check_access(1'b0, 'h05C, '0, '0);
    endtask

    // back-door load of the count and of the checker's model, for the wrap
    event        preload_request;
    logic [31:0] preload_value;

    if (COHERENT) begin : g_preload
      always @(preload_request) begin
        $assertoff(0, dut.u_regs_sva, dut.g_filter.u_filter.u_regs_filter_sva);
        force dut.g_filter.u_filter.u_snoop_timeouts.count_q = preload_value;
        force dut.u_regs_sva.snoop_timeouts_model_q = preload_value;
        @(posedge clk);
        #1;
        release dut.g_filter.u_filter.u_snoop_timeouts.count_q;
        release dut.u_regs_sva.snoop_timeouts_model_q;
        @(posedge clk);
        $asserton(0, dut.u_regs_sva, dut.g_filter.u_filter.u_regs_filter_sva);
      end
    end

    task automatic preload_snoop_timeouts(input logic [31:0] value);
      @(negedge clk);
      preload_value = value;
      ->preload_request;
      snoop_timeouts_model = value;
      repeat (3) @(negedge clk);
    endtask

    // events for the counters and the error log, counted by the model
    task automatic drive_events(input int cycles);
      repeat (cycles) begin
        @(negedge clk);
        request        = '0;
        host_events    = '0;
        channel_events = '0;
        for (int h = 0; h < NUM_HOSTS; h++) begin
          request[h]                = ($urandom_range(3) == 0);
          host_events[h].response   = ($urandom_range(3) == 0);
          host_events[h].error      = ($urandom_range(15) == 0);
          host_events[h].error_code = error_e'($urandom_range(1, 6));
          host_events[h].error_tag  = TAG_W'($urandom);
          if ($urandom_range(15) == 0) begin
            if (host_state[h].fatal) set_restarted(8'(1 << h));
            else if ($urandom_range(1) == 0) set_fatal(8'(1 << h), FATAL_SNOOP_TIMEOUT);
            else set_fatal(8'(1 << h), fatal_e'($urandom_range(1, 9)));
          end
          host_counts[h][0] += 32'(request[h]);
          host_counts[h][1] += 32'(host_events[h].response);
          host_counts[h][2] += 32'(host_events[h].error);
          if (host_events[h].error && !error_log_model[h][0]) begin
            error_log_model[h] = {
              16'd0, host_events[h].error_tag, 4'd0, host_events[h].error_code, 1'b1
            };
          end
        end
        // a failed log read raises MEM_ERROR without counting
        failed_reads = '0;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          failed_reads[c] = ($urandom_range(63) == 0);
          if (failed_reads[c]) irq_status_model[IRQ_MEM_ERROR] = 1'b1;
        end
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          channel_events[c] = channel_event_t'($urandom_range(31));
          channel_counts[c][0] += 32'(channel_events[c].grant);
          channel_counts[c][1] += 32'(channel_events[c].read_beat);
          channel_counts[c][2] += 32'(channel_events[c].write_beat);
          channel_counts[c][3] += 32'(channel_events[c].mem_error);
          channel_counts[c][4] += 32'(channel_events[c].poison);
          if (channel_events[c].mem_error) irq_status_model[IRQ_MEM_ERROR] = 1'b1;
        end
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          filter_events[c] = filter_event_t'($urandom_range(15));
          snoops_sent[c] = ($urandom_range(3) == 0) ? (HOST_ID_W + 1)'($urandom_range(NUM_HOSTS)) :
              '0;
          coherent_events[c].owner_transfers = ($urandom_range(3) == 0) ?
              (HOST_ID_W + 1)'($urandom_range(NUM_HOSTS)) : '0;
          coherent_events[c].poisoned_line = ($urandom_range(7) == 0);
          filter_counts[c][0] += 32'(filter_events[c].lookup);
          filter_counts[c][1] += 32'(filter_events[c].hit);
          filter_counts[c][2] += 32'(filter_events[c].victim);
          filter_counts[c][3] += 32'(filter_events[c].eviction);
          filter_counts[c][4] += 32'(snoops_sent[c]);
          filter_counts[c][5] += 32'(coherent_events[c].owner_transfers);
          filter_counts[c][6] += 32'(coherent_events[c].poisoned_line);
        end
      end
      @(negedge clk);
      request         = '0;
      host_events     = '0;
      channel_events  = '0;
      failed_reads    = '0;
      filter_events   = '0;
      snoops_sent     = '0;
      coherent_events = '0;
    endtask

    logic [31:0] data;
    logic        error;

    // write the time base, then follow it across its carries
    task automatic check_time(input logic [TIME_W-1:0] value);
      logic [TIME_W-1:0] expected;
      apb(1'b1, 'h028, 32'(value[47:32]), 4'hF, data, error);
      apb(1'b1, 'h024, value[31:0], 4'hF, data, error);
      expected = value;
      for (int i = 0; i < 48; i++) begin
        if (time_base !== expected) begin
          fail($sformatf("time base %h, expected %h", time_base, expected));
          break;
        end
        @(posedge clk);
        #1;
        expected = expected + 1'b1;
      end
    endtask

    task automatic sweep();
      for (int a = 0; a < SWEEP_END; a += 4) check_access(1'b0, a, '0, '0);
    endtask

    // a command write, its pulse checked by the monitor, and the fields it carried
    task automatic command_write(input int address, input logic [31:0] value,
                                 input logic [3:0] strobe);
      check_access(1'b1, address, value, strobe);
      check_config();
    endtask

    initial begin
      errors                  = 0;
      accesses                = 0;
      command_expected        = '0;
      command_pulses_expected = 0;
      command_pulses_seen     = 0;
      quiet_inputs();
      reset_model();

      // an access started in reset waits for the reset to end
      @(negedge clk);
      psel = 1'b1;
      @(negedge clk);
      penable = 1'b1;
      #1;
      if (pready) fail("pready high in reset");
      psel    = 1'b0;
      penable = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;

      // first cycle after reset, then every register at its reset value
      check_access(1'b0, 'h000, '0, '0);
      check_config();
      if (build_value() !== build_listed(b)) begin
        fail($sformatf("BUILD model %h, listed %h", build_value(), build_listed(b)));
      end
      if (info('h018).reset !== inflight_limit_listed(b)) begin
        fail($sformatf(
             "INFLIGHT_LIMIT model %0d, listed %0d", info('h018).reset, inflight_limit_listed(b)));
      end
      if (info('h114).reset !== tracker_listed(b)) begin
        fail($sformatf("TRACKER model %h, listed %h", info('h114).reset, tracker_listed(b)));
      end
      if (COHERENT && (info('h054).reset !== 32'(EVICT_RESERVE_RESET_RULE))) begin
        fail($sformatf(
             "EVICT_RESERVE listed %0d, rule %0d", info('h054).reset, EVICT_RESERVE_RESET_RULE));
      end
      sweep();
      for (int h = NUM_HOSTS; h < 8; h++) check_access(1'b0, 'h100 + 'h40 * h + 4, '0, '0);

      // status inputs reach their registers
      repeat (20) begin
        randomize_status();
        for (int a = 'h084; a <= 'h0DC; a += 4) check_access(1'b0, a, '0, '0);
        for (int a = 'h400; a < CHANNEL_END; a += 4) check_access(1'b0, a, '0, '0);
        for (int h = 0; h < NUM_HOSTS; h++) check_access(1'b0, 'h11C + 'h40 * h, '0, '0);
        check_access(1'b0, 'h058, '0, '0);
      end

      // each walk reason and host on each channel alone, and the lowest busy channel first
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int r = 0; r < 8; r++) begin
          walk_status = '0;
          walk_status[c] = '{busy: 1'b1, reason: walk_reason_e'(r % 5), host: HOST_ID_W'(7 - r)};
          if (c + 1 < NUM_CHANNELS) begin
            walk_status[c+1] = '{busy: 1'b1, reason: WALK_FATAL, host: HOST_ID_W'(r)};
          end
          check_access(1'b0, 'h058, '0, '0);
          walk_status[c].busy = 1'b0;
          check_access(1'b0, 'h058, '0, '0);
        end
      end
      walk_status = '0;
      check_access(1'b0, 'h058, '0, '0);

      // snoop timeout count: one host, two in a cycle, other causes, a restart, then the wrap
      check_access(1'b1, 'h010, 32'h7F, 4'h1);
      irq_status_model = '0;
      expect_snoop_timeouts(0);
      make_fatal(8'b01, FATAL_SNOOP_TIMEOUT);
      expect_snoop_timeouts(1);
      repeat (5) @(negedge clk);
      expect_snoop_timeouts(1);
      restart_hosts(8'b01);
      make_fatal(8'b11, FATAL_SNOOP_TIMEOUT);
      expect_snoop_timeouts(3);
      restart_hosts(8'b11);
      make_fatal(8'b01, FATAL_RSP_TIMEOUT);
      make_fatal(8'b10, FATAL_ANSWER_KIND);
      expect_snoop_timeouts(3);
      make_fatal(8'b11, FATAL_SNOOP_TIMEOUT);
      expect_snoop_timeouts(3);
      restart_hosts(8'b11);
      // fatal low for exactly one cycle between two timeouts of host 1
      make_fatal(8'b10, FATAL_SNOOP_TIMEOUT);
      restart_hosts(8'b10);
      make_fatal(8'b10, FATAL_SNOOP_TIMEOUT);
      expect_snoop_timeouts(5);
      // every host in one cycle, then every host but host 0, which takes another cause
      restart_hosts(8'hFF);
      make_fatal(8'hFF, FATAL_SNOOP_TIMEOUT);
      expect_snoop_timeouts(32'(5 + NUM_HOSTS));
      restart_hosts(8'hFF);
      make_fatal(8'hFE, FATAL_SNOOP_TIMEOUT);
      set_fatal(8'h01, FATAL_OPCODE);
      expect_snoop_timeouts(32'(4 + 2 * NUM_HOSTS));
      for (int a = 'h00C; a <= 'h010; a += 4) check_access(1'b0, a, '0, '0);
      for (int h = 0; h < NUM_HOSTS; h++) check_access(1'b0, 'h11C + 'h40 * h, '0, '0);
      // writes leave the count alone
      check_access(1'b1, 'h05C, 32'hFFFF_FFFF, 4'hF);
      check_access(1'b1, 'h05C, 32'h0, 4'hF);
      expect_snoop_timeouts(32'(4 + 2 * NUM_HOSTS));
      // wrap at 2^32
      restart_hosts(8'hFF);
      preload_snoop_timeouts(32'hFFFF_FFFE);
      expect_snoop_timeouts(32'hFFFF_FFFE);
      make_fatal(8'h01, FATAL_SNOOP_TIMEOUT);
      expect_snoop_timeouts(32'hFFFF_FFFF);
      restart_hosts(8'h01);
      make_fatal(8'hFF, FATAL_SNOOP_TIMEOUT);
      expect_snoop_timeouts(32'(NUM_HOSTS - 1));
      restart_hosts(8'hFF);

      // an eviction reserve written as 0 reads back and applies as written
      if (COHERENT) begin
        check_access(1'b1, 'h054, 32'h0, 4'hF);
        check_access(1'b1, 'h050, 32'hFFFF_FFFF, 4'h3);
        check_access(1'b0, 'h054, '0, '0);
        check_access(1'b0, 'h050, '0, '0);
        check_config();
        check_access(1'b1, 'h008, 32'h1, 4'h1);
        check_config();
        if (config_out.evict_reserve !== '0) fail("eviction reserve 0 not passed on as written");
        check_access(1'b1, 'h054, 32'hFFFF_FFFF, 4'hF);
        check_access(1'b1, 'h050, 32'h0, 4'hF);
        check_access(1'b1, 'h008, 32'h1, 4'h1);
        check_config();
      end
      for (int a = 'h050; a <= 'h05C; a += 4) begin
        check_access(1'b1, a, 32'h0000_0ABC, 4'hF);
        check_access(1'b0, a, '0, '0);
      end
      check_access(1'b1, 'h008, 32'h1, 4'h1);
      check_config();

      // damage of each channel and the status bit, each read against a value set alone
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        trace_counters = '0;
        trace_status   = '0;
        for (int i = 0; i < 4; i++) begin
          trace_counters[c].damage.valid = 1'(i != 0);
          trace_counters[c].damage.line = {4'(1 << i), 32'h8000_0001 << i};
          trace_status.damaged = trace_counters[c].damage.valid;
          for (int a = 'h400; a < CHANNEL_END; a += 4) check_access(1'b0, a, '0, '0);
          check_access(1'b0, 'h084, '0, '0);
          check_access(1'b1, 'h400 + 'h40 * c + 'h24, 32'hFFFF_FFFF, 4'hF);
          check_access(1'b1, 'h400 + 'h40 * c + 'h28, 32'hFFFF_FFFF, 4'hF);
          check_access(1'b0, 'h400 + 'h40 * c + 'h28, '0, '0);
        end
      end

      // random accesses with strobes, commits checked a cycle after their write
      for (int i = 0; i < RANDOM_ACCESSES; i++) begin
        int   address;
        logic write;
        address = random_address();
        write   = ($urandom_range(1) == 1);
        if ((address == 'h024) || (address == 'h048)) address = 'h014;
        if ($urandom_range(7) == 0) randomize_status();
        if ($urandom_range(31) == 0) pulse_trace_events(3'($urandom_range(1, 7)));
        if ($urandom_range(15) == 0) begin
          check_access(1'b1, 'h008, 32'($urandom_range(1)), 4'($urandom_range(15)));
          #1;
          check_config();
        end else begin
          check_access(write, address, $urandom, 4'($urandom_range(15)));
        end
        check_config();
      end

      // a commit moves every field in the cycle after its write
      check_access(1'b1, 'h100 + 4, 32'h55, 4'hF);
      check_access(1'b1, 'h018, 32'h7, 4'hF);
      check_access(1'b1, 'h0B8, 32'hA5, 4'hF);
      check_access(1'b1, 'h0BC, 32'h1FF, 4'hF);
      check_access(1'b0, 'h0B8, '0, '0);
      check_access(1'b0, 'h0BC, '0, '0);
      check_config();
      check_access(1'b1, 'h008, 32'h1, 4'h1);
      check_config();
      check_access(1'b1, 'h0BC, 32'h0, 4'h1);
      check_access(1'b1, 'h008, 32'h1, 4'h2);
      check_config();
      check_access(1'b1, 'h008, 32'h1, 4'h1);
      check_config();

      // trace fields reach the capture control in the cycle of the arm they were written with
      check_access(1'b1, 'h0B0, 32'h0000_1234, 4'hF);
      command_write('h080, 32'h75, 4'h1);
      if (!trace_command.arm || !trace_config.host_trigger || !trace_config.range_trigger
          || !trace_config.window_trigger || !trace_config.best_effort
          || (trace_config.record_limit != 32'h1234)) begin
        fail("arm pulse without the fields written with it");
      end
      command_write('h080, 32'h02, 4'hF);
      command_write('h080, 32'h03, 4'h1);
      command_write('h080, 32'h03, 4'hE);
      command_write('h080, 32'hFFFF_FF00, 4'hF);
      command_write('h0C0, 32'h1, 4'h1);
      command_write('h0C0, 32'h2, 4'h1);
      command_write('h0C0, 32'h3, 4'h1);
      command_write('h0C0, 32'h3, 4'h2);
      command_write('h0C0, 32'h4, 4'hF);
      check_access(1'b0, 'h080, '0, '0);
      check_access(1'b0, 'h0C0, '0, '0);

      // a read of a command register pulses nothing
      check_access(1'b0, 'h080, 32'h3, 4'hF);
      check_access(1'b0, 'h0C0, 32'h3, 4'hF);

      // trace fields take every byte on its own
      for (int a = 'h088; a <= 'h0B4; a += 4) begin
        for (int s = 1; s < 16; s++) begin
          check_access(1'b1, a, $urandom, 4'(s));
          check_config();
          check_access(1'b0, a, '0, '0);
        end
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        check_access(1'b1, 'h400 + 'h40 * c + 'h1C, 32'hFFFF_FFFF, 4'hF);
        check_access(1'b1, 'h400 + 'h40 * c + 'h1C, 32'h0123_4567 * (c + 1), 4'h5);
        check_config();
      end

      // unmapped words inside each channel block and past the last one
      for (int c = 0; c < 4; c++) begin
        for (int o = 'h00; o < 'h40; o += 4) begin
          check_access(1'b0, 'h400 + 'h40 * c + o, '0, '0);
          check_access(1'b1, 'h400 + 'h40 * c + o, 32'hDEAD_BEEF, 4'hF);
        end
        check_access(1'b0, 'h400 + 'h40 * c + 'h1E, '0, '0);
      end
      check_config();

      // time base: increments, written, wraps
      begin
        logic [31:0] first;
        logic [31:0] second;
        logic [31:0] high;
        int          start;
        apb(1'b0, 'h024, '0, '0, first, error);
        start = cycle;
        apb(1'b0, 'h024, '0, '0, second, error);
        if ((second - first) != 32'(cycle - start)) fail("time base does not count every cycle");
        check_time(48'hFFFF_FFFF_FFF0);
        check_time(48'h0000_00FF_FFF0);
        check_time(48'h0000_FFFF_FFF0);
        check_time(48'h1234_FFFF_FFFE);
        check_time(48'h0000_0AFF_FFFF);
        check_time({16'($urandom), $urandom});
        apb(1'b1, 'h028, 32'h0000_1234, 4'hF, data, error);
        apb(1'b1, 'h024, 32'h0000_0000, 4'hF, data, error);
        start = cycle;
        apb(1'b0, 'h024, '0, '0, first, error);
        apb(1'b0, 'h028, '0, '0, high, error);
        if (high != 32'h1234) fail($sformatf("TIME_HI read %h after TIME_LO", high));
        if (first > 32'd8) fail($sformatf("TIME_LO read %h after its write", first));
      end

      // extent command
      check_access(1'b1, 'h040, 32'hFF, 4'hF);
      check_access(1'b1, 'h044, 32'h3ABC_0123, 4'hF);
      apb(1'b1, 'h048, 32'h1, 4'h1, data, error);
      #1;
      if (!command_valid || (command.cmd != EXT_CMD_ADD) || (command.index != 12'h123)
          || (command.pool_extent != 12'hABC) || !command.read || !command.write
          || (command.owners != MAX_HOSTS'((32'd1 << NUM_HOSTS) - 1))) begin
        fail("extent add command not passed on");
      end
      apb(1'b0, 'h04C, '0, '0, data, error);
      apb(1'b1, 'h048, 32'h3, 4'h1, data, error);
      #1;
      if (command_valid) fail("command code 3 started a command");
      apb(1'b1, 'h048, 32'h2, 4'h1, data, error);
      #1;
      if (!command_valid || (command.cmd != EXT_CMD_RELEASE)) fail("release not passed on");
      @(posedge clk);
      #1;
      if (command_valid) fail("command valid longer than one cycle");

      // restart pulses
      for (int h = 0; h < NUM_HOSTS; h++) begin
        apb(1'b1, 'h100 + 'h40 * h, 32'h1, 4'h1, data, error);
        #1;
        if (restart != (NUM_HOSTS'(1) << h)) fail($sformatf("restart of host %0d: %b", h, restart));
        @(posedge clk);
        #1;
        if (restart != '0) fail("restart longer than one cycle");
      end

      // interrupts
      check_access(1'b1, 'h010, 32'h7F, 4'h1);
      irq_status_model = '0;
      check_access(1'b1, 'h014, 32'hF, 4'h1);
      @(negedge clk);
      extent_done = 1'b1;
      @(negedge clk);
      extent_done = 1'b0;
      init_done = 1'b1;
      host_state[0].fatal = 1'b1;
      host_state[0].cause = FATAL_TAG_BUSY;
      irq_status_model |= 7'b000_0111;
      repeat (3) @(negedge clk);
      if (!irq) fail("irq low with enabled status");
      for (int a = 'h00C; a <= 'h010; a += 4) check_access(1'b0, a, '0, '0);
      check_access(1'b1, 'h010, 32'hF, 4'h1);
      check_access(1'b0, 'h010, '0, '0);
      repeat (2) @(negedge clk);
      if (irq) fail("irq high after clearing");

      // trace and replay interrupts, each on its own enable bit
      for (int i = 0; i < 3; i++) begin
        check_access(1'b1, 'h014, 32'h7F & ~(32'h10 << i), 4'h1);
        pulse_trace_events(3'(1 << i));
        check_access(1'b0, 'h010, '0, '0);
        if (irq) fail($sformatf("irq high for interrupt bit %0d while it is disabled", 4 + i));
        check_access(1'b1, 'h014, 32'h10 << i, 4'h1);
        repeat (2) @(negedge clk);
        if (!irq) fail($sformatf("irq low for interrupt bit %0d", 4 + i));
        check_access(1'b1, 'h010, 32'h10 << i, 4'h1);
        check_access(1'b0, 'h010, '0, '0);
        repeat (2) @(negedge clk);
        if (irq) fail($sformatf("irq high after clearing interrupt bit %0d", 4 + i));
      end

      // a failed log read of each channel alone raises MEM_ERROR and counts nothing
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        check_access(1'b1, 'h010, 32'h7F, 4'h1);
        irq_status_model = '0;
        @(negedge clk);
        failed_reads[c] = 1'b1;
        @(negedge clk);
        failed_reads = '0;
        irq_status_model[IRQ_MEM_ERROR] = 1'b1;
        check_access(1'b0, 'h010, '0, '0);
        for (int a = 'h400 + 'h40 * c; a < 'h400 + 'h40 * c + 'h14; a += 4) begin
          check_access(1'b0, a, '0, '0);
        end
      end
      check_access(1'b1, 'h010, 32'h7F, 4'h1);
      irq_status_model = '0;

      // an event in the access phase of its clearing write stays set
      fork
        check_access(1'b1, 'h010, 32'h70, 4'h1);
        begin
          @(negedge clk);
          @(negedge clk);
          {replay_done, replay_diverged, trace_stopped} = 3'b101;
          @(negedge clk);
          {replay_done, replay_diverged, trace_stopped} = '0;
        end
      join
      irq_status_model[IRQ_TRACE_STOPPED] = 1'b1;
      irq_status_model[IRQ_REPLAY_DONE]   = 1'b1;
      check_access(1'b0, 'h010, '0, '0);
      check_access(1'b1, 'h010, 32'h7F, 4'h1);
      check_access(1'b0, 'h010, '0, '0);

      // counters, error logs, host status
      for (int h = 0; h < NUM_HOSTS; h++) begin
        host_state[h].active      = 1'($urandom);
        host_state[h].outstanding = 9'($urandom_range(128));
      end
      drive_events(500);
      for (int a = 'h100; a < 'h100 + 'h40 * int'(NUM_HOSTS); a += 4) check_access(1'b0, a, '0, '0);
      for (int a = 'h400; a < CHANNEL_END; a += 4) check_access(1'b0, a, '0, '0);
      for (int a = 'h600; a < 'h700; a += 4) check_access(1'b0, a, '0, '0);
      check_access(1'b0, 'h05C, '0, '0);
      if (snoop_timeouts_model < 32'(NUM_HOSTS - 1 + 10)) begin
        fail($sformatf("only %0d snoop timeouts counted", snoop_timeouts_model));
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (COHERENT && (filter_counts[c][4] == 0 || filter_counts[c][5] == 0)) begin
          fail($sformatf("channel %0d: no snoop or owner transfer to count", c));
        end
      end
      for (int h = 0; h < NUM_HOSTS; h++) check_access(1'b1, 'h130 + 'h40 * h, '0, 4'h0);
      drive_events(200);
      for (int h = 0; h < NUM_HOSTS; h++) check_access(1'b0, 'h130 + 'h40 * h, '0, '0);
      check_access(1'b0, 'h010, '0, '0);

      // reset in mid-traffic
      randomize_status();
      fork
        drive_events(100);
        begin
          repeat (37) @(negedge clk);
          rst_n = 1'b0;
        end
      join
      quiet_inputs();
      reset_model();
      @(negedge clk);
      rst_n = 1'b1;
      check_config();
      sweep();

      // reset in the access phase of a write, which must not land
      @(negedge clk);
      psel   = 1'b1;
      pwrite = 1'b1;
      paddr  = 'h080;
      pwdata = 32'h75;
      pstrb  = 4'hF;
      @(negedge clk);
      penable = 1'b1;
      rst_n   = 1'b0;
      #1;
      if (pready) fail("pready high in reset");
      @(negedge clk);
      quiet_inputs();

      // setup in the first cycle after the reset ends
      @(negedge clk);
      rst_n = 1'b1;
      psel  = 1'b1;
      paddr = APB_ADDR_W'(REG_ID);
      @(negedge clk);
      penable = 1'b1;
      #1;
      if (!pready || pslverr || (prdata != ID_VALUE)) fail("first access after reset failed");
      @(posedge clk);
      #1;
      quiet_inputs();
      check_config();
      sweep();

      @(negedge clk);
      if (command_pulses_seen != command_pulses_expected) begin
        fail($sformatf(
             "%0d command pulses, expected %0d", command_pulses_seen, command_pulses_expected));
      end
      if (command_pulses_expected < 10) fail("too few command pulses to check");
      $display("tb_regs: build %0d, %0d accesses, %0d command pulses", b, accesses,
               command_pulses_seen);
      build_errors[b] = errors;
      build_done[b]   = 1'b1;
    end
  end

  // a wide saturating counter and a narrow wrapping one against their models
  localparam int unsigned SMALL_COUNT_W = 5;
  localparam int unsigned SMALL_INCREMENT_W = 3;

  logic                         counter_rst_n = 1'b1;
  logic                         counter_enable = 1'b0;
  logic [SMALL_INCREMENT_W-1:0] counter_increment = '0;
  logic [    SMALL_COUNT_W-1:0] saturating_count;
  logic [    SMALL_COUNT_W-1:0] wrapping_count;
  int                           counter_errors = 0;
  logic                         counter_done = 1'b0;

  initial #1 counter_rst_n = 1'b0;

  edg_counter #(
      .WIDTH      (SMALL_COUNT_W),
      .INCREMENT_W(SMALL_INCREMENT_W),
      .SATURATE   (1'b1)
  ) u_saturating_counter (
      .clk        (clk),
      .rst_n      (counter_rst_n),
      .enable_i   (counter_enable),
      .increment_i(counter_increment),
      .count_o    (saturating_count)
  );

  edg_counter #(
      .WIDTH      (SMALL_COUNT_W),
      .INCREMENT_W(SMALL_INCREMENT_W),
      .SATURATE   (1'b0)
  ) u_wrapping_counter (
      .clk        (clk),
      .rst_n      (counter_rst_n),
      .enable_i   (counter_enable),
      .increment_i(counter_increment),
      .count_o    (wrapping_count)
  );

  initial begin
    int saturating_model;
    int wrapping_model;
    int saturations;
    int wraps;
    saturating_model = 0;
    wrapping_model   = 0;
    saturations      = 0;
    wraps            = 0;
    @(negedge clk);
    counter_rst_n = 1'b1;
    for (int i = 0; i < 2000; i++) begin
      if ((saturating_count !== SMALL_COUNT_W'(saturating_model))
          || (wrapping_count !== SMALL_COUNT_W'(wrapping_model))) begin
        counter_errors++;
        $error("counter %0d and %0d, expected %0d and %0d", saturating_count, wrapping_count,
               saturating_model, wrapping_model);
      end
      if ((i % 97) == 0) begin
        counter_rst_n = 1'b0;
        #1;
        saturating_model = 0;
        wrapping_model   = 0;
        counter_rst_n    = 1'b1;
      end
      counter_enable    = ($urandom_range(3) != 0);
      counter_increment = SMALL_INCREMENT_W'($urandom);
      if (counter_enable) begin
        saturating_model += int'(counter_increment);
        wrapping_model += int'(counter_increment);
        if (saturating_model >= (1 << SMALL_COUNT_W)) begin
          saturating_model = (1 << SMALL_COUNT_W) - 1;
          saturations++;
        end
        if (wrapping_model >= (1 << SMALL_COUNT_W)) begin
          wrapping_model -= 1 << SMALL_COUNT_W;
          wraps++;
        end
      end
      @(negedge clk);
    end
    if ((saturations < 10) || (wraps < 10)) begin
      counter_errors++;
      $error("counter bench saturated %0d and wrapped %0d times", saturations, wraps);
    end
    counter_done = 1'b1;
  end

  initial begin
    int total;
    wait ((&build_done) && counter_done);
    total = counter_errors;
    for (int i = 0; i < BUILDS; i++) total += build_errors[i];
    if (total != 0) $fatal(1, "tb_regs: %0d errors", total);
    $display("tb_regs: pass");
    $finish;
  end

endmodule
