module edg_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic [1:0] stages_q;

  // asserted asynchronously, released after two edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stages_q <= '0;
    else stages_q <= {stages_q[0], 1'b1};
  end

  assign rst_sync_n = stages_q[1];

endmodule
