module tb_edg_replay_sequencer;

  localparam int SOAK_REPLAYS = 60;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  bit          large_finished;
  int unsigned large_failures;
  bit          small_finished;
  int unsigned small_failures;

  // a channel of the large build with a non-zero number, and the one channel of the small build
  edg_replay_bench #(
      .NUM_HOSTS   (8),
      .NUM_CHANNELS(4),
      .CHANNEL     (2),
      .SOAK_REPLAYS(SOAK_REPLAYS)
  ) u_large (
      .clk     (clk),
      .finished(large_finished),
      .failures(large_failures)
  );

  edg_replay_bench #(
      .NUM_HOSTS   (2),
      .NUM_CHANNELS(1),
      .CHANNEL     (0),
      .SOAK_REPLAYS(SOAK_REPLAYS)
  ) u_small (
      .clk     (clk),
      .finished(small_finished),
      .failures(small_failures)
  );

  initial begin
    wait (large_finished && small_finished);
    if (large_failures != 0 || small_failures != 0) begin
      $fatal(1, "replay sequencer testbench failed: %0d and %0d failures", large_failures,
             small_failures);
    end
    $display("replay sequencer testbench passed");
    $finish;
  end

endmodule
