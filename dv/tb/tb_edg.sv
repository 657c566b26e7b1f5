`timescale 1ps / 1ps

module tb_edg
  import edg_pkg::*;
  import edg_tb_pkg::*;
  import edg_env_pkg::*;
  import edg_tests_pkg::*;
  import edg_pool_tests_pkg::*;
  import edg_trace_tests_pkg::*;
  import edg_replay_tests_pkg::*;
  import edg_capture_rule_tests_pkg::*;
  import edg_cover_tests_pkg::*;
  import edg_coherent_model_tests_pkg::*;
#(
    parameter int NUM_HOSTS = 8,
    parameter int NUM_CHANNELS = 4,
    parameter int TRACKERS = 192,
    parameter int LOG_RECORDS = 8192,
    parameter int FILTER_SETS = 1024,
    parameter int FILTER_WAYS = 8
);

  localparam int HALF_PERIOD = 1390;

  logic clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  edg_ctrl_if ctrl (.clk(clk));
  edg_apb_if apb (.clk(clk));
  edg_host_if host[NUM_HOSTS] (.clk(clk));

  // host ports
  wire [   NUM_HOSTS-1:0]                   req_valid;
  wire [   NUM_HOSTS-1:0][    OPCODE_W-1:0] req_opcode;
  wire [   NUM_HOSTS-1:0][       TAG_W-1:0] req_tag;
  wire [   NUM_HOSTS-1:0][ HOST_LINE_W-1:0] req_line;
  wire [   NUM_HOSTS-1:0][      MASK_W-1:0] req_mask;
  wire [   NUM_HOSTS-1:0][      DATA_W-1:0] req_data;
  wire [   NUM_HOSTS-1:0]                   req_poison;
  wire [   NUM_HOSTS-1:0][  SNOOP_ID_W-1:0] req_snoop_id;
  wire [   NUM_HOSTS-1:0]                   read_credit;
  wire [   NUM_HOSTS-1:0]                   write_credit;
  wire [   NUM_HOSTS-1:0]                   rsp_valid;
  wire [   NUM_HOSTS-1:0][RSP_OPCODE_W-1:0] rsp_opcode;
  wire [   NUM_HOSTS-1:0][       TAG_W-1:0] rsp_tag;
  wire [   NUM_HOSTS-1:0][      DATA_W-1:0] rsp_data;
  wire [   NUM_HOSTS-1:0]                   rsp_poison;
  wire [   NUM_HOSTS-1:0][     ERROR_W-1:0] rsp_error;
  wire [   NUM_HOSTS-1:0][ HOST_LINE_W-1:0] rsp_line;
  wire [   NUM_HOSTS-1:0][  SNOOP_ID_W-1:0] rsp_snoop_id;
  wire [   NUM_HOSTS-1:0][LOAD_CLASS_W-1:0] rsp_load_class;
  wire [   NUM_HOSTS-1:0]                   rsp_credit;
  wire [   NUM_HOSTS-1:0]                   link_up;
  wire [   NUM_HOSTS-1:0]                   active;

  // memory channels
  wire [NUM_CHANNELS-1:0]                   awvalid;
  wire [NUM_CHANNELS-1:0]                   awready;
  wire [NUM_CHANNELS-1:0][TRACKER_ID_W-1:0] awid;
  wire [NUM_CHANNELS-1:0][  AXI_ADDR_W-1:0] awaddr;
  wire [NUM_CHANNELS-1:0][             7:0] awlen;
  wire [NUM_CHANNELS-1:0][             2:0] awsize;
  wire [NUM_CHANNELS-1:0][             1:0] awburst;
  wire [NUM_CHANNELS-1:0]                   wvalid;
  wire [NUM_CHANNELS-1:0]                   wready;
  wire [NUM_CHANNELS-1:0][      DATA_W-1:0] wdata;
  wire [NUM_CHANNELS-1:0][      MASK_W-1:0] wstrb;
  wire [NUM_CHANNELS-1:0]                   wlast;
  wire [NUM_CHANNELS-1:0]                   wuser;
  wire [NUM_CHANNELS-1:0]                   bvalid;
  wire [NUM_CHANNELS-1:0]                   bready;
  wire [NUM_CHANNELS-1:0][TRACKER_ID_W-1:0] bid;
  wire [NUM_CHANNELS-1:0][             1:0] bresp;
  wire [NUM_CHANNELS-1:0]                   arvalid;
  wire [NUM_CHANNELS-1:0]                   arready;
  wire [NUM_CHANNELS-1:0][TRACKER_ID_W-1:0] arid;
  wire [NUM_CHANNELS-1:0][  AXI_ADDR_W-1:0] araddr;
  wire [NUM_CHANNELS-1:0][             7:0] arlen;
  wire [NUM_CHANNELS-1:0][             2:0] arsize;
  wire [NUM_CHANNELS-1:0][             1:0] arburst;
  wire [NUM_CHANNELS-1:0]                   rvalid;
  wire [NUM_CHANNELS-1:0]                   rready;
  wire [NUM_CHANNELS-1:0][TRACKER_ID_W-1:0] rid;
  wire [NUM_CHANNELS-1:0][      DATA_W-1:0] rdata;
  wire [NUM_CHANNELS-1:0][             1:0] rresp;
  wire [NUM_CHANNELS-1:0]                   rlast;
  wire [NUM_CHANNELS-1:0]                   ruser;

  // a netlist has the sizes of its build and no parameters
  edg_top
`ifndef EDG_GATE_LEVEL
  #(
      .NUM_HOSTS(NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .TRACKERS(TRACKERS),
      .LOG_RECORDS(LOG_RECORDS),
      .FILTER_SETS(FILTER_SETS),
      .FILTER_WAYS(FILTER_WAYS)
  )
`endif
  dut (
      .clk(clk),
      .rst_n(ctrl.rst_n),
      .host_pool_req_valid_i(req_valid),
      .host_pool_req_opcode_i(req_opcode),
      .host_pool_req_tag_i(req_tag),
      .host_pool_req_line_i(req_line),
      .host_pool_req_mask_i(req_mask),
      .host_pool_req_data_i(req_data),
      .host_pool_req_poison_i(req_poison),
      .host_pool_req_snoop_id_i(req_snoop_id),
      .pool_host_read_credit_o(read_credit),
      .pool_host_write_credit_o(write_credit),
      .pool_host_rsp_valid_o(rsp_valid),
      .pool_host_rsp_opcode_o(rsp_opcode),
      .pool_host_rsp_tag_o(rsp_tag),
      .pool_host_rsp_data_o(rsp_data),
      .pool_host_rsp_poison_o(rsp_poison),
      .pool_host_rsp_error_o(rsp_error),
      .pool_host_rsp_line_o(rsp_line),
      .pool_host_rsp_snoop_id_o(rsp_snoop_id),
      .pool_host_rsp_load_class_o(rsp_load_class),
      .host_pool_rsp_credit_i(rsp_credit),
      .host_pool_link_up_i(link_up),
      .pool_host_active_o(active),
      .pool_mem_awvalid_o(awvalid),
      .mem_pool_awready_i(awready),
      .pool_mem_awid_o(awid),
      .pool_mem_awaddr_o(awaddr),
      .pool_mem_awlen_o(awlen),
      .pool_mem_awsize_o(awsize),
      .pool_mem_awburst_o(awburst),
      .pool_mem_wvalid_o(wvalid),
      .mem_pool_wready_i(wready),
      .pool_mem_wdata_o(wdata),
      .pool_mem_wstrb_o(wstrb),
      .pool_mem_wlast_o(wlast),
      .pool_mem_wuser_o(wuser),
      .mem_pool_bvalid_i(bvalid),
      .pool_mem_bready_o(bready),
      .mem_pool_bid_i(bid),
      .mem_pool_bresp_i(bresp),
      .pool_mem_arvalid_o(arvalid),
      .mem_pool_arready_i(arready),
      .pool_mem_arid_o(arid),
      .pool_mem_araddr_o(araddr),
      .pool_mem_arlen_o(arlen),
      .pool_mem_arsize_o(arsize),
      .pool_mem_arburst_o(arburst),
      .mem_pool_rvalid_i(rvalid),
      .pool_mem_rready_o(rready),
      .mem_pool_rid_i(rid),
      .mem_pool_rdata_i(rdata),
      .mem_pool_rresp_i(rresp),
      .mem_pool_rlast_i(rlast),
      .mem_pool_ruser_i(ruser),
      .apb_psel_i(apb.psel),
      .apb_penable_i(apb.penable),
      .apb_pwrite_i(apb.pwrite),
      .apb_paddr_i(apb.paddr),
      .apb_pwdata_i(apb.pwdata),
      .apb_pstrb_i(apb.pstrb),
      .apb_pprot_i(apb.pprot),
      .apb_prdata_o(apb.prdata),
      .apb_pready_o(apb.pready),
      .apb_pslverr_o(apb.pslverr),
      .pool_irq_o(ctrl.irq)
  );
  edg_coverage #(.NUM_HOSTS(NUM_HOSTS), .NUM_CHANNELS(NUM_CHANNELS)) coverage (.rst_n(ctrl.rst_n), .*);

  virtual edg_host_if host_vif[NUM_HOSTS];

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    assign req_valid[h]           = host[h].req_valid;
    assign req_opcode[h]          = host[h].req_opcode;
    assign req_tag[h]             = host[h].req_tag;
    assign req_line[h]            = host[h].req_line;
    assign req_mask[h]            = host[h].req_mask;
    assign req_data[h]            = host[h].req_data;
    assign req_poison[h]          = host[h].req_poison;
    assign req_snoop_id[h]        = host[h].req_snoop_id;
    assign rsp_credit[h]          = host[h].rsp_credit;
    assign link_up[h]             = host[h].link_up;
    assign host[h].read_credit    = read_credit[h];
    assign host[h].write_credit   = write_credit[h];
    assign host[h].rsp_valid      = rsp_valid[h];
    assign host[h].rsp_opcode     = rsp_opcode[h];
    assign host[h].rsp_tag        = rsp_tag[h];
    assign host[h].rsp_data       = rsp_data[h];
    assign host[h].rsp_poison     = rsp_poison[h];
    assign host[h].rsp_error      = rsp_error[h];
    assign host[h].rsp_line       = rsp_line[h];
    assign host[h].rsp_snoop_id   = rsp_snoop_id[h];
    assign host[h].rsp_load_class = rsp_load_class[h];
    assign host[h].active         = active[h];
    initial host_vif[h] = host[h];

    // responses seen at the port. Every sample is gated with the reset, because the flops hold
    // random values until the first edge in reset and would count as hits.
    covergroup response_cover @(posedge clk);
      option.per_instance = 1;
      opcode: coverpoint rsp_opcode[h] iff (ctrl.rst_n === 1'b1 && rsp_valid[h]) {
        bins data = {0}; bins cmp = {1}; bins err = {2}; bins snp_inv = {4}; bins snp_data = {5};
      }
      error: coverpoint rsp_error[h] iff (ctrl.rst_n === 1'b1 && rsp_valid[h] && rsp_opcode[h] == 2) {
        bins code[] = {[1 : 6]};
      }
      load_class: coverpoint rsp_load_class[h] iff (ctrl.rst_n === 1'b1 && rsp_valid[h]) {bins class_code[] = {[0 : 3]};}
      poison: coverpoint rsp_poison[h] iff (ctrl.rst_n === 1'b1 && rsp_valid[h] && rsp_opcode[h] == 0);
      opcode_by_class: cross opcode, load_class;
    endgroup

    response_cover responses = new();
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_memory

    // memory answers and back-pressure, gated with the reset
    covergroup memory_cover @(posedge clk);
      option.per_instance = 1;
      rresp: coverpoint rresp[c] iff (ctrl.rst_n === 1'b1 && rvalid[c] && rready[c]);
      bresp: coverpoint bresp[c] iff (ctrl.rst_n === 1'b1 && bvalid[c] && bready[c]);
      ruser: coverpoint ruser[c] iff (ctrl.rst_n === 1'b1 && rvalid[c] && rready[c]);
      ar_stalled: coverpoint {
        arvalid[c], arready[c]
      } iff (ctrl.rst_n === 1'b1) {
        bins stalled = {2'b10}; bins taken = {2'b11};
      }
      w_stalled: coverpoint {wvalid[c], wready[c]} iff (ctrl.rst_n === 1'b1) {bins stalled = {2'b10}; bins taken = {2'b11};}
      wstrb_full: coverpoint (wstrb[c] == '1) iff (ctrl.rst_n === 1'b1 && wvalid[c] && wready[c]);
    endgroup

    memory_cover memory_events = new();

    edg_axi_memory #(
        .CHANNEL(c)
    ) memory (
        .clk(clk),
        .rst_n(ctrl.rst_n),
        .awvalid(awvalid[c]),
        .awready(awready[c]),
        .awid(awid[c]),
        .awaddr(awaddr[c]),
        .awlen(awlen[c]),
        .awsize(awsize[c]),
        .awburst(awburst[c]),
        .wvalid(wvalid[c]),
        .wready(wready[c]),
        .wdata(wdata[c]),
        .wstrb(wstrb[c]),
        .wlast(wlast[c]),
        .wuser(wuser[c]),
        .bvalid(bvalid[c]),
        .bready(bready[c]),
        .bid(bid[c]),
        .bresp(bresp[c]),
        .arvalid(arvalid[c]),
        .arready(arready[c]),
        .arid(arid[c]),
        .araddr(araddr[c]),
        .arlen(arlen[c]),
        .arsize(arsize[c]),
        .arburst(arburst[c]),
        .rvalid(rvalid[c]),
        .rready(rready[c]),
        .rid(rid[c]),
        .rdata(rdata[c]),
        .rresp(rresp[c]),
        .rlast(rlast[c]),
        .ruser(ruser[c])
    );
  end

  edg_env            env;
  edg_coherent_model_tests tests;

  // cycle count, watchdog, model errors
  longint        cycle_limit;
  int            model_errors_seen;

  always @(posedge clk) begin
    cycle_now <= cycle_now + 1;
    if (cycle_now >= cycle_limit) begin
      $error("watchdog: the test did not end within %0d cycles", cycle_limit);
      env.report_state();
      edg_mem_report();
      $fatal(1, "TEST FAILED on the cycle watchdog");
    end
    if (edg_model_errors() != model_errors_seen) begin
      $error("reference model reports %0d errors", edg_model_errors());
      model_errors_seen = edg_model_errors();
    end
  end

  // nothing leaves the block while rst_n is asserted. The first two edges are skipped, because
  // a random start state that holds the synchronized reset low already sees no edge to clear it.
  int reset_edges = 0;

  always @(posedge clk) begin
    reset_edges = ctrl.rst_n === 1'b0 ? reset_edges + 1 : 0;
    if (reset_edges > 2) begin
      if (read_credit !== '0 || write_credit !== '0 || rsp_valid !== '0 || active !== '0)
        tb_error("a host port is not quiet in reset");
      if (apb.pready !== 1'b0) tb_error("PREADY is high in reset");
      if (ctrl.irq !== 1'b0) tb_error("pool_irq_o is high in reset");
    end
  end

  initial begin
    string test_name;
    int    seed;
    cycle_now = 0;
    model_errors_seen = 0;

    // a falling edge before the first clock lets the asynchronous reset clear a random start state
    ctrl.rst_n = 1'b1;
    #(HALF_PERIOD / 4);
    ctrl.rst_n = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke_all_ops";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycle_limit)) cycle_limit = 200000;
    $display(
        "tb_edg: test %s, seed %0d, build %0d hosts %0d channels %0d trackers, limit %0d cycles",
        test_name, seed, NUM_HOSTS, NUM_CHANNELS, TRACKERS, cycle_limit);
    edg_model_init(seed, NUM_HOSTS, NUM_CHANNELS, TRACKERS);
    env = new(NUM_HOSTS, NUM_CHANNELS, TRACKERS, LOG_RECORDS, seed, ctrl, apb);
    edg_model_coherent_build(FILTER_SETS, FILTER_WAYS);
    env.filter_sets = FILTER_SETS;
    env.filter_ways = FILTER_WAYS;
    env.apb.idle();
    for (int h = 0; h < NUM_HOSTS; h++) env.agent[h] = new(h, host_vif[h], env.channel_bits);
    repeat (3) @(posedge clk);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      automatic int index = h;
      fork
        env.agent[index].run();
      join_none
    end
    tests = new(env);
    tests.run(test_name);
  end

endmodule
