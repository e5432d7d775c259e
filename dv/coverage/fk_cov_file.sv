module fk_cov_file;
  import "DPI-C" function void fk_cov_file_name();

  initial fk_cov_file_name();
endmodule

bind fk_tb fk_cov_file u_cov_file ();
