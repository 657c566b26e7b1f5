module edg_formal_free_ingress
  import edg_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 2
) (
    input logic clk,
    input logic rst_n,

    // any behaviour of a host port and its ingress without the filter
    input  queue_head_t     [NUM_CHANNELS-1:0] free_head_i,
    input  wdata_t          [NUM_CHANNELS-1:0] free_wdata_i,
    input  error_response_t                    free_error_i,
    input  logic                               free_fatal_i,
    input  logic                               free_active_i,
    output queue_head_t     [NUM_CHANNELS-1:0] ingress_arbiter_head_o,
    output wdata_t          [NUM_CHANNELS-1:0] ingress_tracker_wdata_o,
    output error_response_t                    ingress_response_error_o,
    output logic                               ingress_fatal_o,
    output logic                               pool_host_active_o
);

  assign ingress_arbiter_head_o   = free_head_i;
  assign ingress_tracker_wdata_o  = free_wdata_i;
  assign ingress_response_error_o = free_error_i;
  assign ingress_fatal_o          = free_fatal_i;
  assign pool_host_active_o       = free_active_i;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (rst_n) begin
        assume (free_head_i[c].header.opcode inside {OP_RD, OP_WR, OP_WRM});
        assume (!free_head_i[c].header.coherent);
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_clock;
  assign unused_clock = clk;
  // verilator lint_on UNUSEDSIGNAL

endmodule
