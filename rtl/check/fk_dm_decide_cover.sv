module fk_dm_decide_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] cordic_job
);

  // job codes in the order of the unit's cordic_job_e
  localparam logic [2:0] JOB_NONE = 3'd0;
  localparam logic [2:0] JOB_SUM = 3'd1;
  localparam logic [2:0] JOB_PEAK = 3'd2;
  localparam logic [2:0] JOB_PHASE = 3'd3;
  localparam logic [2:0] JOB_Z = 3'd4;

  logic in_reset;
  assign in_reset = !rst_n;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (in_reset);

  // CORDIC jobs
  c_job_none :
  cover property (cordic_job == JOB_NONE);

  c_job_sum :
  cover property (cordic_job == JOB_SUM);

  c_job_peak :
  cover property (cordic_job == JOB_PEAK);

  c_job_phase :
  cover property (cordic_job == JOB_PHASE);

  c_job_z :
  cover property (cordic_job == JOB_Z);

  // job changes
  c_none_to_sum :
  cover property ($past(cordic_job) == JOB_NONE && cordic_job == JOB_SUM);

  c_sum_to_peak :
  cover property ($past(cordic_job) == JOB_SUM && cordic_job == JOB_PEAK);

  c_peak_to_none :
  cover property ($past(cordic_job) == JOB_PEAK && cordic_job == JOB_NONE);

  c_none_to_phase :
  cover property ($past(cordic_job) == JOB_NONE && cordic_job == JOB_PHASE);

  c_phase_to_none :
  cover property ($past(cordic_job) == JOB_PHASE && cordic_job == JOB_NONE);

  c_phase_to_z :
  cover property ($past(cordic_job) == JOB_PHASE && cordic_job == JOB_Z);

  c_z_to_none :
  cover property ($past(cordic_job) == JOB_Z && cordic_job == JOB_NONE);

endmodule

bind fk_dm_decide fk_dm_decide_cover u_decide_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .cordic_job(cordic_job_q)
);
