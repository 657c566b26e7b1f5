module edg_axi_memory
  import edg_pkg::*;
  import edg_tb_pkg::*;
#(
    parameter int CHANNEL = 0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    awvalid,
    output logic                    awready,
    input  logic [TRACKER_ID_W-1:0] awid,
    input  logic [  AXI_ADDR_W-1:0] awaddr,
    input  logic [             7:0] awlen,
    input  logic [             2:0] awsize,
    input  logic [             1:0] awburst,
    input  logic                    wvalid,
    output logic                    wready,
    input  logic [      DATA_W-1:0] wdata,
    input  logic [      MASK_W-1:0] wstrb,
    input  logic                    wlast,
    input  logic                    wuser,
    output logic                    bvalid,
    input  logic                    bready,
    output logic [TRACKER_ID_W-1:0] bid,
    output logic [             1:0] bresp,
    input  logic                    arvalid,
    output logic                    arready,
    input  logic [TRACKER_ID_W-1:0] arid,
    input  logic [  AXI_ADDR_W-1:0] araddr,
    input  logic [             7:0] arlen,
    input  logic [             2:0] arsize,
    input  logic [             1:0] arburst,
    output logic                    rvalid,
    input  logic                    rready,
    output logic [TRACKER_ID_W-1:0] rid,
    output logic [      DATA_W-1:0] rdata,
    output logic [             1:0] rresp,
    output logic                    rlast,
    output logic                    ruser
);

  import "DPI-C" function int edg_mem_address_open(
    input int     channel,
    input longint address
  );
  import "DPI-C" function void edg_mem_address_taken(
    input int     channel,
    input longint address
  );

  int                       out_of_reset;
  int                       reset_edges;
  logic                     ar_waiting;
  logic                     aw_waiting;
  logic                     w_waiting;
  logic                     r_taken;
  logic                     b_taken;
  logic [             49:0] ar_held;
  logic [             49:0] aw_held;
  logic [DATA_W+MASK_W+1:0] w_held;

  initial begin
    awready      = 1'b0;
    wready       = 1'b0;
    arready      = 1'b0;
    bvalid       = 1'b0;
    rvalid       = 1'b0;
    bid          = '0;
    bresp        = '0;
    rid          = '0;
    rdata        = '0;
    rresp        = '0;
    rlast        = 1'b1;
    ruser        = 1'b0;
    out_of_reset = 0;
    reset_edges  = 0;
    ar_waiting   = 1'b0;
    aw_waiting   = 1'b0;
    w_waiting    = 1'b0;
    r_taken      = 1'b0;
    b_taken      = 1'b0;
  end

  // handshakes, sampled at the edge
  always @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset = 0;
      reset_edges++;
      ar_waiting = 1'b0;
      aw_waiting = 1'b0;
      w_waiting  = 1'b0;
      if (reset_edges > 2 && (awvalid !== 1'b0 || wvalid !== 1'b0 || arvalid !== 1'b0))
        tb_error($sformatf("channel %0d drives an AXI valid in reset", CHANNEL));
    end else begin
      out_of_reset++;
      reset_edges = 0;

      // a valid stays up with a stable payload until it is taken
      if (ar_waiting && (arvalid !== 1'b1 || {arid, araddr} !== ar_held))
        tb_error($sformatf("channel %0d AR dropped or changed before ARREADY", CHANNEL));
      if (aw_waiting && (awvalid !== 1'b1 || {awid, awaddr} !== aw_held))
        tb_error($sformatf("channel %0d AW dropped or changed before AWREADY", CHANNEL));
      if (w_waiting && (wvalid !== 1'b1 || {wdata, wstrb, wlast, wuser} !== w_held))
        tb_error($sformatf("channel %0d W dropped or changed before WREADY", CHANNEL));
      if (out_of_reset > 4 && (rready !== 1'b1 || bready !== 1'b1))
        tb_error($sformatf("channel %0d RREADY or BREADY low out of reset", CHANNEL));

      if (arvalid === 1'b1 && arready) begin
        edg_mem_ar(CHANNEL, int'(arid), longint'(araddr), int'(arlen), int'(arsize), int'(arburst),
                   cycle_now);
        edg_mem_address_taken(CHANNEL, longint'(araddr));
      end
      if (awvalid === 1'b1 && awready) begin
        edg_mem_aw(CHANNEL, int'(awid), longint'(awaddr), int'(awlen), int'(awsize), int'(awburst),
                   cycle_now);
        edg_mem_address_taken(CHANNEL, longint'(awaddr));
      end
      if (wvalid === 1'b1 && awvalid !== 1'b1 && edg_mem_aw_waiting(CHANNEL) == 0)
        tb_error($sformatf("channel %0d presents W before its AW", CHANNEL));
      if (wvalid === 1'b1 && wready)
        edg_mem_w(CHANNEL, wdata, longint'(wstrb), int'(wlast), int'(wuser), cycle_now);
      // outputs change only mid-cycle, so the block sees them stable at the edge
      if (rvalid && rready === 1'b1) begin
        edg_mem_r_pop(CHANNEL, cycle_now);
        r_taken = 1'b1;
      end
      if (bvalid && bready === 1'b1) begin
        edg_mem_b_pop(CHANNEL, cycle_now);
        b_taken = 1'b1;
      end

      ar_waiting = arvalid === 1'b1 && !arready;
      aw_waiting = awvalid === 1'b1 && !awready;
      w_waiting  = wvalid === 1'b1 && !wready;
      ar_held    = {arid, araddr};
      aw_held    = {awid, awaddr};
      w_held     = {wdata, wstrb, wlast, wuser};
      edg_mem_tick(CHANNEL, cycle_now);
    end
  end

  // new readies and beats, driven mid-cycle
  always @(negedge clk) begin
    int              id;
    int              resp;
    int              user;
    bit [DATA_W-1:0] data;
    if (!rst_n) begin
      awready = 1'b0;
      wready  = 1'b0;
      arready = 1'b0;
      rvalid  = 1'b0;
      bvalid  = 1'b0;
      r_taken = 1'b0;
      b_taken = 1'b0;
    end else begin
      if (r_taken) rvalid = 1'b0;
      if (b_taken) bvalid = 1'b0;
      r_taken = 1'b0;
      b_taken = 1'b0;
      // a gated channel holds AR and AW of host commands alone, so W beats and log commands go on
      awready = 1'(edg_mem_ready(CHANNEL, cycle_now)) &&
          edg_mem_address_open(CHANNEL, longint'(awaddr)) != 0;
      arready = 1'(edg_mem_ready(CHANNEL, cycle_now)) &&
          edg_mem_address_open(CHANNEL, longint'(araddr)) != 0;

      // a W is taken only behind its AW, even when both are presented together
      wready = 1'(edg_mem_ready(CHANNEL, cycle_now)) &&
          (edg_mem_aw_waiting(CHANNEL) != 0 || (awvalid === 1'b1 && awready));
      if (!rvalid && edg_mem_r_peek(CHANNEL, id, data, resp, user) != 0) begin
        rvalid = 1'b1;
        rid    = TRACKER_ID_W'(id);
        rdata  = data;
        rresp  = 2'(resp);
        ruser  = 1'(user);
        rlast  = 1'b1;
      end
      if (!bvalid && edg_mem_b_peek(CHANNEL, id, resp) != 0) begin
        bvalid = 1'b1;
        bid    = TRACKER_ID_W'(id);
        bresp  = 2'(resp);
      end
    end
  end

endmodule
