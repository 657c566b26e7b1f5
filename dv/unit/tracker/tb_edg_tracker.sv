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

  initial begin
    wait (u_small.finished && u_large.finished);
    if (u_small.errors + u_large.errors != 0) $fatal(1, "tb_edg_tracker FAILED");
    $display("tb_edg_tracker PASSED");
    $finish;
  end

endmodule
