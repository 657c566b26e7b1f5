module fakeregfile_128x64 (
    input  logic          wclk,
    input  logic          rclk,
    input  logic          wen_in,
    input  logic [ 7-1:0] waddr_in,
    input  logic [64-1:0] wdata_in,
    input  logic [64-1:0] wmask_in,
    input  logic          ren_in,
    input  logic [ 7-1:0] raddr_in,
    output logic [64-1:0] rdata_out
);

  logic [64-1:0] storage[128];

  always_ff @(posedge wclk) begin
    if (wen_in) storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= storage[raddr_in];
  end

endmodule
