// Coverage dump at the end of simulation

module hr_coverage_dump;

  import "DPI-C" context function void hr_coverage_write();

  // Write the counters while the model still holds them
  // The harness deletes the model before it exits, so the final blocks are the last point at
  // which every counter is still readable.
  final hr_coverage_write();

endmodule

bind `HR_COVERAGE_TOP hr_coverage_dump u_coverage_dump ();
