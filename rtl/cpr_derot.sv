// Final derotation, slicer and output buffer
//
// Each symbol is turned back by the phase estimate of its lane in three stages, which look up sine and
// cosine, do one complex multiply, and then saturate, apply the slip quadrant of the polarization, slice
// and decode. A restarted beat decodes its lane 0 against quadrant 0 in both polarizations. The finished
// beat goes into a two-entry buffer towards the demapper. We ask for a stall whenever that buffer will be
// full at the end of the cycle, so the stalled pipeline never offers a beat it cannot take.
module cpr_derot #(
    parameter cpr_pkg::cpr_cfg_t CFG = cpr_pkg::CPR_CFG_DEFAULT,
    parameter type info_t = cpr_beat_pkg::info_t,
    parameter type out_beat_t = cpr_beat_pkg::out_beat_t
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  advance_i,
    input  cpr_pkg::settings_t                    settings_i,
    input  info_t                                 info_i,
    input  cpr_pkg::cplx_symbol_t [CFG.lanes-1:0] x_i,
    input  cpr_pkg::cplx_symbol_t [CFG.lanes-1:0] y_i,
    input  cpr_pkg::theta_t       [CFG.lanes-1:0] theta_i,
    input  cpr_pkg::quadrant_t    [CFG.lanes-1:0] quadrant_x_i,
    input  cpr_pkg::quadrant_t    [CFG.lanes-1:0] quadrant_y_i,
    input  logic                                  slip_i,
    input  logic                                  pilot_error_x_i,
    input  logic                                  pilot_error_y_i,
    output logic                                  out_valid_o,
    input  logic                                  out_ready_i,
    output out_beat_t                             out_beat_o,
    output logic                                  stall_request_o,
    output logic                                  apply_done_o
);

  import cpr_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned IndexShift = ThetaWidth - TrigIndexWidth;
  localparam int unsigned ProductShift = TrigWidth;
  localparam int unsigned SumWidth = SymbolWidth + TrigWidth + 1;
  localparam int unsigned RoundedWidth = SumWidth - ProductShift;
  localparam int unsigned SoftLimit = 2 ** (SampleWidth - 1) - 1;
  localparam int unsigned Stages = 3;

  typedef logic signed [TrigWidth-1:0] trig_t;
  typedef logic [SampleWidth-2:0] magnitude_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [RoundedWidth-1:0] rounded_t;
  typedef struct packed {
    rounded_t re;
    rounded_t im;
  } cplx_rounded_t;

  typedef struct packed {
    quadrant_t [Lanes-1:0] x;
    quadrant_t [Lanes-1:0] y;
  } quadrant_pair_t;

  typedef struct packed {
    logic mod_16qam;
    logic differential;
    magnitude_t slice_threshold;
  } symbol_settings_t;

  typedef struct packed {
    logic  sym_switch;
    lane_t lane;
  } switch_t;

  localparam symbol_settings_t SymbolSettingsReset = '{
      mod_16qam: SettingsReset.mod_16qam,
      differential: SettingsReset.differential,
      slice_threshold: SettingsReset.slice_threshold
  };

  // Beat flags carried to the output
  typedef struct packed {
    logic slip;
    logic pilot_error_y;
    logic pilot_error_x;
    logic [Lanes-1:0] pilot_mask;
    logic [Lanes-1:0] frame_start;
  } flags_t;

  // Product with the conjugate phasor, rounded
  function automatic cplx_rounded_t derotate(cplx_symbol_t symbol, trig_t cosine, trig_t sine);
    localparam sum_t Half = sum_t'(1) <<< (ProductShift - 1);
    sum_t real_sum;
    sum_t imag_sum;
    cplx_rounded_t result;
    real_sum  = symbol.re * cosine + symbol.im * sine + Half;
    imag_sum  = symbol.im * cosine - symbol.re * sine + Half;
    result.re = rounded_t'(real_sum >>> ProductShift);
    result.im = rounded_t'(imag_sum >>> ProductShift);
    return result;
  endfunction

  // Symmetric saturation to plus or minus SoftLimit
  function automatic sample_t saturate(rounded_t value);
    if (value > rounded_t'(SoftLimit)) begin
      return sample_t'(SoftLimit);
    end else if (value < -rounded_t'(SoftLimit)) begin
      return -sample_t'(SoftLimit);
    end
    return sample_t'(value);
  endfunction

  function automatic cplx8_t limit(cplx_rounded_t value);
    return '{re: saturate(value.re), im: saturate(value.im)};
  endfunction

  // Multiply by (-j)^quadrant by swapping and negating
  function automatic cplx8_t rotate(cplx8_t value, quadrant_t quadrant);
    unique case (quadrant)
      2'd0: return value;
      2'd1: return '{re: value.im, im: -value.re};
      2'd2: return '{re: -value.re, im: -value.im};
      default: return '{re: -value.im, im: value.re};
    endcase
  endfunction

  // Never sees -128, because the saturation is symmetric
  function automatic magnitude_t magnitude(sample_t value);
    return magnitude_t'(value[SampleWidth-1] ? -value : value);
  endfunction

  function automatic quadrant_t quadrant_of(cplx8_t value);
    logic re_negative;
    logic im_negative;
    re_negative = value.re[SampleWidth-1];
    im_negative = value.im[SampleWidth-1];
    return {im_negative, re_negative ^ im_negative};
  endfunction

  // Signs, 16QAM levels and the Gray-coded quadrant difference
  function automatic hard_t slice(cplx8_t value, quadrant_t previous, symbol_settings_t set);
    hard_t hard;
    quadrant_t difference;
    hard[0] = value.re[SampleWidth-1];
    hard[1] = value.im[SampleWidth-1];
    hard[2] = set.mod_16qam && (magnitude(value.re) > set.slice_threshold);
    hard[3] = set.mod_16qam && (magnitude(value.im) > set.slice_threshold);
    if (set.differential) begin
      difference = quadrant_of(value) - previous;
      hard[0] = difference[1] ^ difference[0];
      hard[1] = difference[1];
    end
    return hard;
  endfunction

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0] est_switch_q;
  logic [Stages-2:0] restart_q;
  switch_t [Stages-2:0] switch_q;

  flags_t flags_in;
  flags_t flags_late;
  quadrant_pair_t quadrant_in;
  quadrant_pair_t quadrant_late;

  trig_t [Lanes-1:0] cos_d;
  trig_t [Lanes-1:0] sin_d;
  trig_t [Lanes-1:0] cos_q;
  trig_t [Lanes-1:0] sin_q;
  cplx_symbol_t [Lanes-1:0] x_q;
  cplx_symbol_t [Lanes-1:0] y_q;

  cplx_rounded_t [Lanes-1:0] rotated_x_q;
  cplx_rounded_t [Lanes-1:0] rotated_y_q;

  logic settings_switch;
  symbol_settings_t settings_shadow;
  symbol_settings_t settings_q;
  symbol_settings_t [Lanes-1:0] lane_settings;

  cplx8_t [Lanes-1:0] soft_x;
  cplx8_t [Lanes-1:0] soft_y;
  quadrant_t [Lanes-1:0] sign_quadrant_x;
  quadrant_t [Lanes-1:0] sign_quadrant_y;
  quadrant_t last_quadrant_x_q;
  quadrant_t last_quadrant_y_q;
  quadrant_t reference_x;
  quadrant_t reference_y;

  out_beat_t beat_d;
  out_beat_t beat_q;
  out_beat_t head_beat;

  logic push;
  logic push_ready;

  // The rest of the sideband and the settings serve upstream units only
  logic unused_inputs;
  assign unused_inputs = ^{info_i, settings_i};

  // Beat control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      est_switch_q <= '0;
      restart_q <= '0;
      switch_q <= '0;
    end else if (advance_i) begin
      valid_q <= {valid_q[Stages-2:0], info_i.valid};
      est_switch_q <= {est_switch_q[Stages-2:0], info_i.est_switch};
      restart_q[0] <= info_i.valid && info_i.restart;
      for (int stage = 1; stage < Stages - 1; stage++) begin
        restart_q[stage] <= restart_q[stage-1];
      end
      switch_q[0] <= '{
          sym_switch: info_i.valid && info_i.sym_switch,
          lane: info_i.sym_switch_lane
      };
      for (int stage = 1; stage < Stages - 1; stage++) begin
        switch_q[stage] <= switch_q[stage-1];
      end
    end
  end

  // Flags and quadrants, needed in stage 3
  assign flags_in = '{
          slip: slip_i,
          pilot_error_y: pilot_error_y_i,
          pilot_error_x: pilot_error_x_i,
          pilot_mask: info_i.pilot_mask,
          frame_start: info_i.frame_start
      };
  assign quadrant_in = '{x: quadrant_x_i, y: quadrant_y_i};

  cpr_pipe #(
      .Depth (Stages - 1),
      .data_t(flags_t)
  ) u_flags (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i(flags_in),
      .data_o(flags_late)
  );

  cpr_pipe #(
      .Depth (Stages - 1),
      .data_t(quadrant_pair_t)
  ) u_quadrants (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i(quadrant_in),
      .data_o(quadrant_late)
  );

  // Stage 1: sine and cosine
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_trig
    // The bits below the table step only carry the rounding
    /* verilator lint_off UNUSEDSIGNAL */
    theta_t rounded_theta;
    /* verilator lint_on UNUSEDSIGNAL */

    assign rounded_theta = theta_i[lane] + theta_t'(1 << (IndexShift - 1));

    cpr_sincos u_sincos (
        .index_i(rounded_theta[ThetaWidth-1-:TrigIndexWidth]),
        .cos_o  (cos_d[lane]),
        .sin_o  (sin_d[lane])
    );
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      cos_q <= cos_d;
      sin_q <= sin_d;
      x_q   <= x_i;
      y_q   <= y_i;
    end
  end

  // Stage 2: complex multiply
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        rotated_x_q[lane] <= derotate(x_q[lane], cos_q[lane], sin_q[lane]);
        rotated_y_q[lane] <= derotate(y_q[lane], cos_q[lane], sin_q[lane]);
      end
    end
  end

  // Stage 3: symbol settings per lane
  // The shadow settings hold still until the switching beat has left this unit, so we read them only
  // here rather than carry a copy down the first two stages.
  assign settings_switch = valid_q[Stages-2] && switch_q[Stages-2].sym_switch;
  assign settings_shadow = '{
          mod_16qam: settings_i.mod_16qam,
          differential: settings_i.differential,
          slice_threshold: settings_i.slice_threshold
      };

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (settings_switch && lane_t'(lane) >= switch_q[Stages-2].lane) begin
        lane_settings[lane] = settings_shadow;
      end else begin
        lane_settings[lane] = settings_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settings_q <= SymbolSettingsReset;
    end else if (advance_i && settings_switch) begin
      settings_q <= settings_shadow;
    end
  end

  // Stage 3: saturation and slip quadrant
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      soft_x[lane] = rotate(limit(rotated_x_q[lane]), quadrant_late.x[lane]);
      soft_y[lane] = rotate(limit(rotated_y_q[lane]), quadrant_late.y[lane]);
      sign_quadrant_x[lane] = quadrant_of(soft_x[lane]);
      sign_quadrant_y[lane] = quadrant_of(soft_y[lane]);
    end
  end

  // Last quadrant of each polarization
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_quadrant_x_q <= '0;
      last_quadrant_y_q <= '0;
    end else if (advance_i && valid_q[Stages-2]) begin
      last_quadrant_x_q <= sign_quadrant_x[Lanes-1];
      last_quadrant_y_q <= sign_quadrant_y[Lanes-1];
    end
  end

  // Stage 3: slicer and differential decoder
  assign reference_x = restart_q[Stages-2] ? '0 : last_quadrant_x_q;
  assign reference_y = restart_q[Stages-2] ? '0 : last_quadrant_y_q;

  always_comb begin
    beat_d = '0;
    beat_d.slip = flags_late.slip;
    beat_d.pilot_error_y = flags_late.pilot_error_y;
    beat_d.pilot_error_x = flags_late.pilot_error_x;
    beat_d.pilot_mask = flags_late.pilot_mask;
    beat_d.frame_start = flags_late.frame_start;
    beat_d.soft_x = soft_x;
    beat_d.soft_y = soft_y;
    beat_d.hard_x[0] = slice(soft_x[0], reference_x, lane_settings[0]);
    beat_d.hard_y[0] = slice(soft_y[0], reference_y, lane_settings[0]);
    for (int lane = 1; lane < Lanes; lane++) begin
      beat_d.hard_x[lane] = slice(soft_x[lane], sign_quadrant_x[lane-1], lane_settings[lane]);
      beat_d.hard_y[lane] = slice(soft_y[lane], sign_quadrant_y[lane-1], lane_settings[lane]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      beat_q <= beat_d;
    end
  end

  // Output buffer
  assign push = advance_i && valid_q[Stages-1];

  cpr_skid #(
      .entry_t(out_beat_t)
  ) u_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(push),
      .in_ready_o(push_ready),
      .in_entry_i(beat_q),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_entry_o(head_beat),
      .full_next_o(stall_request_o)
  );

  // The buffer's entries have no reset, so the flags are held at 0 while no beat is shown. The demapper then
  // sees known flags from the first cycle after reset, as it would see them from a reset register.
  always_comb begin
    out_beat_o = head_beat;
    if (!out_valid_o) begin
      out_beat_o.slip = 1'b0;
      out_beat_o.pilot_error_y = 1'b0;
      out_beat_o.pilot_error_x = 1'b0;
      out_beat_o.pilot_mask = '0;
      out_beat_o.frame_start = '0;
    end
  end

  assign apply_done_o = push && est_switch_q[Stages-1];

  // Assertions
`ifndef SYNTHESIS
  a_push_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> push_ready);
  a_stall_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push_ready |-> !advance_i);
  a_apply_done_on_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_done_o |-> push);
  a_switch_lane_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && info_i.valid && info_i.sym_switch |-> int'(info_i.sym_switch_lane) < Lanes);
  a_switch_only_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      switch_q[Stages-2].sym_switch |-> valid_q[Stages-2]);
  a_restart_only_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart_q[Stages-2] |-> valid_q[Stages-2]);
`endif

endmodule
