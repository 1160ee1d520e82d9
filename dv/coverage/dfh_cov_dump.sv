module dfh_cov_dump;

  import "DPI-C" function void dfh_cov_write(input string test);

  string test;

  // counts are written only when the testbench calls final()
  final begin
    if (!$value$plusargs("test=%s", test)) test = "unnamed";
    dfh_cov_write(test);
  end

endmodule

bind dfh_top dfh_cov_dump u_cov_dump ();
