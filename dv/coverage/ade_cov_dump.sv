// ============================================================================
// ade_cov_dump.sv : writes coverage counts at the end of a test
// ============================================================================

module ade_cov_dump;

  import "DPI-C" function void ade_cov_write(input string name);

  string test_name;
  int    seed;

  // The testbench never writes the counts itself, and they are lost once its
  // model and context are deleted, so the final block writes them first.
  final begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unit";
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    ade_cov_write($sformatf("%s_%0d", test_name, seed));
  end

endmodule
