module tb_regs;
  import edg_pkg::*;

  parameter int unsigned NUM_HOSTS = 8;
  parameter int unsigned NUM_CHANNELS = 4;
  parameter int unsigned TRACKERS = 192;
  parameter int unsigned LOG_RECORDS = 8192;

  localparam int unsigned RANDOM_ACCESSES = 6000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // a falling edge at the start resets every flop before the first clock
  initial #1 rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                               psel;
  logic                               penable;
  logic                               pwrite;
  logic            [  APB_ADDR_W-1:0] paddr;
  logic            [  APB_DATA_W-1:0] pwdata;
  logic            [APB_DATA_W/8-1:0] pstrb;
  logic            [  APB_DATA_W-1:0] prdata;
  logic                               pready;
  logic                               pslverr;
  config_t                            config_out;
  logic            [   NUM_HOSTS-1:0] restart;
  logic                               command_valid;
  extent_command_t                    command;
  logic            [      TIME_W-1:0] time_base;
  extent_state_t                      extent_state;
  logic                               extent_done;
  logic                               init_done;
  host_state_t     [   NUM_HOSTS-1:0] host_state;
  logic            [   NUM_HOSTS-1:0] request;
  host_event_t     [   NUM_HOSTS-1:0] host_events;
  channel_event_t  [NUM_CHANNELS-1:0] channel_events;
  logic                               irq;

  edg_regs #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .TRACKERS    (TRACKERS),
      .LOG_RECORDS (LOG_RECORDS)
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
      .extent_regs_state_i        (extent_state),
      .extent_regs_done_i         (extent_done),
      .extent_init_done_i         (init_done),
      .ingress_regs_state_i       (host_state),
      .ingress_regs_request_i     (request),
      .response_regs_event_i      (host_events),
      .tracker_regs_event_i       (channel_events),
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
  logic [31:0] error_log_model[NUM_HOSTS];

  int errors;
  int cycle;
  int accesses;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic logic [31:0] build_value();
    return (32'(LOG_RECORDS / 16) << 20) | (32'(TRACKERS) << 8) | (32'(NUM_CHANNELS) << 4)
         | 32'(NUM_HOSTS);
  endfunction

  function automatic reg_info_t info(input int address);
    reg_info_t r;
    int        block;
    int        offset;
    r = '{kind: KIND_NONE, mask: '0, reset: '0};
    if ((address % 4) != 0) return r;
    if (address < 'h100) begin
      case (address)
        'h000:   r = '{KIND_CONST, '0, ID_VALUE};
        'h004:   r = '{KIND_CONST, '0, build_value()};
        'h008:   r = '{KIND_WO, '0, '0};
        'h00C:   r = '{KIND_OTHER, '0, '0};
        'h010:   r = '{KIND_OTHER, '0, '0};
        'h014:   r = '{KIND_RW, 32'hF, '0};
        'h018:   r = '{KIND_SHADOW, 32'h1FF, 32'd112};
        'h01C:   r = '{KIND_SHADOW, 32'hF_FFFF, 32'h1_0000};
        'h020:   r = '{KIND_SHADOW, 32'hFFF, '0};
        'h024:   r = '{KIND_OTHER, '0, '0};
        'h028:   r = '{KIND_OTHER, '0, '0};
        'h040:   r = '{KIND_RW, (32'd1 << NUM_HOSTS) - 1, '0};
        'h044:   r = '{KIND_RW, 32'h3FFF_0FFF, '0};
        'h048:   r = '{KIND_WO, '0, '0};
        'h04C:   r = '{KIND_OTHER, '0, '0};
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
        r = '{KIND_SHADOW, 32'h01FF_01FF, (32'(TRACKERS) << 16) | 32'(TRACKERS / (2 * NUM_HOSTS))};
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
    if ((address >= 'h400) && (address < 'h400 + 'h20 * int'(NUM_CHANNELS))) begin
      block  = (address - 'h400) / 'h20;
      offset = (address - 'h400) % 'h20;
      if (offset <= 'h10) r = '{KIND_OTHER, '0, '0};
    end
    return r;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strobe[b]}};
    return mask;
  endfunction

  // value a read must return; time registers are checked on their own
  function automatic logic [31:0] expected_read(input int address);
    reg_info_t r;
    int        host;
    int        offset;
    r = info(address);
    case (r.kind)
      KIND_CONST: return r.reset;
      KIND_RW, KIND_SHADOW: return pending_model[address];
      KIND_WO, KIND_NONE: return '0;
      default: ;
    endcase
    if (address == 'h00C) begin
      logic [7:0] fatal;
      fatal = '0;
      for (int h = 0; h < NUM_HOSTS; h++) fatal[h] = host_state[h].fatal;
      return {16'd0, fatal, 6'd0, extent_state.busy, init_done};
    end
    if (address == 'h010) return 32'(irq_status_model);
    if (address == 'h04C)
      return {25'd0, extent_state.status, 2'd0, extent_state.done, extent_state.busy};
    if ((address >= 'h100) && (address < 'h400)) begin
      host   = (address - 'h100) / 'h40;
      offset = (address - 'h100) % 'h40;
      case (offset)
        'h1C:
        return {
          15'd0,
          host_state[host].outstanding,
          host_state[host].cause,
          2'd0,
          host_state[host].active,
          host_state[host].fatal
        };
        'h30: return error_log_model[host];
        'h34: return host_counts[host][0];
        'h38: return host_counts[host][1];
        'h3C: return host_counts[host][2];
        default: return 'x;
      endcase
    end
    host   = (address - 'h400) / 'h20;
    offset = (address - 'h400) % 'h20;
    return channel_counts[host][offset/4];
  endfunction

  function automatic int random_address();
    case ($urandom_range(
        9
    ))
      0: return 32'($urandom_range('h7F)) & ~3;
      1: return 32'($urandom_range('hFFFF));
      2: return 'h400 + 32'($urandom_range('h9F));
      3: return 32'($urandom_range('h0C, 'h20)) & ~3;
      default: return 'h100 + 32'($urandom_range('h3FF)) & ~(($urandom_range(7) == 0) ? 0 : 3);
    endcase
  endfunction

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
    psel    = 1'b0;
    penable = 1'b0;
    accesses++;
  endtask

  task automatic write_model(input int address, input logic [31:0] data, input logic [3:0] strobe);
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
    if (address == 'h010) irq_status_model &= ~(data[IRQ_W-1:0] & strobe_mask(strobe) [IRQ_W-1:0]);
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
      fail($sformatf("address %h: pslverr %0d, expected %0d", address, error, r.kind == KIND_NONE));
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
    for (int c = 0; c < NUM_CHANNELS; c++) value.min_rate[c] = RATE_W'(active_model[base+'h20+4*c]);
    return value;
  endfunction

  function automatic host_config_t host_reset();
    host_config_t value;
    value                 = '0;
    value.weight          = 8'd1;
    value.max_rate        = 20'h1_0000;
    value.max_depth       = 16'd64;
    value.min_depth       = 16'd16;
    value.tracker_reserve = TRACKER_COUNT_W'(TRACKERS / (2 * NUM_HOSTS));
    value.tracker_cap     = TRACKER_COUNT_W'(TRACKERS);
    value.read_credits    = CREDIT_W'(16);
    value.write_credits   = CREDIT_W'(16);
    return value;
  endfunction

  task automatic check_config();
    for (int h = 0; h < MAX_HOSTS; h++) begin
      host_config_t expected;
      expected = (h < NUM_HOSTS) ? host_model(h) : host_reset();
      if (config_out.host[h] !== expected) begin
        fail($sformatf("host %0d configuration %h, expected %h", h, config_out.host[h], expected));
      end
    end
    if ((config_out.inflight_limit !== INFLIGHT_W'(active_model['h018]))
        || (config_out.rsp_timeout !== TIMEOUT_W'(active_model['h01C]))
        || (config_out.trace_base !== POOL_EXTENT_W'(active_model['h020]))) begin
      fail("global configuration differs from the committed values");
    end
  endtask

  task automatic reset_model();
    for (int a = 0; a < 'h480; a += 4) begin
      reg_info_t r;
      r = info(a);
      if ((r.kind == KIND_RW) || (r.kind == KIND_SHADOW)) begin
        pending_model[a] = r.reset;
        active_model[a]  = r.reset;
      end
    end
    irq_status_model = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int i = 0; i < 3; i++) host_counts[h][i] = '0;
      error_log_model[h] = '0;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) for (int i = 0; i < 5; i++) channel_counts[c][i] = '0;
  endtask

  task automatic quiet_inputs();
    extent_state   = '0;
    extent_done    = 1'b0;
    init_done      = 1'b0;
    host_state     = '0;
    request        = '0;
    host_events    = '0;
    channel_events = '0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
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
        host_events[h].error_code = error_e'($urandom_range(1, 5));
        host_events[h].error_tag  = TAG_W'($urandom);
        host_counts[h][0] += 32'(request[h]);
        host_counts[h][1] += 32'(host_events[h].response);
        host_counts[h][2] += 32'(host_events[h].error);
        if (host_events[h].error && !error_log_model[h][0]) begin
          error_log_model[h] = {
            16'd0, host_events[h].error_tag, 4'd0, host_events[h].error_code, 1'b1
          };
        end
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
    end
    @(negedge clk);
    request        = '0;
    host_events    = '0;
    channel_events = '0;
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

  initial begin
    errors   = 0;
    cycle    = 0;
    accesses = 0;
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
    for (int a = 0; a < 'h480; a += 4) check_access(1'b0, a, '0, '0);
    for (int h = NUM_HOSTS; h < 8; h++) check_access(1'b0, 'h100 + 'h40 * h + 4, '0, '0);

    // random accesses with strobes, commits checked a cycle after their write
    for (int i = 0; i < RANDOM_ACCESSES; i++) begin
      int   address;
      logic write;
      address = random_address();
      write   = ($urandom_range(1) == 1);
      if ((address == 'h024) || (address == 'h048)) address = 'h014;
      if ($urandom_range(15) == 0) begin
        check_access(1'b1, 'h008, 32'($urandom_range(1)), 4'($urandom_range(15)));
        #1;
        check_config();
      end else begin
        check_access(write, address, $urandom, 4'($urandom_range(15)));
      end
      if (!write) check_config();
    end

    // a commit moves every field in the cycle after its write
    check_access(1'b1, 'h100 + 4, 32'h55, 4'hF);
    check_access(1'b1, 'h018, 32'h7, 4'hF);
    check_config();
    check_access(1'b1, 'h008, 32'h1, 4'h1);
    #1;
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
    check_access(1'b1, 'h014, 32'hF, 4'h1);
    @(negedge clk);
    extent_done = 1'b1;
    @(negedge clk);
    extent_done = 1'b0;
    init_done = 1'b1;
    host_state[0].fatal = 1'b1;
    host_state[0].cause = FATAL_TAG_BUSY;
    irq_status_model |= 4'b0111;
    repeat (3) @(negedge clk);
    if (!irq) fail("irq low with enabled status");
    for (int a = 'h00C; a <= 'h010; a += 4) check_access(1'b0, a, '0, '0);
    check_access(1'b1, 'h010, 32'hF, 4'h1);
    check_access(1'b0, 'h010, '0, '0);
    repeat (2) @(negedge clk);
    if (irq) fail("irq high after clearing");

    // counters, error logs, host status
    for (int h = 0; h < NUM_HOSTS; h++) begin
      host_state[h].active      = 1'($urandom);
      host_state[h].outstanding = 9'($urandom_range(128));
    end
    drive_events(500);
    for (int a = 'h100; a < 'h100 + 'h40 * int'(NUM_HOSTS); a += 4) check_access(1'b0, a, '0, '0);
    for (int a = 'h400; a < 'h400 + 'h20 * int'(NUM_CHANNELS); a += 4) begin
      check_access(1'b0, a, '0, '0);
    end
    for (int h = 0; h < NUM_HOSTS; h++) check_access(1'b1, 'h130 + 'h40 * h, '0, 4'h0);
    drive_events(200);
    for (int h = 0; h < NUM_HOSTS; h++) check_access(1'b0, 'h130 + 'h40 * h, '0, '0);
    check_access(1'b0, 'h010, '0, '0);

    // reset in mid-traffic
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
    for (int a = 0; a < 'h480; a += 4) check_access(1'b0, a, '0, '0);

    // reset in the access phase of a write, which must not land
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 'h014;
    pwdata = 32'hF;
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
    for (int a = 0; a < 'h480; a += 4) check_access(1'b0, a, '0, '0);

    $display("tb_regs: %0d accesses", accesses);
    if (errors != 0) $fatal(1, "tb_regs: %0d errors", errors);
    $display("tb_regs: pass");
    $finish;
  end

endmodule
