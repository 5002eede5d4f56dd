// Writes the coverage counters when the testbench calls final.
module coverage_writer;

  import "DPI-C" function void coverage_write();

  final coverage_write();

endmodule

bind `COVERAGE_TOP coverage_writer u_coverage_writer ();
