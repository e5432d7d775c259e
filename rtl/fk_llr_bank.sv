module fk_llr_bank
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  logic     clk,
    input  logic     read_en,
    input  addr_t    read_addr,
    output llr_vec_t read_data,
    input  logic     write_en,
    input  addr_t    write_addr,
    input  llr_vec_t write_data
);

  llr_vec_t [Z-1:0] entry;
  llr_vec_t         stored;
  logic             forward;

  // entries
  for (genvar index = 0; index < Z; index++) begin : g_entry
    always_ff @(posedge clk) begin
      if (write_en && write_addr == addr_t'(index)) begin
        entry[index] <= write_data;
      end
    end
  end

  // an address past the last entry reads zero
  always_comb begin
    stored = '0;
    for (int index = 0; index < Z; index++) begin
      if (read_addr == addr_t'(index)) begin
        stored = stored | entry[index];
      end
    end
  end

  // The word is read in the cycle of its address and registered. A write at
  // the same edge is forwarded, so the register holds what a read of the
  // entries after that edge would give, and the hazard spacing is unchanged.
  assign forward = write_en && write_addr == read_addr;

  always_ff @(posedge clk) begin
    if (read_en) begin
      read_data <= forward ? write_data : stored;
    end
  end

endmodule
