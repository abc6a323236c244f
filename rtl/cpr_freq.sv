// Frequency derotation of both polarizations
//
// The accumulator holds the carrier phase of lane 0 of the next beat, and lane k adds k times the offset of
// the same beat as a sum of shifted copies, so a beat that switches the offset gets its own ramp at once.
// Each lane rounds its phase to a table index, looks up one sine and cosine pair for X and Y together, and
// rotates both symbols. Updates of the frequency loop wait in a queue, and each is added K beats after the
// beat it was measured on, to the offset of the beat after that. A restarted beat starts from a zero
// accumulator and the DELTA setting in use, empties the queue and drops the updates still owed for the beats
// before it.
module cpr_freq #(
    parameter cpr_pkg::cpr_cfg_t CFG = cpr_pkg::CPR_CFG_DEFAULT,
    parameter type info_t = cpr_beat_pkg::info_t
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             advance_i,
    input  cpr_pkg::settings_t                               settings_i,
    input  info_t                                            info_i,
    input  cpr_pkg::cplx8_t       [           CFG.lanes-1:0] x_i,
    input  cpr_pkg::cplx8_t       [           CFG.lanes-1:0] y_i,
    input  logic                                             update_valid_i,
    input  logic signed           [cpr_pkg::UpdateWidth-1:0] update_i,
    output info_t                                            info_o,
    output cpr_pkg::cplx_symbol_t [           CFG.lanes-1:0] x_o,
    output cpr_pkg::cplx_symbol_t [           CFG.lanes-1:0] y_o,
    output logic signed           [ cpr_pkg::DeltaWidth-1:0] delta_o
);

  import cpr_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned Stages = LatencyFreq;
  localparam int unsigned Delay = CFG.k_delay;
  localparam int unsigned PointerWidth = $clog2(Delay);
  localparam int unsigned FillWidth = $clog2(Delay + 1);

  localparam int unsigned IndexShift = PhaseWidth - TrigIndexWidth;
  localparam int unsigned ProductWidth = SampleWidth + TrigWidth + 1;
  localparam int unsigned RotateShift = 10;

  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic signed [DeltaWidth-1:0] delta_t;
  typedef logic signed [UpdateWidth-1:0] update_t;
  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [FillWidth-1:0] fill_t;
  typedef logic [TrigIndexWidth-1:0] index_t;
  typedef logic signed [TrigWidth-1:0] trig_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef cplx8_t [Lanes-1:0] sample_beat_t;
  typedef cplx_symbol_t [Lanes-1:0] symbol_beat_t;

  localparam phase_t IndexRound = phase_t'(1) << (IndexShift - 1);
  localparam product_t RotateRound = product_t'(1) << (RotateShift - 1);
  localparam symbol_t MaxSymbol = 362;

  // Constant multiple of the offset in canonical signed digits, at most four terms below 64
  function automatic phase_t scale_phase(phase_t step, int unsigned factor);
    phase_t sum;
    int unsigned rest;
    sum  = '0;
    rest = factor;
    for (int digit = 0; digit < PhaseWidth; digit++) begin
      if (rest[0]) begin
        if (rest[1]) begin
          sum  = sum - (step << digit);
          rest = rest + 1;
        end else begin
          sum  = sum + (step << digit);
          rest = rest - 1;
        end
      end
      rest = rest >> 1;
    end
    return sum;
  endfunction

  function automatic index_t phase_index(phase_t phase);
    return index_t'((phase + IndexRound) >> IndexShift);
  endfunction

  function automatic symbol_t round_product(product_t product);
    return symbol_t'((product + RotateRound) >>> RotateShift);
  endfunction

  function automatic pointer_t next_pointer(pointer_t pointer);
    return (pointer == pointer_t'(Delay - 1)) ? '0 : pointer + pointer_t'(1);
  endfunction

  logic unused_settings;
  logic beat_enters;
  logic restart;
  logic restart_enters;
  logic switching;
  logic delta_load;
  delta_t setting_delta_q;
  delta_t setting_delta;
  delta_t delta;
  delta_t delta_q;
  delta_t delta_next_q;
  phase_t delta_step;
  phase_t phase_q;
  phase_t phase_start;

  // The queue spans the whole pointer range so that no read can index past its end. The pointers wrap
  // at Delay - 1, so the entries above it are never written and synthesis removes them.
  update_t queue_q[2**PointerWidth];
  pointer_t write_q;
  pointer_t read_q;
  fill_t fill_q;
  fill_t beats_q;
  logic update_due;
  logic pop;
  logic queue_empty;
  update_t due_update;

  fill_t owed_q;
  fill_t stale_q;
  logic update_stale;
  logic update_taken;

  info_t info_q[Stages];

  index_t [Lanes-1:0] index;
  index_t [Lanes-1:0] index_q;
  sample_beat_t x_index_q;
  sample_beat_t y_index_q;

  trig_t [Lanes-1:0] cosine;
  trig_t [Lanes-1:0] sine;
  trig_t [Lanes-1:0] cosine_q;
  trig_t [Lanes-1:0] sine_q;
  sample_beat_t x_trig_q;
  sample_beat_t y_trig_q;

  symbol_beat_t x_rotated;
  symbol_beat_t y_rotated;
  symbol_beat_t x_q;
  symbol_beat_t y_q;

  // Only the offset settings are used here
  assign unused_settings = ^settings_i;

  // Offset of the entering beat
  // A switching beat that loads the offset takes the shadow value, and a restart that does not switch takes
  // our copy of the DELTA setting in use, because the shadow may have been written since. Other beats use
  // the offset prepared when the previous beat entered, so that no add sits in front of the ramp.
  assign beat_enters = advance_i && info_i.valid;
  assign restart = info_i.valid && info_i.restart;
  assign restart_enters = advance_i && restart;
  assign switching = info_i.valid && info_i.est_switch;
  assign setting_delta = switching ? settings_i.delta : setting_delta_q;
  assign delta_load = restart || (switching && !settings_i.keep_delta);
  assign delta = delta_load ? setting_delta : delta_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setting_delta_q <= SettingsReset.delta;
    end else if (advance_i && switching) begin
      setting_delta_q <= settings_i.delta;
    end
  end

  assign delta_step   = phase_t'(delta);

  // Updates owed by the estimator
  // Every beat that enters owes one update, and they arrive in beat order. A restart turns all that are
  // owed into stale ones, which are dropped as they arrive, including one arriving with the restart.
  assign update_stale = stale_q != '0 || restart_enters;
  assign update_taken = update_valid_i && !update_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q  <= '0;
      stale_q <= '0;
    end else if (restart_enters) begin
      owed_q  <= fill_t'(1);
      stale_q <= stale_q + owed_q - fill_t'(update_valid_i);
    end else begin
      owed_q  <= owed_q + fill_t'(beat_enters) - fill_t'(update_valid_i && stale_q == '0);
      stale_q <= stale_q - fill_t'(update_valid_i && stale_q != '0);
    end
  end

  // Update queue, one entry per beat from the estimator, popped K beats later
  // An update may arrive in the very cycle in which it is due, so an empty queue passes it straight on. It
  // is written and popped at the same edge, which leaves the queue empty. A restarted beat counts as the
  // first beat after reset.
  assign update_due = beats_q == fill_t'(Delay) && !restart;
  assign pop = beat_enters && update_due;
  assign queue_empty = fill_q == '0;
  always_comb begin
    due_update = '0;
    if (update_due) begin
      due_update = queue_empty ? update_i : queue_q[read_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_taken) begin
      queue_q[write_q] <= update_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      fill_q  <= '0;
      beats_q <= '0;
    end else if (restart_enters) begin
      write_q <= '0;
      read_q  <= '0;
      fill_q  <= '0;
      beats_q <= fill_t'(1);
    end else begin
      if (update_taken) begin
        write_q <= next_pointer(write_q);
      end
      if (pop) begin
        read_q <= next_pointer(read_q);
      end
      if (update_taken && !pop) begin
        fill_q <= fill_q + fill_t'(1);
      end else if (pop && !update_taken) begin
        fill_q <= fill_q - fill_t'(1);
      end
      if (beat_enters && !update_due) begin
        beats_q <= beats_q + fill_t'(1);
      end
    end
  end

  // Offset of this beat and of the next, which wraps modulo 2^22
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_q <= SettingsReset.delta;
      delta_next_q <= SettingsReset.delta;
    end else if (beat_enters) begin
      delta_q <= delta;
      delta_next_q <= delta + delta_t'(due_update);
    end
  end

  assign delta_o = delta_q;

  // Phase accumulator
  assign phase_start = restart ? '0 : phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (advance_i && info_i.valid) begin
      phase_q <= phase_start + scale_phase(delta_step, Lanes);
    end
  end

  // Sideband
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < Stages; stage++) begin
        info_q[stage] <= '0;
      end
    end else if (advance_i) begin
      info_q[0] <= info_i;
      for (int stage = 1; stage < Stages; stage++) begin
        info_q[stage] <= info_q[stage-1];
      end
    end
  end

  assign info_o = info_q[Stages-1];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    // Lane phase and table index
    assign index[lane] = phase_index(phase_start + scale_phase(delta_step, lane));

    // Sine and cosine
    cpr_sincos u_sincos (
        .index_i(index_q[lane]),
        .cos_o  (cosine[lane]),
        .sin_o  (sine[lane])
    );

    // Complex multiply
    assign x_rotated[lane].re = round_product(
        x_trig_q[lane].re * cosine_q[lane] + x_trig_q[lane].im * sine_q[lane]
    );
    assign x_rotated[lane].im = round_product(
        x_trig_q[lane].im * cosine_q[lane] - x_trig_q[lane].re * sine_q[lane]
    );
    assign y_rotated[lane].re = round_product(
        y_trig_q[lane].re * cosine_q[lane] + y_trig_q[lane].im * sine_q[lane]
    );
    assign y_rotated[lane].im = round_product(
        y_trig_q[lane].im * cosine_q[lane] - y_trig_q[lane].re * sine_q[lane]
    );
  end

  // Datapath stages
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      index_q   <= index;
      x_index_q <= x_i;
      y_index_q <= y_i;

      cosine_q  <= cosine;
      sine_q    <= sine;
      x_trig_q  <= x_index_q;
      y_trig_q  <= y_index_q;

      x_q       <= x_rotated;
      y_q       <= y_rotated;
    end
  end

  assign x_o = x_q;
  assign y_o = y_q;

  // Assertions
`ifndef SYNTHESIS
  function automatic bit symbols_in_range(symbol_beat_t beat);
    bit in_range;
    in_range = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      in_range &= beat[lane].re <= MaxSymbol && beat[lane].re >= -MaxSymbol;
      in_range &= beat[lane].im <= MaxSymbol && beat[lane].im >= -MaxSymbol;
    end
    return in_range;
  endfunction

  logic output_in_range;

  assign output_in_range = symbols_in_range(x_o) && symbols_in_range(y_o);

  a_phase_only_on_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !beat_enters |=> $stable(phase_q));
  a_delta_only_on_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !beat_enters |=> $stable(
      delta_q
  ) && $stable(
      delta_next_q
  ));
  a_update_arrived :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> !queue_empty || update_taken);
  a_queue_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_taken && !pop |-> fill_q < fill_t'(Delay));
  a_update_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_i |-> owed_q != '0 || stale_q != '0);
  a_owed_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(owed_q) + 32'(stale_q) <= Delay + 1);
  a_beat_count_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beats_q <= fill_t'(Delay));
  a_info_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable(info_o));
  a_symbols_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable({x_o, y_o}));
  a_symbols_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) info_o.valid |-> output_in_range);
`endif

endmodule
