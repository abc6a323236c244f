// Look-ahead Wiener phase filter over the joint fourth-power terms of a beat.
// Each beat runs a forward, a backward and a head Brent-Kung scan, and the beat loop then turns the forward
// scan into the causal sums F with the state carried from beat to beat. The anticausal sums B and the lag
// terms take the head scan and the first F values of the next beat when it arrived near, and are finished
// within the beat otherwise. A restarted beat starts the loop from zero and a switching beat from a copy of
// the state rescaled beside the loop, and neither lends look-ahead.
module cpr_wiener #(
    parameter cpr_pkg::cpr_cfg_t CFG = cpr_pkg::CPR_CFG_DEFAULT,
    parameter type info_t = cpr_beat_pkg::info_t
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    advance_i,
    // verilator lint_off UNUSEDSIGNAL
    input  cpr_pkg::settings_t                      settings_i,
    // verilator lint_on UNUSEDSIGNAL
    input  cpr_pkg::coef_t          [CFG.lanes-1:0] beta_i,
    input  info_t                                   info_i,
    input  logic                                    est_switch_next_i,
    input  cpr_pkg::cplx_term_t     [CFG.lanes-1:0] term_i,
    output info_t                                   info_o,
    output cpr_pkg::cplx_estimate_t [CFG.lanes-1:0] estimate_o
);

  import cpr_pkg::*;

  function automatic int unsigned floor_log2(int unsigned value);
    int unsigned result = 0;
    while ((2 ** (result + 1)) <= value) result++;
    return result;
  endfunction

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned DMax = CFG.d_max;
  localparam int unsigned HeadLanes = DMax + 1;
  localparam int unsigned Components = 2;
  localparam int unsigned Powers = floor_log2(Lanes);

  // Stage plan, in registers counted from the input
  localparam int unsigned WindowDepth = CFG.gap_slack + 1;
  localparam int unsigned ScanStages = 10;
  localparam int unsigned LoopStage = ScanStages + 1;
  localparam int unsigned EarlyLanes = DMax;
  localparam int unsigned WindowStage = 14;
  localparam int unsigned LagStage = WindowStage + 1;
  localparam int unsigned Stages = LatencyWiener;

  // Widths
  localparam int unsigned InputWidth = TermWidth + GuardBits;
  localparam int unsigned ScanWidth = InputWidth + $clog2(Lanes);
  localparam int unsigned BackWidth = ScanWidth + 1;
  localparam int unsigned DiffWidth = StateWidth + 1;
  localparam int unsigned SumWidth = StateWidth + 3;
  localparam int unsigned ShiftWidth = $bits(settings_i.u_shift);
  localparam int unsigned LagWidth = $clog2(DMax + 1);
  localparam int unsigned EstimateShift = GuardBits + 3;

  typedef logic signed [InputWidth-1:0] input_t;
  typedef logic signed [ScanWidth-1:0] scan_t;
  typedef logic signed [BackWidth-1:0] back_t;
  typedef logic signed [StateWidth-1:0] state_t;
  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic [ShiftWidth-1:0] shift_t;
  typedef logic [LagWidth-1:0] lag_t;

  typedef input_t [Components-1:0][Lanes-1:0] input_row_t;
  typedef scan_t [Components-1:0][Lanes-1:0] scan_row_t;
  typedef scan_t [Components-1:0][HeadLanes-1:0] head_row_t;
  typedef back_t [Components-1:0][Lanes-1:0] back_row_t;
  typedef state_t [Components-1:0][Lanes-1:0] state_row_t;
  typedef diff_t [Components-1:0][Lanes-1:0] diff_row_t;
  typedef sum_t [Components-1:0][Lanes-1:0] sum_row_t;
  typedef coef_t [Lanes-1:0] coef_row_t;

  typedef struct packed {
    lag_t      lag;
    shift_t    u_shift;
    coef_row_t beta;
  } coef_set_t;

  localparam coef_set_t CoefSetReset = '{
      lag: (int'(SettingsReset.lag) > DMax) ? lag_t'(DMax) : lag_t'(SettingsReset.lag),
      u_shift: SettingsReset.u_shift,
      beta: '0
  };

  logic active_q;
  coef_set_t [1:0] coef_set_q;
  coef_set_t loaded_set;
  logic input_switch;
  logic input_set;

  logic [Stages:1] valid_q;
  logic [Stages:1] set_q;
  info_t info_q[1:Stages];

  input_row_t term_scaled;
  input_row_t term_late;
  coef_t first_power_q;
  coef_t [Powers-1:0] power_input;
  coef_t [ScanStages-1:1][Powers-1:0] power_q;
  coef_t [ScanStages-1:0][Powers-1:0] power;
  scan_row_t prefix;
  scan_row_t suffix;
  scan_row_t suffix_late;
  head_row_t head;
  head_row_t head_q[LoopStage:WindowStage-2];
  head_row_t head_tap[1:WindowDepth];

  shift_t next_shift;
  shift_t next_old_shift;
  logic next_switch;
  logic next_restart;
  coef_row_t next_beta;
  state_row_t state_next;
  state_row_t state_late;
  state_row_t state_row_q[LoopStage:WindowStage];

  coef_row_t window_beta_q;
  logic window_found;
  logic [1:0] window_offset;
  logic successor_near;
  logic successor_switch;
  logic successor_restart;
  logic look_ahead;
  logic look_ahead_early_q;
  logic [1:0] window_offset_early_q;
  logic [WindowDepth:1] head_select_q;
  head_row_t successor_head;
  back_row_t back_next;
  back_row_t back_q;
  head_row_t successor_head_q;
  logic look_ahead_q;
  logic [1:0] window_offset_q;

  coef_row_t lag_beta;
  lag_t lag_early;
  lag_t [Lanes-1:0] lane_lag_early;
  logic [Lanes-1:0][DMax:0] lag_select_q;
  logic [WindowDepth:1] successor_select_q;
  state_row_t successor_state;
  diff_row_t diff_next;
  diff_row_t diff_q;
  sum_row_t sum_next;
  sum_row_t sum_q;
  coef_row_t lag_coef_next;
  coef_row_t lag_coef_q;

  sum_row_t estimate_sum;
  cplx_estimate_t [Lanes-1:0] estimate_q;

  // Coefficient sets and stage tags
  assign input_switch = info_i.valid && info_i.est_switch;
  assign input_set = active_q ^ input_switch;

  assign loaded_set.lag = (int'(settings_i.lag) > DMax) ? lag_t'(DMax) : lag_t'(settings_i.lag);
  assign loaded_set.u_shift = settings_i.u_shift;
  assign loaded_set.beta = beta_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      coef_set_q <= {2{CoefSetReset}};
      valid_q <= '0;
      set_q <= '0;
    end else if (advance_i) begin
      valid_q <= {valid_q[Stages-1:1], info_i.valid};
      set_q   <= {set_q[Stages-1:1], input_set};
      if (input_switch) begin
        coef_set_q[!active_q] <= loaded_set;
        active_q <= !active_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      info_q[1] <= info_i;
      for (int stage = 2; stage <= Stages; stage++) begin
        info_q[stage] <= info_q[stage-1];
      end
    end
  end

  // Scan weights beta^(2^s) travel with the beat like the coefficient rows of later stages, so that no set
  // tag drives a multiplier. We register the first level's weight a cycle early from modulation removal's
  // early switch flag to keep the select off the first multipliers. This holds only while the register port
  // stays still from the APPLY until the switching beat has passed (asserted below).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_power_q <= CoefSetReset.beta[0];
    end else if (advance_i) begin
      first_power_q <= (est_switch_next_i || input_switch) ? beta_i[0] :
          coef_set_q[active_q].beta[0];
    end
  end

  always_comb begin
    power_input[0] = first_power_q;
    for (int s = 1; s < Powers; s++) begin
      power_input[s] = input_switch ? beta_i[2**s-1] : coef_set_q[active_q].beta[2**s-1];
    end
  end

  assign power = {power_q, power_input};

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      power_q[1] <= power_input;
      for (int stage = 2; stage < ScanStages; stage++) begin
        power_q[stage] <= power_q[stage-1];
      end
      window_beta_q <= coef_set_q[set_q[WindowStage-2]].beta;
    end
  end

  // Scans
  for (genvar component = 0; component < Components; component++) begin : g_scan
    logic [Lanes-1:0][ScanWidth-1:0] forward_in;
    logic [Lanes-1:0][ScanWidth-1:0] forward_out;
    logic [Lanes-1:0][ScanWidth-1:0] backward_in;
    logic [Lanes-1:0][ScanWidth-1:0] backward_out;

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      assign term_scaled[component][lane] = (component == 0) ?
          {term_i[lane].re, GuardBits'(0)} : {term_i[lane].im, GuardBits'(0)};
      assign forward_in[lane] = scan_t'(term_scaled[component][lane]);
      assign backward_in[lane] = scan_t'(term_scaled[component][Lanes-1-lane]);
      assign prefix[component][lane] = forward_out[lane];
      assign suffix[component][lane] = backward_out[Lanes-1-lane];
    end

    cpr_scan #(
        .Lanes (Lanes),
        .Width (ScanWidth),
        .Stages(ScanStages),
        .Powers(Powers)
    ) u_forward (
        .clk_i    (clk_i),
        .advance_i(advance_i),
        .power_i  (power),
        .value_i  (forward_in),
        .value_o  (forward_out)
    );

    cpr_scan #(
        .Lanes (Lanes),
        .Width (ScanWidth),
        .Stages(ScanStages),
        .Powers(Powers)
    ) u_backward (
        .clk_i    (clk_i),
        .advance_i(advance_i),
        .power_i  (power),
        .value_i  (backward_in),
        .value_o  (backward_out)
    );

    // The head scan equals the suffix scan when it spans the whole beat
    if (HeadLanes == Lanes) begin : g_shared_head
      assign head[component] = suffix[component];
    end else begin : g_head
      logic [HeadLanes-1:0][ScanWidth-1:0] head_in;
      logic [HeadLanes-1:0][ScanWidth-1:0] head_out;

      for (genvar lane = 0; lane < HeadLanes; lane++) begin : g_head_lane
        assign head_in[lane] = scan_t'(term_scaled[component][DMax-lane]);
        assign head[component][lane] = head_out[DMax-lane];
      end

      cpr_scan #(
          .Lanes (HeadLanes),
          .Width (ScanWidth),
          .Stages(ScanStages),
          .Powers(Powers)
      ) u_head (
          .clk_i    (clk_i),
          .advance_i(advance_i),
          .power_i  (power),
          .value_i  (head_in),
          .value_o  (head_out)
      );
    end
  end

  cpr_pipe #(
      .Depth (LagStage - 1),
      .data_t(input_row_t)
  ) u_term_pipe (
      .clk_i    (clk_i),
      .advance_i(advance_i),
      .data_i   (term_scaled),
      .data_o   (term_late)
  );

  cpr_pipe #(
      .Depth (WindowStage - 1 - ScanStages),
      .data_t(scan_row_t)
  ) u_suffix_pipe (
      .clk_i    (clk_i),
      .advance_i(advance_i),
      .data_i   (suffix),
      .data_o   (suffix_late)
  );

  // Beat loop
  assign next_shift = coef_set_q[set_q[ScanStages-2]].u_shift;
  assign next_old_shift = coef_set_q[!set_q[ScanStages-2]].u_shift;
  assign next_switch = valid_q[ScanStages-1] && info_q[ScanStages-1].est_switch;
  assign next_restart = valid_q[ScanStages-1] && info_q[ScanStages-1].restart;
  assign next_beta = coef_set_q[set_q[ScanStages-1]].beta;

  cpr_wiener_loop #(
      .Components(Components),
      .Lanes     (Lanes),
      .EarlyLanes(EarlyLanes),
      .ScanWidth (ScanWidth),
      .ShiftWidth(ShiftWidth)
  ) u_loop (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .advance_i       (advance_i),
      .next_shift_i    (next_shift),
      .next_old_shift_i(next_old_shift),
      .next_valid_i    (valid_q[ScanStages-1]),
      .next_switch_i   (next_switch),
      .next_restart_i  (next_restart),
      .next_beta_i     (next_beta),
      .valid_i         (valid_q[ScanStages]),
      .prefix_i        (prefix),
      .state_next_o    (state_next),
      .state_late_o    (state_late)
  );

  // F rows and heads on to the window
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      state_row_q[LoopStage] <= state_next;
      for (int stage = LoopStage + 1; stage <= WindowStage; stage++) begin
        state_row_q[stage] <= state_row_q[stage-1];
      end
      for (int component = 0; component < Components; component++) begin
        for (int lane = EarlyLanes; lane < Lanes - 1; lane++) begin
          state_row_q[LoopStage+2][component][lane] <= state_late[component][lane];
        end
      end
      head_q[LoopStage] <= head;
      for (int stage = LoopStage + 1; stage <= WindowStage - 2; stage++) begin
        head_q[stage] <= head_q[stage-1];
      end
    end
  end

  // Look-ahead window over the beats behind, the first valid one being the successor
  for (genvar offset = 1; offset <= WindowDepth; offset++) begin : g_head_tap
    if (WindowStage - 1 - offset == ScanStages) begin : g_scan_output
      assign head_tap[offset] = head;
    end else begin : g_register
      assign head_tap[offset] = head_q[WindowStage-1-offset];
    end
  end

  // The decision is taken one stage early, because the successor keeps its distance as the pipe advances
  always_comb begin
    window_found  = 1'b0;
    window_offset = '0;
    for (int offset = WindowDepth; offset >= 1; offset--) begin
      if (valid_q[WindowStage-2-offset]) begin
        window_found  = 1'b1;
        window_offset = 2'(offset);
      end
    end

    successor_near = info_q[WindowStage-3].near_tag;
    successor_switch = info_q[WindowStage-3].est_switch;
    successor_restart = info_q[WindowStage-3].restart;
    for (int offset = 2; offset <= WindowDepth; offset++) begin
      if (window_offset == 2'(offset)) begin
        successor_near = info_q[WindowStage-2-offset].near_tag;
        successor_switch = info_q[WindowStage-2-offset].est_switch;
        successor_restart = info_q[WindowStage-2-offset].restart;
      end
    end
    look_ahead = window_found && successor_near && !successor_switch && !successor_restart;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_ahead_early_q <= 1'b0;
      window_offset_early_q <= '0;
      head_select_q <= '0;
    end else if (advance_i) begin
      look_ahead_early_q <= look_ahead;
      window_offset_early_q <= window_offset;
      for (int offset = 1; offset <= WindowDepth; offset++) begin
        head_select_q[offset] <= look_ahead && window_offset == 2'(offset);
      end
    end
  end

  always_comb begin
    successor_head = '0;
    for (int offset = 1; offset <= WindowDepth; offset++) begin
      successor_head = successor_head |
          ({$bits(head_row_t) {head_select_q[offset]}} & head_tap[offset]);
    end
  end

  // Anticausal sums B with the head of the successor
  for (genvar component = 0; component < Components; component++) begin : g_back
    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      cpr_mac #(
          .ValueWidth (ScanWidth),
          .AddendWidth(ScanWidth),
          .SumWidth   (BackWidth)
      ) u_mac (
          .value_i (successor_head[component][0]),
          .coef_i  (window_beta_q[Lanes-1-lane]),
          .addend_i(suffix_late[component][lane]),
          .sum_o   (back_next[component][lane])
      );
    end
  end

  // Lag of each lane, decoded one-hot a stage early together with the successor's offset
  assign lag_early = coef_set_q[set_q[WindowStage-1]].lag;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (look_ahead_early_q || (int'(lag_early) + lane <= Lanes - 1)) begin
        lane_lag_early[lane] = lag_early;
      end else begin
        lane_lag_early[lane] = lag_t'(Lanes - 1 - lane);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_ahead_q <= 1'b0;
      window_offset_q <= '0;
      successor_select_q <= '0;
      lag_select_q <= '0;
    end else if (advance_i) begin
      look_ahead_q <= look_ahead_early_q;
      window_offset_q <= window_offset_early_q;
      for (int offset = 1; offset <= WindowDepth; offset++) begin
        successor_select_q[offset] <= window_offset_early_q == 2'(offset);
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int distance = 0; distance <= DMax; distance++) begin
          lag_select_q[lane][distance] <= lane_lag_early[lane] == lag_t'(distance);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      back_q <= back_next;
      successor_head_q <= successor_head;
    end
  end

  // Lag terms F(n+d) and B(n+d+1) at each lane's lag d
  assign lag_beta = coef_set_q[set_q[WindowStage]].beta;

  always_comb begin
    successor_state = '0;
    for (int offset = 1; offset <= WindowDepth; offset++) begin
      successor_state = successor_state |
          ({$bits(state_row_t) {successor_select_q[offset]}} & state_row_q[WindowStage-offset]);
    end

    for (int lane = 0; lane < Lanes; lane++) begin
      lag_coef_next[lane] = '0;
      for (int distance = 0; distance <= DMax; distance++) begin
        lag_coef_next[lane] = lag_coef_next[lane] |
            ({CoefWidth{lag_select_q[lane][distance]}} & lag_beta[distance]);
      end
    end

    for (int component = 0; component < Components; component++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        state_t far_state;
        back_t  far_back;
        far_state = '0;
        far_back  = '0;
        for (int distance = 0; distance <= DMax; distance++) begin
          if (lane + distance <= Lanes - 1) begin
            far_state = far_state | ({StateWidth{lag_select_q[lane][distance]}} &
                state_row_q[WindowStage][component][lane+distance]);
          end else begin
            far_state = far_state | ({StateWidth{lag_select_q[lane][distance]}} &
                successor_state[component][lane+distance-Lanes]);
          end
          if (lane + distance + 1 <= Lanes - 1) begin
            far_back = far_back | ({BackWidth{lag_select_q[lane][distance]}} &
                back_q[component][lane+distance+1]);
          end else begin
            far_back = far_back | ({BackWidth{lag_select_q[lane][distance]}} &
                back_t'(successor_head_q[component][lane+distance+1-Lanes]));
          end
        end
        diff_next[component][lane] = diff_t'(far_state) - diff_t'(far_back);
        sum_next[component][lane] = sum_t'(state_row_q[WindowStage][component][lane]) +
            sum_t'(back_q[component][lane]) - sum_t'(term_late[component][lane]) +
            sum_t'(2 ** (EstimateShift - 1));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      diff_q <= diff_next;
      sum_q <= sum_next;
      lag_coef_q <= lag_coef_next;
    end
  end

  // The rounding half of rnd(S, 9) already sits in the sum. We leave out the saturation to the estimate
  // width, because these widths never reach it (asserted below).
  for (genvar component = 0; component < Components; component++) begin : g_output
    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      cpr_mac #(
          .ValueWidth (DiffWidth),
          .AddendWidth(SumWidth),
          .SumWidth   (SumWidth)
      ) u_mac (
          .value_i (diff_q[component][lane]),
          .coef_i  (lag_coef_q[lane]),
          .addend_i(sum_q[component][lane]),
          .sum_o   (estimate_sum[component][lane])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        estimate_q[lane].re <= estimate_t'(estimate_sum[0][lane] >>> EstimateShift);
        estimate_q[lane].im <= estimate_t'(estimate_sum[1][lane] >>> EstimateShift);
      end
    end
  end

  assign estimate_o = estimate_q;

  always_comb begin
    info_o = info_q[Stages];
    info_o.valid = valid_q[Stages];
  end

  // Assertions
`ifndef SYNTHESIS
  if (LagStage != Stages - 1 || WindowStage - 1 - WindowDepth != ScanStages ||
      LoopStage + 2 > WindowStage || DMax > Lanes - 1) begin : g_plan_error
    $error("cpr_wiener stage plan does not fit this configuration");
  end

  logic old_set_in_flight;
  logic successor_in_window_near;
  logic estimate_in_range;

  always_comb begin
    old_set_in_flight = 1'b0;
    for (int stage = 1; stage < Stages; stage++) begin
      if (valid_q[stage] && set_q[stage] != active_q) begin
        old_set_in_flight = 1'b1;
      end
    end
    estimate_in_range = 1'b1;
    for (int component = 0; component < Components; component++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if ((estimate_sum[component][lane] >>> EstimateShift) !=
            sum_t'(estimate_t'(estimate_sum[component][lane] >>> EstimateShift))) begin
          estimate_in_range = 1'b0;
        end
      end
    end
    successor_in_window_near = 1'b0;
    for (int offset = 1; offset <= WindowDepth; offset++) begin
      if (window_offset_q == 2'(offset)) begin
        successor_in_window_near = valid_q[WindowStage-offset] &&
            info_q[WindowStage-offset].near_tag && !info_q[WindowStage-offset].est_switch &&
            !info_q[WindowStage-offset].restart;
      end
    end
  end

  a_estimate_never_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && valid_q[Stages-1] |-> estimate_in_range);
  a_look_ahead_needs_near_successor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      look_ahead_q |-> successor_in_window_near);
  a_near_successor_within_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[WindowStage-2] && !window_found |->
      !(valid_q[WindowStage-3-WindowDepth] && info_q[WindowStage-3-WindowDepth].near_tag));
  a_first_power_of_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && info_i.valid |-> first_power_q == (input_switch ? beta_i[0] :
      coef_set_q[active_q].beta[0]));
  a_switch_overwrites_idle_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && input_switch |-> !old_set_in_flight);
`endif

endmodule
