// Top-level tests of loss recovery corners
package nv_tb_recovery_pkg;
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
  import nv_tb_host_pkg::*;
  import nv_tb_link_pkg::*;
  import nv_tb_tests_pkg::*;
  import nv_tb_directed_pkg::*;
  import nv_tb_errors_pkg::*;

  class nv_tb_recovery extends nv_tb_errors;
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
