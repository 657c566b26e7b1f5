module tb_edg_tracker;

  // the small build's entry count is a power of two, the large build's is not
  tb_edg_tracker_bench #(
      .NUM_HOSTS(2),
      .TRACKERS (64)
  ) u_small ();

  tb_edg_tracker_bench #(
      .NUM_HOSTS(8),
      .TRACKERS (192)
  ) u_large ();

  // a build without the filter keeps the tracker of a block without coherent sharing
  tb_edg_tracker_bench #(
      .NUM_HOSTS(2),
      .TRACKERS (64),
      .COHERENT (1'b0)
  ) u_plain ();

  tb_edg_tracker_coherent_bench #(
      .NUM_HOSTS(2),
      .TRACKERS (64)
  ) u_coherent_small ();

  tb_edg_tracker_coherent_bench #(
      .NUM_HOSTS   (8),
      .TRACKERS    (192),
      .NUM_CHANNELS(4),
      .CHANNEL     (2)
  ) u_coherent_large ();

  initial begin
    wait (u_small.finished && u_large.finished && u_plain.finished && u_coherent_small.finished &&
          u_coherent_large.finished);
    if (u_small.errors + u_large.errors + u_plain.errors + u_coherent_small.errors +
        u_coherent_large.errors != 0)
      $fatal(1, "tb_edg_tracker FAILED");
    $display("tb_edg_tracker PASSED");
    $finish;
  end

endmodule
