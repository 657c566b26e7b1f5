module fakeram7_256x32 (
    input  logic          clk,
    input  logic          ce_in,
    input  logic          we_in,
    input  logic [ 8-1:0] addr_in,
    input  logic [32-1:0] wd_in,
    output logic [32-1:0] rd_out
);

  logic [32-1:0] storage[256];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) storage[addr_in] <= wd_in;
      else rd_out <= storage[addr_in];
    end
  end

endmodule
