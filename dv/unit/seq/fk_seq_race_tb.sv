`timescale 1ns / 1ps

module fk_seq_race_tb
  import fk_cfg_pkg::*;
  import fk_pkg::*;
;

  localparam realtime PERIOD = 10.416ns;
  localparam realtime DRIVE = 1ns;
  localparam int unsigned SLOT_BYTES = 'h2000;
  localparam int unsigned SHIFT_BASE = 'h400;
  localparam int unsigned MULT_BASE = 'h1000;
  localparam int unsigned SETTLE_CYCLES = 6;
  localparam int unsigned FIELD_W = (ADDR_W > SYM_W) ? ADDR_W : SYM_W;
  localparam int unsigned FIELD_MAX = 2 ** FIELD_W - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [3:0] pstrb = 4'hF;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  code_slot_t [1:0] code_slots;
  logic [ITER_W-1:0] imax;
  logic [TAU_W-1:0] tau;

  fk_seq_regs_unit dut (.*);

  always #(PERIOD / 2) clk = !clk;

  // table contents as written
  addr_t shift_model[2][MB_MAX][NB_MAX];
  sym_t mult_model[2][N_MAX];

  int unsigned seed;
  int first_ps;
  int last_ps;
  int step_ps;
  int offsets;
  int failed_offsets;
  bit load_failed;
  int unsigned outcomes[string];
  int unsigned settled[2];
  logic settled_value;

`ifdef FK_RACE_POSTED_WRITE
  // A setup or hold violation leaves the posted write unknown in the cell
  // model, where the register settles to 0 or 1 within the cycle. It is forced
  // to a drawn value until the tables and the write itself have sampled it.
  initial begin
    forever begin
      @(dut.\u_regs.table_write_q );
      if ($isunknown(dut.\u_regs.table_write_q ) && $realtime > 0) begin
        settled_value = 1'($urandom_range(1));
        settled[settled_value]++;
        force dut.\u_regs.table_write_q  = settled_value;
        $display("SETTLE value=%b time_ps=%0d", settled_value, longint'($realtime / 1ps));
        @(posedge clk);
        #(DRIVE);
        release dut.\u_regs.table_write_q ;
      end
    end
  end
`endif

  function automatic logic [APB_ADDR_W-1:0] shift_addr(int slot, int brow, int lane);
    return APB_ADDR_W'(SLOT_BYTES * (slot + 1) + SHIFT_BASE + 4 * (32 * brow + lane));
  endfunction

  function automatic logic [APB_ADDR_W-1:0] mult_addr(int slot, int index);
    return APB_ADDR_W'(SLOT_BYTES * (slot + 1) + MULT_BASE + 4 * index);
  endfunction

  // setup phase from the next edge, access phase from the one after; the
  // transfer is given up at the edge that ends the access phase, also without
  // pready, as a master in reset would
  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           output logic accepted, output logic refused);
    @(posedge clk);
    #(DRIVE);
    paddr = addr;
    pwdata = data;
    pwrite = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    @(posedge clk);
    #(DRIVE);
    penable = 1'b1;
    @(posedge clk);
    accepted = pready === 1'b1;
    refused = pslverr === 1'b1;
    #(DRIVE);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write_entry(input bit is_shift, input int slot, input int entry,
                             input int value);
    logic accepted;
    logic refused;
    if (is_shift) begin
      apb_write(shift_addr(slot, entry / NB_MAX, entry % NB_MAX), value, accepted, refused);
    end else begin
      apb_write(mult_addr(slot, entry), value, accepted, refused);
    end
    if (!accepted || refused) begin
      $error("write of %s slot %0d entry %0d not accepted (pready %b, pslverr %b)",
             is_shift ? "SHIFT" : "MULT", slot, entry, accepted, refused);
    end
    if (is_shift) begin
      shift_model[slot][entry/NB_MAX][entry%NB_MAX] = addr_t'(value);
    end else begin
      mult_model[slot][entry] = sym_t'(value);
    end
  endtask

  function automatic logic [ADDR_W-1:0] shift_seen(int slot, int brow, int lane);
    return code_slots[slot].shift[brow][lane];
  endfunction

  function automatic logic [SYM_W-1:0] mult_seen(int slot, int index);
    return code_slots[slot].mult[index/Z][index%Z];
  endfunction

  // entries other than the target must hold exactly what was written
  function automatic int others_changed(bit is_shift, int slot, int entry);
    int changed = 0;
    for (int s = 0; s < 2; s++) begin
      for (int b = 0; b < MB_MAX; b++) begin
        for (int j = 0; j < NB_MAX; j++) begin
          if (!(is_shift && s == slot && b * NB_MAX + j == entry) &&
              shift_seen(s, b, j) !== shift_model[s][b][j]) begin
            if (changed < 4) begin
              $display("CHANGED SHIFT slot %0d brow %0d lane %0d: %b, written %b", s, b, j,
                       shift_seen(s, b, j), shift_model[s][b][j]);
            end
            changed++;
          end
        end
      end
      for (int n = 0; n < N_MAX; n++) begin
        if (!(!is_shift && s == slot && n == entry) && mult_seen(s, n) !== mult_model[s][n]) begin
          if (changed < 4) begin
            $display("CHANGED MULT slot %0d index %0d: %b, written %b", s, n, mult_seen(s, n),
                     mult_model[s][n]);
          end
          changed++;
        end
      end
    end
    return changed;
  endfunction

  task automatic reset_release;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (SETTLE_CYCLES) @(posedge clk);
  endtask

  // One write meets a fall of rst_n at offset_ps from the edge that ends its
  // access phase. The entry is first written with a value whose complement
  // is also in range for both tables of gf32, so every bit of the entry
  // changes.
  task automatic race(input int offset_ps, input bit is_shift, output bit failed);
    int slot;
    int entry;
    int old_value;
    int new_value;
    int seen;
    int changed;
    logic [FIELD_W-1:0] raw;
    realtime access_end;
    realtime fall;
    string outcome;
    int unsigned settled_before[2];
    string settle;

    slot = $urandom_range(1);
    entry = is_shift ? $urandom_range(MB_MAX * NB_MAX - 1) : $urandom_range(N_MAX - 1);
    old_value = $urandom_range(FIELD_MAX - 1, 1);
    new_value = FIELD_MAX - old_value;
    write_entry(is_shift, slot, entry, old_value);
    settled_before = settled;

    // the write's access phase ends at the third edge from here
    @(posedge clk);
    access_end = $realtime + 3 * PERIOD;
    fall = access_end + offset_ps * 1ps;
    fork
      begin
        #(fall - $realtime);
        rst_n = 1'b0;
      end
      begin
        logic accepted;
        logic refused;
        if (is_shift) begin
          apb_write(shift_addr(slot, entry / NB_MAX, entry % NB_MAX), new_value, accepted,
                    refused);
        end else begin
          apb_write(mult_addr(slot, entry), new_value, accepted, refused);
        end
      end
    join
    repeat (4) @(posedge clk);
    reset_release();

    raw = is_shift ? FIELD_W'(shift_seen(slot, entry / NB_MAX, entry % NB_MAX)) :
                     FIELD_W'(mult_seen(slot, entry));
    if ($isunknown(raw)) begin
      outcome = "unknown";
    end else begin
      seen = int'(raw);
      outcome = seen == old_value ? "old" : seen == new_value ? "new" : "neither";
    end
    changed = others_changed(is_shift, slot, entry);
    failed = !(outcome == "old" || outcome == "new") || changed != 0;

    // a settled posted write decides the outcome
    if (settled[0] != settled_before[0] || settled[1] != settled_before[1]) begin
      if (settled[0] != settled_before[0] && settled[1] != settled_before[1]) begin
        $error("offset %0d ps: posted write settled twice", offset_ps);
        failed = 1'b1;
      end else if (outcome != (settled[1] != settled_before[1] ? "new" : "old")) begin
        $error("offset %0d ps: posted write settled to %0d, entry %s", offset_ps,
               settled[1] != settled_before[1], outcome);
        failed = 1'b1;
      end
    end
    outcomes[outcome]++;
    settle = settled[1] != settled_before[1] ? "1" : settled[0] != settled_before[0] ? "0" : "none";
    $display("RACE offset_ps=%0d table=%s slot=%0d entry=%0d old=%0d new=%0d seen=%b outcome=%s",
             offset_ps, is_shift ? "SHIFT" : "MULT", slot, entry, old_value, new_value, raw,
             outcome, " settled=%s others_changed=%0d fall_ps=%0d access_end_ps=%0d", settle,
             changed, longint'(fall / 1ps), longint'(access_end / 1ps));
    if (failed) begin
      $error("offset %0d ps, %s slot %0d entry %0d: %s, %0d other entries changed", offset_ps,
             is_shift ? "SHIFT" : "MULT", slot, entry, outcome, changed);
    end

    // fresh start for the next offset
    write_entry(is_shift, slot, entry, old_value);
  endtask

  initial begin
    bit failed;
    bit shift_failed;
    if (!$value$plusargs("SEED=%d", seed) || !$value$plusargs("FIRST_PS=%d", first_ps) ||
        !$value$plusargs("LAST_PS=%d", last_ps) || !$value$plusargs("STEP_PS=%d", step_ps)) begin
      $fatal(1, "+SEED, +FIRST_PS, +LAST_PS and +STEP_PS are needed");
    end
    void'($urandom(seed));
    if (Z != FIELD_MAX || Q - 1 != FIELD_MAX) $fatal(1, "the sweep values are those of gf32");
    if (step_ps <= 0 || last_ps < first_ps || first_ps * 1ps <= -3 * PERIOD) begin
      $fatal(1, "sweep %0d to %0d ps in steps of %0d not possible", first_ps, last_ps, step_ps);
    end

    repeat (4) @(posedge clk);
    reset_release();

    // every entry of both slots, so that a change anywhere shows
    for (int s = 0; s < 2; s++) begin
      for (int e = 0; e < MB_MAX * NB_MAX; e++) write_entry(1'b1, s, e, $urandom_range(Z - 1));
      for (int n = 0; n < N_MAX; n++) write_entry(1'b0, s, n, $urandom_range(Q - 1, 1));
    end
    repeat (2) @(posedge clk);
    if (others_changed(1'b1, -1, -1) != 0) begin
      $error("tables differ from the writes after loading");
      load_failed = 1'b1;
    end
    $display("SWEEP start_ns=%.3f", $realtime / 1ns);

    for (int offset = first_ps; offset <= last_ps; offset += step_ps) begin
      race(offset, 1'b1, shift_failed);
      race(offset, 1'b0, failed);
      offsets++;
      if (failed || shift_failed) failed_offsets++;
    end

    $display("SWEEP end_ns=%.3f", $realtime / 1ns);
    foreach (outcomes[name]) $display("OUTCOME %s %0d", name, outcomes[name]);
    $display("SETTLED zero=%0d one=%0d", settled[0], settled[1]);
    $display("RESULT offsets=%0d failed=%0d", offsets, failed_offsets);
    if (failed_offsets == 0 && !load_failed) $display("TEST race PASSED");
    $finish;
  end

endmodule
