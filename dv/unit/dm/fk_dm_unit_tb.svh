// included in the module body after clk and rst_n are declared

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // reset low for low_edges falling edges, then released for settle_edges more
  task automatic release_reset(int low_edges, int settle_edges);
    repeat (low_edges) @(negedge clk);
    rst_n = 1'b1;
    repeat (settle_edges) @(negedge clk);
  endtask

  // waveform generator of the model
  localparam int SAMPLE_MIN = -(1 << (SAMPLE_W - 1));
  localparam int SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;

  import "DPI-C" function int dm_wave_make(
    input longint seed,
    input real ecn0_db,
    input real freq,
    input real phase,
    input real ppm,
    input real start,
    input real level,
    input int noise_only,
    input int reps,
    input int symbols,
    input int count
  );
  import "DPI-C" function void dm_wave_sample(
    input  int k,
    output int in_i,
    output int in_q
  );

  function automatic void wave_generate(longint wave_seed, real ecn0_db, real freq, real phase,
                                        real ppm, real start, real level, int noise_only,
                                        int reps, int symbols, int count);
    if (dm_wave_make(
            wave_seed, ecn0_db, freq, phase, ppm, start, level, noise_only, reps, symbols, count
        ) != count) begin
      $fatal(1, "%m: waveform generator failed");
    end
  endfunction

  function automatic void wave_read(input int k, output logic signed [SAMPLE_W-1:0] in_i,
                                     output logic signed [SAMPLE_W-1:0] in_q);
    int wave_i;
    int wave_q;
    dm_wave_sample(k, wave_i, wave_q);
    if ((wave_i < SAMPLE_MIN) || (wave_i > SAMPLE_MAX) || (wave_q < SAMPLE_MIN) ||
        (wave_q > SAMPLE_MAX)) begin
      $fatal(1, "%m: waveform sample %0d out of range", k);
    end
    in_i = SAMPLE_W'(wave_i);
    in_q = SAMPLE_W'(wave_q);
  endfunction
