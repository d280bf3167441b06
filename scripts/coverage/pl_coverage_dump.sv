// Coverage dump for C++ harnesses

// The harnesses with their own main never write the coverage counts, so this module,
// bound into their top, writes them from its final block.
module pl_coverage_dump;
  import "DPI-C" context function void pl_coverage_write();

  final pl_coverage_write();
endmodule

bind `PL_COVERAGE_TOP pl_coverage_dump u_coverage_dump ();
