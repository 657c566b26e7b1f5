module fakeram7_64x256 (
    input  logic           clk,
    input  logic           ce_in,
    input  logic           we_in,
    input  logic [  6-1:0] addr_in,
    input  logic [256-1:0] wd_in,
    output logic [256-1:0] rd_out
);

  logic [256-1:0] storage[64];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) storage[addr_in] <= wd_in;
      else rd_out <= storage[addr_in];
    end
  end

endmodule
