module tb_edg_tracker_ready;

  // the formal build's four entries wrap the order counts often
  tb_edg_tracker_ready_bench #(
      .NUM_HOSTS(2),
      .TRACKERS (4)
  ) u_formal ();

  tb_edg_tracker_ready_bench #(
      .NUM_HOSTS(2),
      .TRACKERS (64)
  ) u_small ();

  tb_edg_tracker_ready_bench #(
      .NUM_HOSTS(8),
      .TRACKERS (192)
  ) u_large ();

  initial begin
    wait (u_formal.finished && u_small.finished && u_large.finished);
    if (u_formal.errors + u_small.errors + u_large.errors != 0) begin
      $fatal(1, "tb_edg_tracker_ready FAILED");
    end
    $display("tb_edg_tracker_ready PASSED");
    $finish;
  end

endmodule
