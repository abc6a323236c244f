// Beat loop of the Wiener filter, which turns the forward scan of a beat into the causal sums F.
// Only the last lane feeds back, and the other lanes take the start state from a broadcast register.
// Beside the loop, a second multiply-add on the last lane keeps a copy of the next state rescaled for a
// change of the U shift. A switching beat starts from that copy and a restarted beat from 0.
module cpr_wiener_loop #(
    parameter int unsigned Components = 2,
    parameter int unsigned Lanes      = 48,
    parameter int unsigned EarlyLanes = 16,
    parameter int unsigned ScanWidth  = 24,
    parameter int unsigned ShiftWidth = 4
) (
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    input  logic                                                                advance_i,
    // Beat two stages short of the loop
    input  logic           [ShiftWidth-1:0]                                     next_shift_i,
    input  logic           [ShiftWidth-1:0]                                     next_old_shift_i,
    // Beat one stage short of the loop
    input  logic                                                                next_valid_i,
    input  logic                                                                next_switch_i,
    input  logic                                                                next_restart_i,
    input  cpr_pkg::coef_t [     Lanes-1:0]                                     next_beta_i,
    // Beat in the loop
    input  logic                                                                valid_i,
    input  logic           [Components-1:0][Lanes-1:0][          ScanWidth-1:0] prefix_i,
    output logic           [Components-1:0][Lanes-1:0][cpr_pkg::StateWidth-1:0] state_next_o,
    output logic           [Components-1:0][Lanes-1:0][cpr_pkg::StateWidth-1:0] state_late_o
);

  import cpr_pkg::*;

  localparam int unsigned Distances = 2 ** ShiftWidth;
  localparam int unsigned CopyWidth = StateWidth + CoefWidth + 2;

  typedef logic signed [ScanWidth-1:0] scan_t;
  typedef logic signed [StateWidth-1:0] state_t;
  typedef logic signed [StateWidth:0] loop_sum_t;
  typedef logic signed [StateWidth+CoefWidth:0] product_t;
  typedef logic signed [CopyWidth-1:0] copy_t;
  typedef logic [ShiftWidth-1:0] shift_t;

  typedef scan_t [Components-1:0][Lanes-1:0] scan_row_t;
  typedef state_t [Components-1:0][Lanes-1:0] state_row_t;
  typedef state_t [Components-1:0] state_pair_t;
  typedef loop_sum_t [Components-1:0] loop_sum_pair_t;
  typedef copy_t [Components-1:0] copy_pair_t;
  typedef coef_t [Lanes-1:0] coef_row_t;

  function automatic state_t saturate_state(loop_sum_t value);
    if (value[StateWidth] != value[StateWidth-1]) begin
      return {value[StateWidth], {(StateWidth - 1) {!value[StateWidth]}}};
    end
    return state_t'(value);
  endfunction

  // Rounded product as cpr_mac forms it. A coefficient below 1 keeps it within the state's width.
  function automatic state_t round_product(state_t value, coef_t coef);
    product_t product;
    product = value * $signed({1'b0, coef});
    return state_t'((product + (product_t'(1) <<< (CoefWidth - 1))) >>> CoefWidth);
  endfunction

  scan_row_t prefix;
  state_pair_t state_after;
  state_pair_t broadcast_q;
  state_pair_t broadcast_start;
  coef_row_t loop_beta_q;
  state_pair_t state_q;
  state_pair_t state_start;
  loop_sum_pair_t loop_sum;
  state_row_t state_next;
  state_row_t state_late;

  logic next_shrink;
  logic [Distances-1:0] next_select;
  logic copy_shrink_q;
  logic [Distances-1:0] copy_select_q;
  copy_t copy_round_q;
  copy_t copy_mask_q;
  state_t copy_high_q;
  state_t copy_low_q;
  coef_t copy_coef_q;
  copy_pair_t copy_sum;
  state_pair_t copy_next;
  state_pair_t copy_limit_next;
  logic [Components-1:0] copy_over_next;
  state_pair_t copy_q;
  state_pair_t copy_limit_q;
  logic start_state_q;
  logic broadcast_state_q;
  logic [Components-1:0] start_copy_q;
  logic [Components-1:0] start_limit_q;

  assign prefix = prefix_i;

  // Rescale of the beat that enters the loop next, decoded while it is one stage short of the copy's
  // stage. Distance 0 decodes as a growth by nothing, which leaves the state as it is.
  assign next_shrink = next_shift_i > next_old_shift_i;

  always_comb begin
    next_select = '0;
    for (int distance = 0; distance < Distances; distance++) begin
      if ((next_shrink ? next_shift_i - next_old_shift_i : next_old_shift_i - next_shift_i) ==
          shift_t'(distance)) begin
        next_select[distance] = 1'b1;
      end
    end
  end

  // Loop coefficients
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      loop_beta_q <= next_beta_i;
    end
  end

  // Copy terms for the beat one stage short of the loop. The coefficient is 0 in a gap, so that the copy
  // then rescales the held state, which enters through the addend.
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      copy_shrink_q <= next_shrink;
      copy_select_q <= next_select;
      copy_coef_q   <= next_valid_i ? next_beta_i[Lanes-1] : '0;
      copy_round_q  <= copy_t'(2 ** (CoefWidth - 1));
      copy_high_q   <= state_t'(2 ** (StateWidth - 1) - 1);
      copy_low_q    <= state_t'(-(2 ** (StateWidth - 1)));
      copy_mask_q   <= '0;
      for (int distance = 0; distance < Distances; distance++) begin
        if (next_select[distance]) begin
          if (next_shrink) begin
            copy_round_q <= copy_t'(2 ** (CoefWidth - 1)) + (copy_t'(1) <<< (CoefWidth + distance - 1));
            copy_high_q <= state_t'(1) <<< (StateWidth - 1 - distance);
            copy_low_q <= -(state_t'(1) <<< (StateWidth - 1 - distance));
          end else begin
            copy_mask_q <= '1 <<< (CoefWidth + StateWidth - 1 - distance);
          end
        end
      end
    end
  end

  // Start selects of the beat entering the loop, one-hot and registered so that only the AND-OR of the
  // select sits in front of the multipliers. A restart wins over a switch.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_state_q <= 1'b1;
      broadcast_state_q <= 1'b1;
      start_copy_q <= '0;
      start_limit_q <= '0;
    end else if (advance_i) begin
      start_state_q <= !next_restart_i && !next_switch_i;
      broadcast_state_q <= next_restart_i || !next_switch_i;
      for (int component = 0; component < Components; component++) begin
        start_copy_q[component]  <= !next_restart_i && next_switch_i && !copy_over_next[component];
        start_limit_q[component] <= !next_restart_i && next_switch_i && copy_over_next[component];
      end
    end
  end

  for (genvar component = 0; component < Components; component++) begin : g_loop
    always_comb begin
      state_start[component] = ({StateWidth{start_state_q}} & state_q[component]) |
          ({StateWidth{start_copy_q[component]}} & copy_q[component]) |
          ({StateWidth{start_limit_q[component]}} & copy_limit_q[component]);
    end

    // Lanes from EarlyLanes up to the last but one are needed neither by the loop nor as a successor's
    // look-ahead, so they are formed over the two stages after the loop from registered inputs, off the start
    // select.
    if (EarlyLanes < Lanes - 1) begin : g_late_start
      state_t start_q;

      always_ff @(posedge clk_i) begin
        if (advance_i) begin
          start_q <= broadcast_start[component];
        end
      end
    end

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      loop_sum_t sum;

      if (lane < EarlyLanes || lane == Lanes - 1) begin : g_early
        cpr_mac #(
            .ValueWidth (StateWidth),
            .AddendWidth(ScanWidth),
            .SumWidth   (StateWidth + 1)
        ) u_mac (
            .value_i (lane == Lanes - 1 ? state_start[component] : broadcast_start[component]),
            .coef_i  (loop_beta_q[lane]),
            .addend_i(prefix[component][lane]),
            .sum_o   (sum)
        );

        assign state_next[component][lane] = saturate_state(sum);
        assign state_late[component][lane] = '0;
      end else begin : g_late
        coef_t  beta_q;
        scan_t  prefix_q;
        scan_t  prefix_late_q;
        state_t product_q;

        // Product in the first stage, addend and saturation in the second
        always_ff @(posedge clk_i) begin
          if (advance_i) begin
            beta_q        <= loop_beta_q[lane];
            prefix_q      <= prefix[component][lane];
            prefix_late_q <= prefix_q;
            product_q     <= round_product(g_late_start.start_q, beta_q);
          end
        end

        assign sum = loop_sum_t'(prefix_late_q) + loop_sum_t'(product_q);
        assign state_next[component][lane] = '0;
        assign state_late[component][lane] = saturate_state(sum);
      end

      if (lane == Lanes - 1) begin : g_last
        assign loop_sum[component] = sum;
      end
    end

    // The copy takes the loop's last lane once more, with the rescale's rounding half added beside the
    // product's own. Its shift then only selects bits. The saturation is decided here but applied by the
    // start select, from the loop's wide sum when shrinking and from the copy's own top bits when growing.
    always_comb begin
      copy_t addend;
      copy_t sign;
      addend = valid_i ? copy_t'(prefix[component][Lanes-1]) : copy_t'(state_q[component]);
      copy_sum[component] = copy_t'(state_start[component]) *
          copy_t'($signed({1'b0, copy_coef_q})) + (addend <<< CoefWidth) + copy_round_q;
      sign = {CopyWidth{copy_sum[component][CopyWidth-1]}};

      copy_next[component] = '0;
      for (int distance = 0; distance < Distances; distance++) begin
        if (copy_select_q[distance]) begin
          copy_next[component] = copy_next[component] | (copy_shrink_q ?
              state_t'(copy_sum[component] >>> (CoefWidth + distance)) :
              state_t'((copy_sum[component] >>> CoefWidth) <<< distance));
        end
      end

      if (copy_shrink_q) begin
        copy_over_next[component] = valid_i &&
            (loop_sum[component][StateWidth] != loop_sum[component][StateWidth-1]);
      end else begin
        copy_over_next[component] = |((copy_sum[component] ^ sign) & copy_mask_q);
      end
      copy_limit_next[component] = copy_sum[component][CopyWidth-1] ? copy_low_q : copy_high_q;
    end
  end

  // The lanes other than the last take the start state from a register of their own, so that their fanout
  // stays off the loop. It already holds 0 for a restarted beat.
  always_comb begin
    for (int component = 0; component < Components; component++) begin
      state_after[component] = valid_i ? state_next[component][Lanes-1] : state_q[component];
      broadcast_start[component] = ({StateWidth{broadcast_state_q}} & broadcast_q[component]) |
          ({StateWidth{start_copy_q[component]}} & copy_q[component]) |
          ({StateWidth{start_limit_q[component]}} & copy_limit_q[component]);
    end
  end

  // Loop state and broadcast register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      broadcast_q <= '0;
    end else if (advance_i) begin
      state_q <= state_after;
      broadcast_q <= next_restart_i ? '0 : state_after;
    end
  end

  // Rescaled copy
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      copy_q <= copy_next;
      copy_limit_q <= copy_limit_next;
    end
  end

  assign state_next_o = state_next;
  assign state_late_o = state_late;

  // Assertions
`ifndef SYNTHESIS
  a_state_only_on_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(advance_i && valid_i) |=> $stable(
      state_q
  ));
  a_broadcast_follows_loop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> broadcast_start == state_start);
`endif

endmodule
