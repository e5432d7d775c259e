module fk_cn_two_min
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  logic               clk,
    input  logic  [NB_MAX-1:0] lane_en_s4,
    input  msg_t  [NB_MAX-1:0] v2c_s4,
    output msg_t               min1_s5,
    output lane_t              pos_s5,
    output msg_t               min2_s6
);

  // four-way matches, and an eight-way match at the top for an odd lane width
  localparam int unsigned LEVELS = LANE_W / 2;
  localparam int unsigned TOP_W = LANE_W - 2 * (LEVELS - 1);
  localparam int unsigned LEAVES = 1 << LANE_W;
  localparam int unsigned KEY_W = MSG_W + 1;
  localparam int unsigned WAYS = 1 << TOP_W;

  function automatic int unsigned ways(int unsigned level);
    return (level == LEVELS - 1) ? WAYS : 4;
  endfunction

  // lane index bits below a node of the level
  function automatic int unsigned span_w(int unsigned level);
    return 2 * level + ((level == LEVELS - 1) ? TOP_W : 2);
  endfunction

  typedef logic [KEY_W-1:0] key_t;
  typedef key_t [LEVELS-1:0] runner_t;

  msg_t    [LEAVES-1:0] value;
  logic    [LEAVES-1:0] live;
  lane_t   [LEAVES-1:0] leaf;
  runner_t [LEAVES-1:0] runner;
  runner_t              runner_s5;
  key_t    [LEVELS-1:0] rest;

  // first stage, a tree of matches over the lanes
  always_comb begin
    for (int unsigned slot = 0; slot < LEAVES; slot++) begin
      value[slot]  = '1;
      live[slot]   = 1'b0;
      leaf[slot]   = lane_t'(slot);
      runner[slot] = '1;
    end
    for (int unsigned lane = 0; lane < NB_MAX; lane++) begin
      value[lane] = v2c_s4[lane];
      live[lane]  = lane_en_s4[lane];
    end

    // Enabled lanes are always the lowest ones, so a group is live exactly
    // when its first lane is enabled, and a higher group that is not live
    // ranks behind a lower one. The enables then meet each compare at its
    // output instead of at the leaves. A runner-up carries its live flag as
    // the top key bit into the second stage.
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned node = 0; node < (LEAVES >> span_w(level)); node++) begin
        logic    [WAYS-1:0][WAYS-1:0] ahead;
        logic    [WAYS-1:0]           first;
        logic    [WAYS-1:0]           second;
        msg_t                         best;
        key_t                         next;
        lane_t                        best_leaf;
        runner_t                      best_runner;
        int unsigned                  base;

        // a smaller value ranks ahead, a tie keeps the lower lane
        base  = ways(level) * node;
        ahead = '0;
        for (int unsigned low = 0; low < ways(level); low++) begin
          for (int unsigned high = low + 1; high < ways(level); high++) begin
            ahead[low][high] = !live[base+high] || value[base+low] <= value[base+high];
            ahead[high][low] = !ahead[low][high];
          end
        end

        // rank 0 and rank 1 of the match, one-hot
        first  = '0;
        second = '0;
        for (int unsigned child = 0; child < ways(level); child++) begin
          logic [WAYS-1:0] behind;
          for (int unsigned other = 0; other < WAYS; other++) begin
            behind[other] = ahead[other][child];
          end
          first[child]  = behind == '0;
          second[child] = $onehot(behind);
        end

        best        = '0;
        next        = '0;
        best_leaf   = '0;
        best_runner = '0;
        for (int unsigned child = 0; child < ways(level); child++) begin
          best        = best | ({MSG_W{first[child]}} & value[base+child]);
          best_leaf   = best_leaf | ({LANE_W{first[child]}} & leaf[base+child]);
          best_runner = best_runner | ({$bits(runner_t){first[child]}} & runner[base+child]);
          next        = next | ({KEY_W{second[child]}} & {!live[base+child], value[base+child]});
        end
        best_runner[level] = next;

        value[node]  = best;
        live[node]   = live[base];
        leaf[node]   = best_leaf;
        runner[node] = best_runner;
      end
    end
  end

  always_ff @(posedge clk) begin
    min1_s5   <= value[0];
    pos_s5    <= leaf[0];
    runner_s5 <= runner[0];
  end

  // second stage, the least runner-up along the winner's path
  always_comb begin
    rest = runner_s5;
    for (int unsigned span = 1; span < LEVELS; span = 2 * span) begin
      for (int unsigned node = 0; node + span < LEVELS; node = node + 2 * span) begin
        if (rest[node+span] < rest[node]) begin
          rest[node] = rest[node+span];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    min2_s6 <= rest[0][MSG_W-1:0];
  end

endmodule
