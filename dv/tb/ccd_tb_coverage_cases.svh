// ============================================================================
// ccd_tb_coverage_cases.svh  Directed cases for the coverage plan
// ============================================================================

  task automatic run_coverage_case(input string name, output int min_maps);
    min_maps = 0;
    case (name)
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask
