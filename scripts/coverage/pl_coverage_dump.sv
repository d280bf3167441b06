// Coverage data of one run

// Bound into the top of every instrumented testbench. The C++ harnesses have their own
// main, which never writes the counts, so the final block writes them for every build.
module pl_coverage_dump;
  import "DPI-C" context function void pl_coverage_open();
  import "DPI-C" context function void pl_coverage_write();

  initial pl_coverage_open();

  final pl_coverage_write();
endmodule

bind `PL_COVERAGE_TOP pl_coverage_dump u_coverage_dump ();
