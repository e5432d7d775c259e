module fk_dm_regs
  import fk_dm_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            ports_open,
    input  logic          [ APB_ADDR_W-1:2] word_addr,
    input  logic                            psel,
    input  logic                            penable,
    input  logic                            pwrite,
    input  logic          [ APB_DATA_W-1:0] pwdata,
    input  logic          [            3:0] pstrb,
    output logic          [ APB_DATA_W-1:0] prdata,
    output logic                            pready,
    output logic                            pslverr,
    input  dm_state_e                       ctrl_regs_state,
    input  logic                            ctrl_regs_load_status,
    input  logic signed   [ FREQ_EST_W-1:0] ctrl_regs_freq_est,
    input  logic          [AMPLITUDE_W-1:0] ctrl_regs_amplitude,
    input  logic          [    NOISE_W-1:0] ctrl_regs_noise_sum,
    input  logic          [     GAIN_W-1:0] ctrl_regs_gain,
    input  logic          [            3:0] ctrl_regs_count,
    output logic                            regs_ctrl_enable_next,
    output logic                            regs_ctrl_restart,
    output dm_burst_cfg_t                   regs_ctrl_config,
    output logic          [     REPS_W-1:0] regs_ctrl_det_reps,
    output logic          [   THRESH_W-1:0] regs_ctrl_thresh
);

  localparam logic [APB_DATA_W-1:0] GAIN_FIELDS = 32'h1F0F_1F0F;

  // counter index, as ctrl_regs_count
  localparam int unsigned COUNT_DETECTS = 0;
  localparam int unsigned COUNT_FALSE_DETECTS = 1;
  localparam int unsigned COUNT_BURSTS = 2;
  localparam int unsigned COUNT_OVERFLOWS = 3;

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_BURST_SYMS,
    SEL_CODE_SLOT,
    SEL_PRE_REPS,
    SEL_DET_REPS,
    SEL_PULL_REPS,
    SEL_AMP_REPS,
    SEL_THRESH,
    SEL_TIMING_ACQ,
    SEL_TIMING_TRK,
    SEL_CARRIER_ACQ,
    SEL_CARRIER_TRK,
    SEL_STATUS,
    SEL_FREQ_EST,
    SEL_AMPLITUDE,
    SEL_NOISE_SUM,
    SEL_GAIN,
    SEL_DETECTS,
    SEL_FALSE_DETECTS,
    SEL_BURSTS,
    SEL_OVERFLOWS
  } reg_sel_e;

  typedef logic [COUNT_W-1:0] count_t;

  // request decode
  logic [APB_ADDR_W-1:0] byte_addr;
  reg_sel_e sel;
  logic wdata_ok;
  logic read_only;
  logic bad_request;
  logic enable_set;

  // request registered for the access phase
  reg_sel_e sel_q;
  logic write_q;
  logic bad_request_q;
  logic enable_set_q;

  // access phase
  logic access_q;
  logic refused;
  logic access_error;
  logic write_fire;
  logic [APB_DATA_W-1:0] live_rdata;

  // registers
  logic enable_q;
  burst_syms_t burst_syms_q;
  logic code_slot_q;
  logic [PRE_REPS_W-1:0] pre_reps_q;
  logic [REPS_W-1:0] det_reps_q;
  logic [REPS_W-1:0] pull_reps_q;
  logic [REPS_W-1:0] amp_reps_q;
  logic [THRESH_W-1:0] thresh_q;
  logic [APB_DATA_W-1:0] timing_acq_q;
  logic [APB_DATA_W-1:0] timing_trk_q;
  logic [APB_DATA_W-1:0] carrier_acq_q;
  logic [APB_DATA_W-1:0] carrier_trk_q;
  logic signed [FREQ_EST_W-1:0] freq_est_q;
  logic [AMPLITUDE_W-1:0] amplitude_q;
  logic [APB_DATA_W-1:0] noise_sum_q;
  logic [GAIN_W-1:0] gain_q;

  // counters
  count_t [3:0] count_value;

  assign byte_addr = {word_addr, 2'b00};

  // register select
  always_comb begin
    case (byte_addr)
      ADDR_ID: sel = SEL_ID;
      ADDR_CTRL: sel = SEL_CTRL;
      ADDR_BURST_SYMS: sel = SEL_BURST_SYMS;
      ADDR_CODE_SLOT: sel = SEL_CODE_SLOT;
      ADDR_PRE_REPS: sel = SEL_PRE_REPS;
      ADDR_DET_REPS: sel = SEL_DET_REPS;
      ADDR_PULL_REPS: sel = SEL_PULL_REPS;
      ADDR_AMP_REPS: sel = SEL_AMP_REPS;
      ADDR_THRESH: sel = SEL_THRESH;
      ADDR_TIMING_ACQ: sel = SEL_TIMING_ACQ;
      ADDR_TIMING_TRK: sel = SEL_TIMING_TRK;
      ADDR_CARRIER_ACQ: sel = SEL_CARRIER_ACQ;
      ADDR_CARRIER_TRK: sel = SEL_CARRIER_TRK;
      ADDR_STATUS: sel = SEL_STATUS;
      ADDR_FREQ_EST: sel = SEL_FREQ_EST;
      ADDR_AMPLITUDE: sel = SEL_AMPLITUDE;
      ADDR_NOISE_SUM: sel = SEL_NOISE_SUM;
      ADDR_GAIN: sel = SEL_GAIN;
      ADDR_DETECTS: sel = SEL_DETECTS;
      ADDR_FALSE_DETECTS: sel = SEL_FALSE_DETECTS;
      ADDR_BURSTS: sel = SEL_BURSTS;
      ADDR_OVERFLOWS: sel = SEL_OVERFLOWS;
      default: sel = SEL_NONE;
    endcase
  end

  // write value, range and sum checks
  // The registers change only by APB, so the checks made in the setup phase
  // still hold in the access phase.
  always_comb begin
    case (sel)
      SEL_CTRL: wdata_ok = pwdata[APB_DATA_W-1:1] == '0;
      SEL_BURST_SYMS: begin
        wdata_ok = pwdata[APB_DATA_W-1:BURST_SYMS_W] == '0 && pwdata[BURST_SYMS_W-1:0] != '0 &&
            pwdata[BURST_SYMS_W-1:0] <= BURST_SYMS_W'(BURST_SYMS_MAX);
      end
      SEL_CODE_SLOT: wdata_ok = pwdata[APB_DATA_W-1:1] == '0;
      SEL_PRE_REPS: begin
        wdata_ok = pwdata[APB_DATA_W-1:PRE_REPS_W] == '0 &&
            reps_ok(pwdata[PRE_REPS_W-1:0], det_reps_q, pull_reps_q, amp_reps_q);
      end
      SEL_DET_REPS: begin
        wdata_ok = pwdata[APB_DATA_W-1:REPS_W] == '0 && pwdata[REPS_W-1:0] != '0 && !enable_q &&
            reps_ok(pre_reps_q, pwdata[REPS_W-1:0], pull_reps_q, amp_reps_q);
      end
      SEL_PULL_REPS: begin
        wdata_ok = pwdata[APB_DATA_W-1:REPS_W] == '0 && pwdata[REPS_W-1:0] != '0 &&
            reps_ok(pre_reps_q, det_reps_q, pwdata[REPS_W-1:0], amp_reps_q);
      end
      SEL_AMP_REPS: begin
        wdata_ok = pwdata[APB_DATA_W-1:REPS_W] == '0 && pwdata[REPS_W-1:0] != '0 &&
            reps_ok(pre_reps_q, det_reps_q, pull_reps_q, pwdata[REPS_W-1:0]);
      end
      SEL_THRESH: wdata_ok = pwdata[APB_DATA_W-1:THRESH_W] == '0;
      SEL_TIMING_ACQ, SEL_TIMING_TRK, SEL_CARRIER_ACQ, SEL_CARRIER_TRK: begin
        wdata_ok = (pwdata & ~GAIN_FIELDS) == '0;
      end
      default: wdata_ok = 1'b1;
    endcase
  end

  assign read_only = sel inside {SEL_ID, SEL_STATUS, SEL_FREQ_EST, SEL_AMPLITUDE, SEL_NOISE_SUM,
                                 SEL_GAIN, SEL_DETECTS, SEL_FALSE_DETECTS, SEL_BURSTS,
                                 SEL_OVERFLOWS};
  assign bad_request = sel == SEL_NONE || (pwrite && (read_only || pstrb != 4'hF || !wdata_ok));

  // setting ENABLE is also checked against the state in the access phase
  assign enable_set = pwrite && sel == SEL_CTRL && pwdata[0] && !enable_q;

  always_ff @(posedge clk) begin
    if (psel) begin
      sel_q <= sel;
      write_q <= pwrite;
      bad_request_q <= bad_request;
      enable_set_q <= enable_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= 1'b0;
    end else begin
      access_q <= psel && !(penable && pready);
    end
  end

  assign pready = access_q && ports_open;
  assign refused = enable_set_q && ctrl_regs_state != STATE_IDLE;
  assign access_error = bad_request_q || refused;
  assign pslverr = pready && access_error;
  assign write_fire = pready && psel && penable && write_q && !access_error;

  // read mux
  always_comb begin
    live_rdata = '0;
    case (sel_q)
      SEL_ID: live_rdata = ID_VALUE;
      SEL_CTRL: live_rdata[0] = enable_q;
      SEL_BURST_SYMS: live_rdata[BURST_SYMS_W-1:0] = burst_syms_q;
      SEL_CODE_SLOT: live_rdata[0] = code_slot_q;
      SEL_PRE_REPS: live_rdata[PRE_REPS_W-1:0] = pre_reps_q;
      SEL_DET_REPS: live_rdata[REPS_W-1:0] = det_reps_q;
      SEL_PULL_REPS: live_rdata[REPS_W-1:0] = pull_reps_q;
      SEL_AMP_REPS: live_rdata[REPS_W-1:0] = amp_reps_q;
      SEL_THRESH: live_rdata[THRESH_W-1:0] = thresh_q;
      SEL_TIMING_ACQ: live_rdata = timing_acq_q;
      SEL_TIMING_TRK: live_rdata = timing_trk_q;
      SEL_CARRIER_ACQ: live_rdata = carrier_acq_q;
      SEL_CARRIER_TRK: live_rdata = carrier_trk_q;
      SEL_STATUS: live_rdata[STATE_W-1:0] = ctrl_regs_state;
      SEL_FREQ_EST: live_rdata = APB_DATA_W'(freq_est_q);
      SEL_AMPLITUDE: live_rdata[AMPLITUDE_W-1:0] = amplitude_q;
      SEL_NOISE_SUM: live_rdata = noise_sum_q;
      SEL_GAIN: live_rdata[GAIN_W-1:0] = gain_q;
      SEL_DETECTS: live_rdata = count_value[COUNT_DETECTS];
      SEL_FALSE_DETECTS: live_rdata = count_value[COUNT_FALSE_DETECTS];
      SEL_BURSTS: live_rdata = count_value[COUNT_BURSTS];
      SEL_OVERFLOWS: live_rdata = count_value[COUNT_OVERFLOWS];
      default: live_rdata = '0;
    endcase
  end

  assign prdata = (pready && !write_q && !access_error) ? live_rdata : '0;

  // written registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      burst_syms_q <= BURST_SYMS_W'(BURST_SYMS_DEFAULT);
      code_slot_q <= 1'b0;
      pre_reps_q <= PRE_REPS_W'(PRE_REPS_DEFAULT);
      det_reps_q <= REPS_W'(DET_REPS_DEFAULT);
      pull_reps_q <= REPS_W'(PULL_REPS_DEFAULT);
      amp_reps_q <= REPS_W'(AMP_REPS_DEFAULT);
      thresh_q <= THRESH_W'(THRESH_DEFAULT);
      timing_acq_q <= TIMING_ACQ_DEFAULT;
      timing_trk_q <= TIMING_TRK_DEFAULT;
      carrier_acq_q <= CARRIER_ACQ_DEFAULT;
      carrier_trk_q <= CARRIER_TRK_DEFAULT;
    end else if (write_fire) begin
      case (sel_q)
        SEL_CTRL: enable_q <= pwdata[0];
        SEL_BURST_SYMS: burst_syms_q <= pwdata[BURST_SYMS_W-1:0];
        SEL_CODE_SLOT: code_slot_q <= pwdata[0];
        SEL_PRE_REPS: pre_reps_q <= pwdata[PRE_REPS_W-1:0];
        SEL_DET_REPS: det_reps_q <= pwdata[REPS_W-1:0];
        SEL_PULL_REPS: pull_reps_q <= pwdata[REPS_W-1:0];
        SEL_AMP_REPS: amp_reps_q <= pwdata[REPS_W-1:0];
        SEL_THRESH: thresh_q <= pwdata[THRESH_W-1:0];
        SEL_TIMING_ACQ: timing_acq_q <= pwdata;
        SEL_TIMING_TRK: timing_trk_q <= pwdata;
        SEL_CARRIER_ACQ: carrier_acq_q <= pwdata;
        SEL_CARRIER_TRK: carrier_trk_q <= pwdata;
        default: ;
      endcase
    end
  end

  assign regs_ctrl_enable_next = (write_fire && sel_q == SEL_CTRL) ? pwdata[0] : enable_q;
  assign regs_ctrl_restart = write_fire && enable_set_q;
  assign regs_ctrl_det_reps = det_reps_q;
  assign regs_ctrl_thresh = thresh_q;

  // configuration as the control samples it at detection
  // the reserved bits of a gain word are refused on write, so they are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dm_loop_gains_t gains_from(logic [APB_DATA_W-1:0] word);
    dm_loop_gains_t gains;
    gains.kp.mant  = word[0+:GAIN_MANT_W];
    gains.kp.shift = word[GAIN_KP_SHIFT_LSB+:GAIN_SHIFT_W];
    gains.ki.mant  = word[GAIN_KI_MANT_LSB+:GAIN_MANT_W];
    gains.ki.shift = word[GAIN_KI_SHIFT_LSB+:GAIN_SHIFT_W];
    return gains;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    regs_ctrl_config.burst_syms = burst_syms_q;
    regs_ctrl_config.code_slot = code_slot_q;
    regs_ctrl_config.pre_reps = pre_reps_q;
    regs_ctrl_config.pull_reps = pull_reps_q;
    regs_ctrl_config.amp_reps = amp_reps_q;
    regs_ctrl_config.timing_acq = gains_from(timing_acq_q);
    regs_ctrl_config.timing_trk = gains_from(timing_trk_q);
    regs_ctrl_config.carrier_acq = gains_from(carrier_acq_q);
    regs_ctrl_config.carrier_trk = gains_from(carrier_trk_q);
  end

  // status of the last burst that entered PAYLOAD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_est_q <= '0;
      amplitude_q <= '0;
      noise_sum_q <= '0;
      gain_q <= '0;
    end else if (ctrl_regs_load_status) begin
      freq_est_q <= ctrl_regs_freq_est;
      amplitude_q <= ctrl_regs_amplitude;
      noise_sum_q <= APB_DATA_W'(ctrl_regs_noise_sum >> NOISE_SUM_SHIFT);
      gain_q <= ctrl_regs_gain;
    end
  end

  // counters
  for (genvar k = 0; k < 4; k++) begin : g_count
    fk_event_counter #(
        .WIDTH(COUNT_W)
    ) u_counter (
        .clk        (clk),
        .rst_n      (rst_n),
        .count_event(ctrl_regs_count[k]),
        .count_value(count_value[k])
    );
  end

endmodule
