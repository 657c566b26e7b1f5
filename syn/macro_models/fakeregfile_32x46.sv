module fakeregfile_32x46 (
    input  logic          wclk,
    input  logic          rclk,
    input  logic          wen_in,
    input  logic [ 5-1:0] waddr_in,
    input  logic [46-1:0] wdata_in,
    input  logic [46-1:0] wmask_in,
    input  logic          ren_in,
    input  logic [ 5-1:0] raddr_in,
    output logic [46-1:0] rdata_out
);

  logic [46-1:0] storage[32];

  always_ff @(posedge wclk) begin
    if (wen_in) storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= storage[raddr_in];
  end

endmodule
