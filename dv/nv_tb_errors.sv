// Top-level tests of error classes, counters, registers and resets
package nv_tb_errors_pkg;
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
  import nv_tb_host_pkg::*;
  import nv_tb_link_pkg::*;
  import nv_tb_tests_pkg::*;
  import nv_tb_directed_pkg::*;


  class nv_tb_errors extends nv_tb_directed;
    function new();
      super.new();
    endfunction

    virtual task run_test();
      case (test_name)
        default: super.run_test();
      endcase
    endtask
  endclass

endpackage
