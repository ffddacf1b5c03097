// Top-level tests of rates and recovery at scale
package nv_tb_scale_pkg;
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
  import nv_tb_host_pkg::*;
  import nv_tb_link_pkg::*;
  import nv_tb_tests_pkg::*;
  import nv_tb_directed_pkg::*;
  import nv_tb_recovery_pkg::*;

  class nv_tb_scale extends nv_tb_recovery;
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
