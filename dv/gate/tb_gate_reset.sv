`timescale 1ps / 1ps

module tb_gate_reset
  import edg_pkg::*;
#(
    parameter int NUM_HOSTS = 2,
    parameter int NUM_CHANNELS = 1,
    parameter int TRACKERS = 64,
    parameter int LOG_RECORDS = 2048,
    parameter int FILTER_SETS = 256,
    parameter int FILTER_WAYS = 4
);

  localparam int HALF_PERIOD = 1390;
  localparam int RESET_CYCLES = 4;

  // through the map clear and the first credit pulses after it
  localparam int CHECK_CYCLES = EXTENTS / 2 + 200;

  logic clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  logic                                      rst_n;

  // idle inputs
  logic [   NUM_HOSTS-1:0]                   req_valid;
  logic [   NUM_HOSTS-1:0][    OPCODE_W-1:0] req_opcode;
  logic [   NUM_HOSTS-1:0][       TAG_W-1:0] req_tag;
  logic [   NUM_HOSTS-1:0][ HOST_LINE_W-1:0] req_line;
  logic [   NUM_HOSTS-1:0][      MASK_W-1:0] req_mask;
  logic [   NUM_HOSTS-1:0][      DATA_W-1:0] req_data;
  logic [   NUM_HOSTS-1:0]                   req_poison;
  logic [   NUM_HOSTS-1:0][  SNOOP_ID_W-1:0] req_snoop_id;
  logic [   NUM_HOSTS-1:0]                   rsp_credit;
  logic [   NUM_HOSTS-1:0]                   link_up;
  logic [NUM_CHANNELS-1:0]                   awready;
  logic [NUM_CHANNELS-1:0]                   wready;
  logic [NUM_CHANNELS-1:0]                   bvalid;
  logic [NUM_CHANNELS-1:0][TRACKER_ID_W-1:0] bid;
  logic [NUM_CHANNELS-1:0][             1:0] bresp;
  logic [NUM_CHANNELS-1:0]                   arready;
  logic [NUM_CHANNELS-1:0]                   rvalid;
  logic [NUM_CHANNELS-1:0][TRACKER_ID_W-1:0] rid;
  logic [NUM_CHANNELS-1:0][      DATA_W-1:0] rdata;
  logic [NUM_CHANNELS-1:0][             1:0] rresp;
  logic [NUM_CHANNELS-1:0]                   rlast;
  logic [NUM_CHANNELS-1:0]                   ruser;
  logic                                      psel;
  logic                                      penable;
  logic                                      pwrite;
  logic [  APB_ADDR_W-1:0]                   paddr;
  logic [  APB_DATA_W-1:0]                   pwdata;
  logic [APB_DATA_W/8-1:0]                   pstrb;
  logic [             2:0]                   pprot;

  // control outputs
  logic [   NUM_HOSTS-1:0]                   read_credit;
  logic [   NUM_HOSTS-1:0]                   write_credit;
  logic [   NUM_HOSTS-1:0]                   rsp_valid;
  logic [   NUM_HOSTS-1:0]                   active;
  logic [NUM_CHANNELS-1:0]                   awvalid;
  logic [NUM_CHANNELS-1:0]                   wvalid;
  logic [NUM_CHANNELS-1:0]                   bready;
  logic [NUM_CHANNELS-1:0]                   arvalid;
  logic [NUM_CHANNELS-1:0]                   rready;
  logic                                      pready;
  logic                                      pslverr;
  logic                                      irq;

  // data outputs, left unchecked
  logic [   NUM_HOSTS-1:0][RSP_OPCODE_W-1:0] rsp_opcode;
  logic [   NUM_HOSTS-1:0][       TAG_W-1:0] rsp_tag;
  logic [   NUM_HOSTS-1:0][      DATA_W-1:0] rsp_data;
  logic [   NUM_HOSTS-1:0]                   rsp_poison;
  logic [   NUM_HOSTS-1:0][     ERROR_W-1:0] rsp_error;
  logic [   NUM_HOSTS-1:0][ HOST_LINE_W-1:0] rsp_line;
  logic [   NUM_HOSTS-1:0][  SNOOP_ID_W-1:0] rsp_snoop_id;
  logic [   NUM_HOSTS-1:0][LOAD_CLASS_W-1:0] rsp_load_class;
  logic [NUM_CHANNELS-1:0][TRACKER_ID_W-1:0] awid;
  logic [NUM_CHANNELS-1:0][  AXI_ADDR_W-1:0] awaddr;
  logic [NUM_CHANNELS-1:0][             7:0] awlen;
  logic [NUM_CHANNELS-1:0][             2:0] awsize;
  logic [NUM_CHANNELS-1:0][             1:0] awburst;
  logic [NUM_CHANNELS-1:0][      DATA_W-1:0] wdata;
  logic [NUM_CHANNELS-1:0][      MASK_W-1:0] wstrb;
  logic [NUM_CHANNELS-1:0]                   wlast;
  logic [NUM_CHANNELS-1:0]                   wuser;
  logic [NUM_CHANNELS-1:0][TRACKER_ID_W-1:0] arid;
  logic [NUM_CHANNELS-1:0][  AXI_ADDR_W-1:0] araddr;
  logic [NUM_CHANNELS-1:0][             7:0] arlen;
  logic [NUM_CHANNELS-1:0][             2:0] arsize;
  logic [NUM_CHANNELS-1:0][             1:0] arburst;
  logic [  APB_DATA_W-1:0]                   prdata;

  edg_top dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .host_pool_req_valid_i     (req_valid),
      .host_pool_req_opcode_i    (req_opcode),
      .host_pool_req_tag_i       (req_tag),
      .host_pool_req_line_i      (req_line),
      .host_pool_req_mask_i      (req_mask),
      .host_pool_req_data_i      (req_data),
      .host_pool_req_poison_i    (req_poison),
      .host_pool_req_snoop_id_i  (req_snoop_id),
      .pool_host_read_credit_o   (read_credit),
      .pool_host_write_credit_o  (write_credit),
      .pool_host_rsp_valid_o     (rsp_valid),
      .pool_host_rsp_opcode_o    (rsp_opcode),
      .pool_host_rsp_tag_o       (rsp_tag),
      .pool_host_rsp_data_o      (rsp_data),
      .pool_host_rsp_poison_o    (rsp_poison),
      .pool_host_rsp_error_o     (rsp_error),
      .pool_host_rsp_line_o      (rsp_line),
      .pool_host_rsp_snoop_id_o  (rsp_snoop_id),
      .pool_host_rsp_load_class_o(rsp_load_class),
      .host_pool_rsp_credit_i    (rsp_credit),
      .host_pool_link_up_i       (link_up),
      .pool_host_active_o        (active),
      .pool_mem_awvalid_o        (awvalid),
      .mem_pool_awready_i        (awready),
      .pool_mem_awid_o           (awid),
      .pool_mem_awaddr_o         (awaddr),
      .pool_mem_awlen_o          (awlen),
      .pool_mem_awsize_o         (awsize),
      .pool_mem_awburst_o        (awburst),
      .pool_mem_wvalid_o         (wvalid),
      .mem_pool_wready_i         (wready),
      .pool_mem_wdata_o          (wdata),
      .pool_mem_wstrb_o          (wstrb),
      .pool_mem_wlast_o          (wlast),
      .pool_mem_wuser_o          (wuser),
      .mem_pool_bvalid_i         (bvalid),
      .pool_mem_bready_o         (bready),
      .mem_pool_bid_i            (bid),
      .mem_pool_bresp_i          (bresp),
      .pool_mem_arvalid_o        (arvalid),
      .mem_pool_arready_i        (arready),
      .pool_mem_arid_o           (arid),
      .pool_mem_araddr_o         (araddr),
      .pool_mem_arlen_o          (arlen),
      .pool_mem_arsize_o         (arsize),
      .pool_mem_arburst_o        (arburst),
      .mem_pool_rvalid_i         (rvalid),
      .pool_mem_rready_o         (rready),
      .mem_pool_rid_i            (rid),
      .mem_pool_rdata_i          (rdata),
      .mem_pool_rresp_i          (rresp),
      .mem_pool_rlast_i          (rlast),
      .mem_pool_ruser_i          (ruser),
      .apb_psel_i                (psel),
      .apb_penable_i             (penable),
      .apb_pwrite_i              (pwrite),
      .apb_paddr_i               (paddr),
      .apb_pwdata_i              (pwdata),
      .apb_pstrb_i               (pstrb),
      .apb_pprot_i               (pprot),
      .apb_prdata_o              (prdata),
      .apb_pready_o              (pready),
      .apb_pslverr_o             (pslverr),
      .pool_irq_o                (irq)
  );

  function automatic string unknown_outputs();
    string names;
    names = "";
    if ($isunknown(read_credit)) names = {names, " pool_host_read_credit_o"};
    if ($isunknown(write_credit)) names = {names, " pool_host_write_credit_o"};
    if ($isunknown(rsp_valid)) names = {names, " pool_host_rsp_valid_o"};
    if ($isunknown(active)) names = {names, " pool_host_active_o"};
    if ($isunknown(awvalid)) names = {names, " pool_mem_awvalid_o"};
    if ($isunknown(wvalid)) names = {names, " pool_mem_wvalid_o"};
    if ($isunknown(bready)) names = {names, " pool_mem_bready_o"};
    if ($isunknown(arvalid)) names = {names, " pool_mem_arvalid_o"};
    if ($isunknown(rready)) names = {names, " pool_mem_rready_o"};
    if ($isunknown(pready)) names = {names, " apb_pready_o"};
    if ($isunknown(pslverr)) names = {names, " apb_pslverr_o"};
    if ($isunknown(irq)) names = {names, " pool_irq_o"};
    return names;
  endfunction

  // The block leaves reset on the second rising edge after rst_n rises. The window opens in
  // the cycle that follows, so its first sample is taken at the end of that cycle.
  logic checking = 1'b0;
  int   cycles_checked = 0;
  int   failures = 0;

  a_control_known :
  assert property (@(posedge clk) checking |-> !$isunknown(
      {
        read_credit,
        write_credit,
        rsp_valid,
        active,
        awvalid,
        wvalid,
        bready,
        arvalid,
        rready,
        pready,
        pslverr,
        irq
      }
  ))
  else begin
    failures++;
    $error("unknown control outputs:%s", unknown_outputs());
  end

  always @(posedge clk) begin
    if (checking) cycles_checked++;
  end

  initial begin
    rst_n        = 1'b0;
    req_valid    = '0;
    req_opcode   = '0;
    req_tag      = '0;
    req_line     = '0;
    req_mask     = '0;
    req_data     = '0;
    req_poison   = '0;
    req_snoop_id = '0;
    rsp_credit   = '0;
    link_up      = '1;
    awready      = '1;
    wready       = '1;
    bvalid       = '0;
    bid          = '0;
    bresp        = '0;
    arready      = '1;
    rvalid       = '0;
    rid          = '0;
    rdata        = '0;
    rresp        = '0;
    rlast        = '0;
    ruser        = '0;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    pstrb        = '0;
    pprot        = '0;
    $display("tb_gate_reset: %0d hosts %0d channels %0d trackers %0d records, %0d cycles checked",
             NUM_HOSTS, NUM_CHANNELS, TRACKERS, LOG_RECORDS, CHECK_CYCLES);

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    @(negedge clk);
    checking = 1'b1;
    repeat (CHECK_CYCLES) @(posedge clk);
    @(negedge clk);
    checking = 1'b0;

    if (cycles_checked != CHECK_CYCLES) begin
      failures++;
      $error("%0d cycles checked, expected %0d", cycles_checked, CHECK_CYCLES);
    end
    if (active == '0) begin
      failures++;
      $error("no host port became active, so the window missed the end of the map clear");
    end
    if (failures != 0) $fatal(1, "tb_gate_reset: FAILED, %0d failures", failures);
    $display("tb_gate_reset: PASSED, every control output known in %0d cycles out of reset",
             cycles_checked);
    $finish;
  end

endmodule
