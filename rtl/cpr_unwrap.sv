// The unwrap unit turns the Wiener filter's estimates into the phase estimate of every lane and corrects
// cycle slips at the pilots. A CORDIC per lane takes the arg of each estimate, and the crossings of the
// negative real axis are counted across the beat as a prefix sum modulo 4, seeded by the last lane of the
// previous accepted beat. The pilot symbols are picked out at the input and carried alone, and stage 9
// derotates them exactly as the final derotation will, from the table index that stage 8 forms at each pilot
// lane. The last two stages judge the pilots of beats with signal and update the slip quadrants of both
// polarizations.
module cpr_unwrap #(
    parameter cpr_pkg::cpr_cfg_t CFG = cpr_pkg::CPR_CFG_DEFAULT,
    parameter type info_t = cpr_beat_pkg::info_t
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 advance_i,
    input  info_t                                                info_i,
    input  logic                                                 signal_i,
    input  cpr_pkg::cplx_estimate_t [             CFG.lanes-1:0] estimate_i,
    input  cpr_pkg::cplx_symbol_t   [             CFG.lanes-1:0] x_i,
    input  cpr_pkg::cplx_symbol_t   [             CFG.lanes-1:0] y_i,
    output info_t                                                info_o,
    output cpr_pkg::theta_t         [             CFG.lanes-1:0] theta_o,
    output cpr_pkg::quadrant_t      [             CFG.lanes-1:0] quadrant_x_o,
    output cpr_pkg::quadrant_t      [             CFG.lanes-1:0] quadrant_y_o,
    output logic                                                 slip_o,
    output logic                                                 pilot_error_x_o,
    output logic                                                 pilot_error_y_o,
    output logic                    [                       1:0] slip_pilots_o,
    output logic                    [                       2:0] pilot_errors_o,
    output logic                    [                       1:0] judged_pilots_o,
    output logic                    [cpr_pkg::ResidualWidth-1:0] residual_num_o,
    output logic                    [cpr_pkg::ResidualWidth-1:0] residual_den_o
);

  import cpr_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned Slots = pilot_slots(Lanes);

  // Stage numbers, counted in registers from the input
  localparam int unsigned StageAngle = 7;
  localparam int unsigned StageTheta = 8;
  localparam int unsigned StageTrig = 9;
  localparam int unsigned StageSlip = 11;

  localparam int unsigned CountWidth = 2;
  localparam int unsigned DifferenceWidth = AngleWidth + 1;
  localparam int unsigned RoundShift = ThetaWidth - TrigIndexWidth;
  localparam int unsigned ProductWidth = SymbolWidth + TrigWidth + 2;
  localparam int unsigned RoundedWidth = ProductWidth - TrigWidth;
  localparam int unsigned PrefixLevels = $clog2(Lanes);

  typedef logic signed [AngleWidth-1:0] angle_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic signed [TrigWidth-1:0] trig_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [RoundedWidth-1:0] rounded_t;

  typedef struct packed {
    cplx_symbol_t [Slots-1:0] x;
    cplx_symbol_t [Slots-1:0] y;
  } pilot_symbols_t;

  typedef logic [TrigWidth-2:0] table_value_t;

  typedef struct packed {
    trig_t cos;
    trig_t sin;
  } trig_pair_t;

  // Quarter-wave table values at a pilot and the quadrant that folds them
  typedef struct packed {
    quadrant_t quadrant;
    table_value_t cosine;
    table_value_t sine;
  } pilot_trig_t;

  typedef struct packed {
    rounded_t re;
    rounded_t im;
  } cplx_rounded_t;

  localparam sample_t SampleLimit = sample_t'((1 << (SampleWidth - 1)) - 1);
  localparam product_t RoundHalf = product_t'(1) <<< (TrigWidth - 1);

  // Final derotation of one symbol, as rnd(v, 12) before the clip
  function automatic cplx_rounded_t derotate(cplx_symbol_t symbol, trig_pair_t trig);
    product_t real_part;
    product_t imag_part;
    real_part = product_t'(symbol.re) * product_t'(trig.cos) + product_t'(symbol.im) * product_t'(trig.sin) +
        RoundHalf;
    imag_part = product_t'(symbol.im) * product_t'(trig.cos) - product_t'(symbol.re) * product_t'(trig.sin) +
        RoundHalf;
    return '{re: rounded_t'(real_part >>> TrigWidth), im: rounded_t'(imag_part >>> TrigWidth)};
  endfunction

  // Sine and cosine from the quarter-wave values by the quadrant's symmetry
  function automatic trig_pair_t fold(pilot_trig_t table_values);
    trig_t cosine;
    trig_t sine;
    cosine = trig_t'(table_values.cosine);
    sine   = trig_t'(table_values.sine);
    case (table_values.quadrant)
      2'd0: return '{cos: cosine, sin: sine};
      2'd1: return '{cos: -sine, sin: cosine};
      2'd2: return '{cos: -cosine, sin: -sine};
      default: return '{cos: sine, sin: -cosine};
    endcase
  endfunction

  // Clipped to +-127
  function automatic sample_t saturate(rounded_t value);
    if (value > rounded_t'(SampleLimit)) begin
      return SampleLimit;
    end else if (value < -rounded_t'(SampleLimit)) begin
      return -SampleLimit;
    end
    return sample_t'(value);
  endfunction

  function automatic cplx8_t saturate_pair(cplx_rounded_t value);
    return '{re: saturate(value.re), im: saturate(value.im)};
  endfunction

  info_t info_q[StageSlip];
  logic [StageTrig-1:0] signal_q;
  logic judge;

  pilot_symbols_t pilot_symbols_d;
  pilot_symbols_t pilot_symbols;

  angle_t [Lanes-1:0] angle;
  angle_t angle_last_q;
  count_t count_last_q;
  logic restart_angle;
  angle_t angle_previous;
  count_t count_previous;
  count_t [Lanes-1:0] increment;
  count_t [Lanes-1:0] crossings;
  count_t [Lanes-1:0] count;
  theta_t [Lanes-1:0] theta_d;

  logic [TrigIndexWidth-3:0] pilot_offset[Slots];
  quadrant_t pilot_quadrant[Slots];
  table_value_t pilot_cosine[Slots];
  table_value_t pilot_sine[Slots];
  trig_pair_t [Slots-1:0] pilot_trig_d;
  trig_pair_t [Slots-1:0] pilot_trig_q;

  cplx8_t [Slots-1:0] pilot_x_d;
  cplx8_t [Slots-1:0] pilot_y_d;
  cplx8_t [Slots-1:0] pilot_x_q;
  cplx8_t [Slots-1:0] pilot_y_q;

  // Sideband
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned n = 0; n < StageSlip; n++) begin
        info_q[n] <= '0;
      end
    end else if (advance_i) begin
      info_q[0] <= info_i;
      for (int unsigned n = 1; n < StageSlip; n++) begin
        info_q[n] <= info_q[n-1];
      end
    end
  end

  assign info_o = info_q[StageSlip-1];

  // Signal flag, needed only by the judgement
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      signal_q <= '0;
    end else if (advance_i) begin
      signal_q <= {signal_q[StageTrig-2:0], signal_i};
    end
  end

  // Pilot symbols, picked out at the input
  always_comb begin
    pilot_symbols_d = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      for (int unsigned k = 0; k < Lanes; k++) begin
        if (info_i.slot[s].lane == lane_t'(k)) begin
          pilot_symbols_d.x[s] = x_i[k];
          pilot_symbols_d.y[s] = y_i[k];
        end
      end
    end
  end

  cpr_pipe #(
      .Depth (StageTheta),
      .data_t(pilot_symbols_t)
  ) u_pilot_symbols (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i(pilot_symbols_d),
      .data_o(pilot_symbols)
  );

  // Arg of every estimate in stages 1 to 7
  for (genvar k = 0; k < Lanes; k++) begin : g_lane
    cpr_cordic u_cordic (
        .clk_i(clk_i),
        .advance_i(advance_i),
        .estimate_i(estimate_i[k]),
        .angle_o(angle[k])
    );
  end

  // Crossings of the negative real axis in stage 8
  // A restart beat starts from a zero previous angle and cycle count.
  assign restart_angle  = info_q[StageAngle-1].valid && info_q[StageAngle-1].restart;
  assign angle_previous = restart_angle ? '0 : angle_last_q;
  assign count_previous = restart_angle ? '0 : count_last_q;

  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      logic signed [DifferenceWidth-1:0] difference;
      if (k == 0) begin
        difference = DifferenceWidth'(signed'(angle[k])) - DifferenceWidth'(signed'(angle_previous));
      end else begin
        difference = DifferenceWidth'(signed'(angle[k])) - DifferenceWidth'(signed'(angle[k-1]));
      end
      if (difference < -(DifferenceWidth'(1) <<< (AngleWidth - 1))) begin
        increment[k] = count_t'(1);
      end else if (difference > (DifferenceWidth'(1) <<< (AngleWidth - 1))) begin
        increment[k] = '1;
      end else begin
        increment[k] = '0;
      end
    end
  end

  // Prefix sum modulo 4, Kogge-Stone
  always_comb begin
    count_t [Lanes-1:0] level;
    level = increment;
    for (int unsigned l = 0; l < PrefixLevels; l++) begin
      count_t [Lanes-1:0] next;
      next = level;
      for (int unsigned k = 1 << l; k < Lanes; k++) begin
        next[k] = level[k] + level[k-(1<<l)];
      end
      level = next;
    end
    crossings = level;
  end

  // Cycle count and phase estimate
  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      count[k]   = count_previous + crossings[k];
      theta_d[k] = {{CountWidth{angle[k][AngleWidth-1]}} + count[k], angle[k][AngleWidth-1:0]};
    end
  end

  // Table index and values at each pilot lane
  // We sum the crossings up to the pilot in a separate tree beside the prefix sum, so that no lane select
  // follows the prefix sum. The table offset depends on the angle alone and is looked up meanwhile.
  for (genvar s = 0; s < Slots; s++) begin : g_pilot_index
    always_comb begin
      lane_t lane;
      count_t [Lanes-1:0] level;
      angle_t pilot_angle;
      logic signed [ThetaWidth-1:0] angle_wide;
      // verilator lint_off UNUSEDSIGNAL
      logic signed [ThetaWidth-1:0] angle_rounded;
      // verilator lint_on UNUSEDSIGNAL
      count_t pilot_count;

      lane = info_q[StageAngle-1].slot[s].lane;
      pilot_angle = '0;
      for (int unsigned k = 0; k < Lanes; k++) begin
        level[k] = (lane_t'(k) <= lane) ? increment[k] : '0;
        if (lane == lane_t'(k)) begin
          pilot_angle = angle[k];
        end
      end
      for (int unsigned l = 0; l < PrefixLevels; l++) begin
        count_t [Lanes-1:0] next;
        next = level;
        for (int unsigned k = 1 << l; k < Lanes; k++) begin
          next[k] = level[k] + level[k-(1<<l)];
        end
        level = next;
      end
      pilot_count = count_previous + level[Lanes-1];

      angle_wide = ThetaWidth'(signed'(pilot_angle));
      angle_rounded = angle_wide + (ThetaWidth'(1) << (RoundShift - 1));
      pilot_quadrant[s] = angle_rounded[ThetaWidth-1-:CountWidth] + pilot_count;
      pilot_offset[s] = angle_rounded[ThetaWidth-CountWidth-1:RoundShift];
    end

    cpr_cos_table u_cosine (
        .index_i({1'b0, pilot_offset[s]}),
        .value_o(pilot_cosine[s])
    );

    cpr_cos_table u_sine (
        .index_i((TrigIndexWidth - 1)'(1 << (TrigIndexWidth - 2)) - {1'b0, pilot_offset[s]}),
        .value_o(pilot_sine[s])
    );

    assign pilot_trig_d[s] = fold(
        '{quadrant: pilot_quadrant[s], cosine: pilot_cosine[s], sine: pilot_sine[s]}
    );
  end

  // Recursion across beats, on accepted beats only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      angle_last_q <= '0;
      count_last_q <= '0;
    end else if (advance_i && info_q[StageAngle-1].valid) begin
      angle_last_q <= angle[Lanes-1];
      count_last_q <= count[Lanes-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      pilot_trig_q <= pilot_trig_d;
    end
  end

  cpr_pipe #(
      .Depth (StageSlip - StageAngle),
      .data_t(theta_t[Lanes-1:0])
  ) u_theta (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i(theta_d),
      .data_o(theta_o)
  );

  // Pilot derotation in stage 9
  for (genvar s = 0; s < Slots; s++) begin : g_derotate
    assign pilot_x_d[s] = saturate_pair(derotate(pilot_symbols.x[s], pilot_trig_q[s]));
    assign pilot_y_d[s] = saturate_pair(derotate(pilot_symbols.y[s], pilot_trig_q[s]));
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      pilot_x_q <= pilot_x_d;
      pilot_y_q <= pilot_y_d;
    end
  end

  // Judgement and quadrants in stages 10 and 11
  assign judge = info_q[StageTrig-1].valid && signal_q[StageTrig-1];

  cpr_slip #(
      .Lanes(Lanes),
      .Slots(Slots)
  ) u_slip (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance_i),
      .valid_i(judge),
      .restart_i(info_q[StageTrig-1].valid && info_q[StageTrig-1].restart),
      .slot_i(info_q[StageTrig-1].slot),
      .pilot_x_i(pilot_x_q),
      .pilot_y_i(pilot_y_q),
      .quadrant_x_o(quadrant_x_o),
      .quadrant_y_o(quadrant_y_o),
      .slip_o(slip_o),
      .pilot_error_x_o(pilot_error_x_o),
      .pilot_error_y_o(pilot_error_y_o),
      .judged_pilots_o(judged_pilots_o),
      .slip_pilots_o(slip_pilots_o),
      .pilot_errors_o(pilot_errors_o),
      .residual_num_o(residual_num_o),
      .residual_den_o(residual_den_o)
  );

  // Assertions
`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge clk_i) StageSlip == LatencyUnwrap);

  a_count_moves_only_on_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(advance_i && info_q[StageAngle-1].valid) |=> $stable(
      angle_last_q
  ) && $stable(
      count_last_q
  ));

  for (genvar s = 0; s < Slots; s++) begin : g_assert
    a_pilot_lane_in_beat :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        advance_i && info_i.valid && info_i.slot[s].valid |-> info_i.slot[s].lane < lane_t'(Lanes));
  end
`endif

endmodule
