module fk_demod_tb;
  import fk_dm_pkg::*;

  import "DPI-C" function void dmt_begin(
    input int burst_syms,
    input int code_slot
  );
  import "DPI-C" function int dmt_add(
    input int  seed,
    input real ecn0_db,
    input real freq,
    input real ppm,
    input real start,
    input real level,
    input int  symbols,
    input int  count
  );
  import "DPI-C" function int dmt_count_samples();
  import "DPI-C" function int dmt_step(
    input  int k,
    output int in_i,
    output int in_q
  );
  import "DPI-C" function longint dmt_symbol(
    input int field,
    input int index
  );
  import "DPI-C" function longint dmt_burst(input int field);
  import "DPI-C" function longint dmt_counter(input int which);

  // field numbers of the model's symbol and burst records
  localparam int SYM_LAST = 15;
  localparam int SYM_SLOT = 16;
  localparam int SYM_METRIC = 17;
  localparam int BURST_FREQ_EST = 3;
  localparam int BURST_AMPLITUDE = 9;
  localparam int BURST_NOISE_SUM = 10;
  localparam int BURST_GAIN = 12;

  localparam int BURST_SYMS = 12;
  localparam int CODE_SLOT = 1;
  localparam int BURST_SAMPLES = (PRE_REPS_DEFAULT + MARKER_REPS + BURST_SYMS) * PHASES + 900;
  localparam int WATCHDOG_CYCLES = 3 * BURST_SAMPLES + 20_000;
  localparam int DRAIN_CYCLES = 2000;
  localparam int ERROR_PRINTS = 10;
  localparam int RESET_CLOSED_CYCLES = 3;

  logic clk;
  logic rst_n;
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [IN_W-1:0] s_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [OUT_W-1:0] m_axis_tdata;
  logic [0:0] m_axis_tuser;
  logic m_axis_tlast;

  typedef struct {
    logic last;
    logic user;
    logic [OUT_W-1:0] data;
  } beat_t;

  beat_t expected[$];
  int cycles;
  int errors;
  int beats;
  int model_beats;
  int open_count;

  fk_demod dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void mismatch(string what);
    errors++;
    if (errors <= ERROR_PRINTS) $display("fk_demod_tb: mismatch at cycle %0d: %s", cycles, what);
  endfunction

  // watchdog and output monitor
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "fk_demod_tb: watchdog after %0d cycles", cycles);
    // Flops start at random values and only the first clock edge applies a reset level
    // that has no edge of its own, so the handshake before that edge is not taken.
    if (cycles > 0 && m_axis_tvalid && m_axis_tready) begin
      beats <= beats + 1;
      if (expected.size() == 0) begin
        mismatch("beat without a model beat");
      end else begin
        beat_t want;
        want = expected.pop_front();
        if (m_axis_tdata != want.data || m_axis_tlast != want.last ||
            m_axis_tuser[0] != want.user) begin
          mismatch($sformatf(
                   "beat %0d: last %0d user %0d, model last %0d user %0d%s",
                   beats,
                   m_axis_tlast,
                   m_axis_tuser,
                   want.last,
                   want.user,
                   m_axis_tdata != want.data ? ", metrics differ" : ""
                   ));
        end
      end
    end
  end

  // ports closed in reset, in the cycle rst_n rises and in the two cycles after
  always @(posedge clk) begin
    if (!rst_n) begin
      open_count <= 0;
    end else if (open_count < RESET_CLOSED_CYCLES + 1) begin
      open_count <= open_count + 1;
    end
    if (cycles > 0 && (!rst_n || open_count < RESET_CLOSED_CYCLES)) begin
      if (s_axis_tready || m_axis_tvalid || pready) mismatch("a port open during reset");
    end
    if (rst_n && open_count == RESET_CLOSED_CYCLES && !s_axis_tready) begin
      mismatch("s_axis_tready low after reset");
    end
  end

  task automatic apb_access(input logic [APB_ADDR_W-1:0] addr, input bit write,
                            input logic [APB_DATA_W-1:0] data, output logic [APB_DATA_W-1:0] rdata);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    paddr = addr;
    pwrite = write;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    rdata = prdata;
    if (pslverr) mismatch($sformatf("PSLVERR at address %h", addr));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] rdata;
    apb_access(addr, 1'b1, data, rdata);
    if (rdata != '0) mismatch($sformatf("write to %h returned read data %h", addr, rdata));
  endtask

  task automatic apb_check(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] want,
                           input string name);
    logic [APB_DATA_W-1:0] rdata;
    apb_access(addr, 1'b0, '0, rdata);
    if (rdata != want) mismatch($sformatf("%s reads %h, model %h", name, rdata, want));
  endtask

  // one sample a clock, the model run on the same sample
  task automatic feed();
    int count;
    count = dmt_count_samples();
    for (int k = 0; k < count; k++) begin
      int in_i;
      int in_q;
      @(negedge clk);
      if (dmt_step(k, in_i, in_q) != 0) begin
        beat_t want;
        want.last = dmt_symbol(SYM_LAST, 0) != 0;
        want.user = dmt_symbol(SYM_SLOT, 0) != 0;
        for (int row = 0; row < ROWS; row++) begin
          want.data[row*METRIC_W+:METRIC_W] = METRIC_W'(dmt_symbol(SYM_METRIC, row));
        end
        expected.push_back(want);
        model_beats++;
      end
      s_axis_tvalid = 1'b1;
      s_axis_tdata = '0;
      s_axis_tdata[IN_I_LSB+:SAMPLE_W] = in_i[SAMPLE_W-1:0];
      s_axis_tdata[IN_Q_LSB+:SAMPLE_W] = in_q[SAMPLE_W-1:0];
      @(posedge clk);
      if (!s_axis_tready) mismatch("s_axis_tready low while the ports are open");
    end
    @(negedge clk);
    s_axis_tvalid = 1'b0;
  endtask

  initial begin
    rst_n = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = 4'hF;
    pprot = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    m_axis_tready = 1'b1;
    cycles = 0;
    errors = 0;
    beats = 0;
    model_beats = 0;
    open_count = 0;

    dmt_begin(BURST_SYMS, CODE_SLOT);
    if (dmt_add(
            21, 10.0, 0.002, 50.0, 300.3, 0.25, BURST_SYMS, BURST_SAMPLES
        ) == 0 || dmt_add(
            22, 10.0, -0.003, -60.0, 250.7, 0.2, BURST_SYMS, BURST_SAMPLES
        ) == 0) begin
      $fatal(1, "fk_demod_tb: waveform generation failed");
    end

    // a falling edge, so that the asynchronous reset is seen from the start
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (6) @(negedge clk);
    apb_write(ADDR_BURST_SYMS, BURST_SYMS);
    apb_write(ADDR_CODE_SLOT, CODE_SLOT);
    apb_write(ADDR_CTRL, 32'h1);

    feed();
    repeat (DRAIN_CYCLES) @(negedge clk);

    if (expected.size() != 0) mismatch($sformatf("%0d model beats never left", expected.size()));
    if (model_beats != 2 * BURST_SYMS) begin
      mismatch($sformatf("model emitted %0d beats, expected %0d", model_beats, 2 * BURST_SYMS));
    end
    apb_check(ADDR_DETECTS, APB_DATA_W'(dmt_counter(0)), "DETECTS");
    apb_check(ADDR_FALSE_DETECTS, APB_DATA_W'(dmt_counter(1)), "FALSE_DETECTS");
    apb_check(ADDR_BURSTS, APB_DATA_W'(dmt_counter(2)), "BURSTS");
    apb_check(ADDR_OVERFLOWS, '0, "OVERFLOWS");
    apb_check(ADDR_FREQ_EST, APB_DATA_W'(signed'(16'(dmt_burst(BURST_FREQ_EST)))), "FREQ_EST");
    apb_check(ADDR_AMPLITUDE, APB_DATA_W'(dmt_burst(BURST_AMPLITUDE)), "AMPLITUDE");
    apb_check(ADDR_NOISE_SUM, APB_DATA_W'(dmt_burst(BURST_NOISE_SUM) >>> NOISE_SUM_SHIFT),
              "NOISE_SUM");
    apb_check(ADDR_GAIN, APB_DATA_W'(dmt_burst(BURST_GAIN)), "GAIN");
    apb_check(ADDR_STATUS, APB_DATA_W'(STATE_SEARCH), "STATUS");

    $display("fk_demod_tb: %0d beats, %0d from the model, %0d errors, %0d cycles", beats,
             model_beats, errors, cycles);
    if (errors != 0) $fatal(1, "fk_demod_tb: FAILED");
    $display("fk_demod_tb: PASSED");
    $finish;
  end

endmodule
