// The decoder's writer binds to fk_tb, which the simulator would then look up in the
// include path, so the demodulator's testbench has a writer of its own.
module fk_demod_cov_file;
  import "DPI-C" function void fk_cov_file_name();

  initial fk_cov_file_name();
endmodule

bind fk_demod_tb fk_demod_cov_file u_cov_file ();
