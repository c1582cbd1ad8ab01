package fl_tb_tests_regs_pkg;
  import fl_tb_pkg::*;
  import fl_tb_tests_pkg::*;
  import fl_tb_tests_stress_pkg::*;

  class fl_tests_regs extends fl_tests_stress;

    function new(virtual fl_core_if core, virtual fl_apb_if apbif);
      super.new(core, apbif);
    endfunction

    task automatic run(string test);
      case (base_name(test))
        default: super.run(test);
      endcase
    endtask
  endclass
endpackage
