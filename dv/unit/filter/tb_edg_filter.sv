module tb_edg_filter;

  // second bench at the small build's size by default
  parameter int unsigned FILTER_SETS = 256;
  parameter int unsigned FILTER_WAYS = 4;
  parameter int unsigned NUM_HOSTS = 2;

  localparam int unsigned QUICK_SETS = 4;
  localparam int unsigned QUICK_WAYS = 2;
  localparam int unsigned QUICK_HOSTS = 4;

  logic        quick_done;
  int unsigned quick_errors;
  int unsigned quick_checks;
  int unsigned quick_missed;
  logic        build_done;
  int unsigned build_errors;
  int unsigned build_checks;
  int unsigned build_missed;

  edg_filter_bench #(
      .FILTER_SETS(QUICK_SETS),
      .FILTER_WAYS(QUICK_WAYS),
      .NUM_HOSTS  (QUICK_HOSTS),
      .LABEL      ("quick")
  ) u_quick (
      .done        (quick_done),
      .errors      (quick_errors),
      .checks      (quick_checks),
      .cover_missed(quick_missed)
  );

  edg_filter_bench #(
      .FILTER_SETS(FILTER_SETS),
      .FILTER_WAYS(FILTER_WAYS),
      .NUM_HOSTS  (NUM_HOSTS),
      .LABEL      ("build")
  ) u_build (
      .done        (build_done),
      .errors      (build_errors),
      .checks      (build_checks),
      .cover_missed(build_missed)
  );

  initial begin
    wait (quick_done === 1'b1 && build_done === 1'b1);
    $display("quick bench %0dx%0d, %0d hosts: %0d checks, %0d errors, %0d cover points missed",
             QUICK_SETS, QUICK_WAYS, QUICK_HOSTS, quick_checks, quick_errors, quick_missed);
    $display("build bench %0dx%0d, %0d hosts: %0d checks, %0d errors, %0d cover points missed",
             FILTER_SETS, FILTER_WAYS, NUM_HOSTS, build_checks, build_errors, build_missed);
    if (quick_errors == 0 && build_errors == 0 && quick_missed == 0 && build_missed == 0
        && quick_checks > 0 && build_checks > 0) begin
      $display("TEST tb_edg_filter PASSED");
      $finish;
    end
    $fatal(1, "TEST tb_edg_filter FAILED");
  end

endmodule
