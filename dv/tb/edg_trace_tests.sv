package edg_trace_tests_pkg;
  import edg_tb_pkg::*;
  import edg_env_pkg::*;
  import edg_tests_pkg::*;
  import edg_pool_tests_pkg::*;

  class edg_trace_tests extends edg_pool_tests;

    function new(edg_env env);
      super.new(env);
    endfunction

    virtual task run(string name);
      case (name)
        default: super.run(name);
      endcase
    endtask
  endclass

endpackage
