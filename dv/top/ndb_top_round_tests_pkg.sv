// Top-level tests of round judgement at the port cycle edges

package ndb_top_round_tests_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_scoreboard_pkg::*;
  import ndb_top_env_pkg::*;
  import ndb_top_tests_pkg::*;

  class ndb_top_round_tests extends ndb_top_tests;

    function new(ndb_top_env environment);
      super.new(environment);
    endfunction

    static function bit handles(string name);
      return 0;
    endfunction

    task run_test(string name);
      env.test_name = name;
      env.sb.error($sformatf("unknown test '%s'", name));
      env.finish();
    endtask

  endclass

endpackage
