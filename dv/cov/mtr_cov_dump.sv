// Coverage data writer, bound into the top module of every coverage build.

module mtr_cov_dump;
  import "DPI-C" function void mtr_cov_write();

  final mtr_cov_write();
endmodule

`ifdef MTR_COV_BIND
bind `MTR_COV_BIND mtr_cov_dump u_cov_dump ();
`endif
