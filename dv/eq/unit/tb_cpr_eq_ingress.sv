// Unit testbench of cpr_eq_ingress against a beat-level reference of the window rules
module tb_cpr_eq_ingress;

  import cpr_eq_pkg::*;

`ifdef CPR_EQ_TB_LAYOUT
  localparam cpr_eq_cfg_t Cfg = CPR_EQ_CFG_LAYOUT;
  typedef cpr_eq_beat_pkg::in_beat_layout_t in_beat_t;
`else
  localparam cpr_eq_cfg_t Cfg = CPR_EQ_CFG_DEFAULT;
  typedef cpr_eq_beat_pkg::in_beat_t in_beat_t;
`endif
  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Taps = Cfg.taps;
  localparam int unsigned BeatSamples = 2 * Lanes;
  localparam int unsigned HistorySamples = Taps - 2;
  localparam int unsigned WindowSamples = BeatSamples + HistorySamples;
  localparam int unsigned RandomCycles = 40000;
  localparam int unsigned PhaseCycles = 500;
  localparam int unsigned SaturationWindows = 260;

  typedef cplx8_t [WindowSamples-1:0] window_t;
  typedef cplx8_t [HistorySamples-1:0] history_t;

  typedef enum int unsigned {
    PhaseSteady,
    PhaseChanging,
    PhaseSlow,
    PhaseLong,
    PhaseCount
  } phase_e;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic stall_q;
  logic stall_request = 1'b0;
  logic advance;

  logic in_valid = 1'b0;
  logic in_ready;
  in_beat_t in_beat;
  settings_t settings;
  logic auto_restart = 1'b0;
  logic accept;
  logic accept_last;
  logic accept_report;
  window_settings_t window;
  logic started;
  logic [BeatCountWidth-1:0] beat_count;
  info_t info;
  window_t x_out;
  window_t y_out;

  always #1.389 clk = ~clk;

  cpr_eq_ingress #(
      .CFG(Cfg),
      .in_beat_t(in_beat_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .advance_i(advance),
      .in_valid_i(in_valid),
      .in_ready_o(in_ready),
      .in_beat_i(in_beat),
      .settings_i(settings),
      .auto_restart_i(auto_restart),
      .accept_o(accept),
      .accept_last_o(accept_last),
      .accept_report_o(accept_report),
      .window_o(window),
      .started_o(started),
      .beat_count_o(beat_count),
      .info_o(info),
      .x_o(x_out),
      .y_o(y_out)
  );

  // Stall register, as the top builds it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 1'b1;
    end else begin
      stall_q <= stall_request;
    end
  end

  assign advance = !stall_q;

  // Reference state
  logic ref_started;
  longint unsigned ref_beats;
  int ref_position;
  int ref_length;
  window_settings_t ref_window;
  info_t ref_info;
  window_t ref_x;
  window_t ref_y;
  history_t ref_history_x;
  history_t ref_history_y;
  int ref_counted;
  mode_e ref_previous_mode;
  logic ref_restart;

  int unsigned errors = 0;
  int unsigned accepted = 0;
  int unsigned windows = 0;
  int unsigned dd_windows = 0;
  int unsigned auto_restarts_at_first = 0;
  int unsigned settings_at_first = 0;
  int unsigned resets = 0;
  int unsigned longest = 0;
  int unsigned count_peak = 0;
  logic checking = 1'b0;

  task automatic report(input string message);
    errors++;
    if (errors <= 20) $display("%0t: %s", $time, message);
  endtask

  function automatic void reference_reset();
    ref_started = 1'b0;
    ref_beats = 0;
    ref_position = 0;
    ref_length = 0;
    ref_window = '{settings: SettingsReset, dd: 1'b0, window_log: 4'(WindowLogMin)};
    ref_info = '0;
    ref_history_x = '0;
    ref_history_y = '0;
    ref_counted = 0;
    ref_previous_mode = ModeCma;
    ref_restart = 1'b0;
  endfunction

  function automatic int log_of(settings_t value);
    return (value.glog > 3'd4) ? 10 : 6 + int'(value.glog);
  endfunction

  // CMA or DD error of a window
  function automatic logic dd_of(settings_t value, int counted);
    case (value.mode)
      ModeDd, ModeDd3: return 1'b1;
      ModeAuto: return counted >= int'(value.auto_windows);
      default: return 1'b0;
    endcase
  endfunction

  // Check the handshake outputs of the cycle that ends at this edge, then step the reference
  always @(posedge clk) begin
    if (rst_n && checking) begin
      logic take;
      logic is_first;
      logic is_last;
      take = in_valid && advance;
      is_first = (ref_position == 0);
      is_last = !is_first && (ref_position == ref_length - 1);

      if (in_ready !== advance) report($sformatf("in_ready %b with advance %b", in_ready, advance));
      if (accept !== take) report($sformatf("accept %b, expected %b", accept, take));
      if (accept_last !== (take && is_last)) begin
        report($sformatf(
               "accept_last %b at position %0d of %0d", accept_last, ref_position, ref_length));
      end
      if (accept_report !== (take && ref_position == int'(Cfg.k_update))) begin
        report($sformatf("accept_report %b at position %0d", accept_report, ref_position));
      end

      if (take && is_first) begin
        settings_t value;
        value = settings;
        if (value.mode == ModeAuto) begin
          if (ref_restart || auto_restart || ref_previous_mode != ModeAuto) ref_counted = 0;
        end
        ref_window = '{
            settings: value,
            dd: dd_of(value, ref_counted),
            window_log: 4'(log_of(value))
        };
        if (value.mode == ModeAuto && !value.freeze && ref_counted < 255) ref_counted++;
        ref_previous_mode = value.mode;
        ref_restart = 1'b0;
        ref_length = 1 << log_of(value);
        windows++;
        dd_windows += int'(ref_window.dd);
        auto_restarts_at_first += int'(auto_restart);
        if (ref_counted > int'(count_peak)) count_peak = ref_counted;
      end else begin
        if (auto_restart) ref_restart = 1'b1;
        // The count is 0 before the first beat
        if (!ref_started) begin
          ref_window = '{
              settings: settings,
              dd: dd_of(settings, 0),
              window_log: 4'(log_of(settings))
          };
        end
      end

      if (take) begin
        ref_x = {in_beat.x, ref_history_x};
        ref_y = {in_beat.y, ref_history_y};
        ref_history_x = in_beat.x[BeatSamples-1-:HistorySamples];
        ref_history_y = in_beat.y[BeatSamples-1-:HistorySamples];
        ref_info = '{valid: 1'b1, first: is_first, last: is_last};
        ref_position = is_last ? 0 : ref_position + 1;
        if (ref_position > int'(longest)) longest = ref_position;
        ref_beats++;
        ref_started = 1'b1;
        accepted++;
      end else if (advance) begin
        ref_info = '0;
      end
    end
  end

  // Registered outputs, half a cycle after the edge
  task automatic check_registers();
    if (!rst_n) begin
      if (in_ready !== 1'b0) report("in_ready high in reset");
      if (info !== '0) report("sideband not cleared in reset");
    end
    if (info !== ref_info) report($sformatf("info %b, expected %b", info, ref_info));
    if (window !== ref_window) begin
      report($sformatf(
             "window settings differ: dd %b log %0d mode %0d, expected dd %b log %0d mode %0d",
             window.dd,
             window.window_log,
             window.settings.mode,
             ref_window.dd,
             ref_window.window_log,
             ref_window.settings.mode
             ));
    end
    if (started !== ref_started) report($sformatf("started %b, expected %b", started, ref_started));
    if (beat_count !== BeatCountWidth'(ref_beats)) begin
      report($sformatf("beat count %0d, expected %0d", beat_count, ref_beats));
    end
    if (info.valid === 1'b1) begin
      for (int unsigned e = 0; e < WindowSamples; e++) begin
        if (x_out[e] !== ref_x[e] || y_out[e] !== ref_y[e]) begin
          report($sformatf("beat %0d window element %0d differs", ref_beats - 1, e));
          break;
        end
      end
    end
  endtask

  function automatic in_beat_t random_beat();
    in_beat_t beat;
    for (int unsigned b = 0; b < $bits(in_beat_t); b += 32) begin
      beat[b+:32] = $urandom();
    end
    return beat;
  endfunction

  function automatic settings_t random_settings(settings_t base, phase_e phase);
    settings_t value;
    int pick;
    for (int unsigned b = 0; b < $bits(settings_t); b += 32) begin
      value[b+:32] = $urandom();
    end
    pick = $urandom_range(9);
    value.mode = (pick < 5) ? ModeAuto : mode_e'(pick % 4);
    value.freeze = ($urandom_range(4) == 0);
    pick = $urandom_range(19);
    value.glog = (pick < 15) ? 3'd0 : (pick < 17) ? 3'd1 : 3'($urandom());
    if (phase == PhaseLong) value.glog = 3'($urandom_range(4, 7));
    value.auto_windows = ($urandom_range(9) == 0) ? 8'($urandom()) : 8'($urandom_range(4));
    // Mostly only a few fields move, as register writes do
    if ($urandom_range(3) != 0) begin
      base.mode = value.mode;
      base.freeze = value.freeze;
      base.glog = value.glog;
      base.auto_windows = value.auto_windows;
      return base;
    end
    return value;
  endfunction

  task automatic apply_reset(input int unsigned cycles);
    checking = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    auto_restart = 1'b0;
    settings = SettingsReset;
    reference_reset();
    resets++;
    repeat (cycles) begin
      @(negedge clk);
      check_registers();
    end
    rst_n = 1'b1;
    checking = 1'b1;
  endtask

  initial begin
    int unsigned seed;
    int unsigned valid_percent;
    int unsigned stall_percent;
    int unsigned change_percent;
    int unsigned restart_percent;
    phase_e phase;

    // The simulator's seed draws the run, and +seed=N overrides it
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    in_beat  = random_beat();
    settings = SettingsReset;
    reference_reset();

    // Reset after time 0, because a simulator can miss a falling edge at time 0
    #1 apply_reset(3);

    // Random traffic, settings, restarts and resets
    valid_percent = 80;
    stall_percent = 0;
    change_percent = 2;
    restart_percent = 1;
    phase = PhaseSteady;
    for (int unsigned cycle = 1; cycle <= RandomCycles; cycle++) begin
      @(negedge clk);
      check_registers();

      if (cycle % PhaseCycles == 0) begin
        phase = phase_e'($urandom_range(PhaseCount - 1));
        valid_percent = (phase == PhaseSlow) ? 20 + $urandom_range(30) : 70 + $urandom_range(30);
        stall_percent = (phase == PhaseSteady) ? 0 : $urandom_range(40);
        change_percent = (phase == PhaseChanging) ? 20 : 2;
        restart_percent = (phase == PhaseChanging) ? 10 : 1;
        if (phase == PhaseLong) settings = random_settings(settings, phase);
        if (phase == PhaseSteady) begin
          // AUTO with a short CMA count, so that the count and its restarts decide the error
          settings.mode = ModeAuto;
          settings.glog = 3'd0;
          settings.auto_windows = 8'($urandom_range(1, 4));
          change_percent = 0;
          restart_percent = 0;
        end
      end
      if ($urandom_range(2999) == 0) begin
        apply_reset(2 + $urandom_range(3));
        continue;
      end

      in_valid = ($urandom_range(99) < valid_percent);
      in_beat = random_beat();
      stall_request = ($urandom_range(99) < stall_percent);

      // Settings and restarts, also in the cycle of a window's first beat
      if (phase == PhaseSteady) begin
        if (ref_position == 0 && in_valid) begin
          settings.freeze = ($urandom_range(3) == 0);
          settings.mode   = ($urandom_range(9) == 0) ? mode_e'($urandom_range(1) * 3) : ModeAuto;
          settings_at_first++;
        end
        auto_restart = ($urandom_range(999) < 3) ||
            (ref_position == 0 && in_valid && $urandom_range(9) == 0);
      end else begin
        if ($urandom_range(
                99
            ) < change_percent || (ref_position == 0 && in_valid && $urandom_range(
                1
            ) == 0)) begin
          if (phase != PhaseLong) settings = random_settings(settings, phase);
          settings_at_first += int'(ref_position == 0 && in_valid);
        end
        auto_restart = ($urandom_range(99) < restart_percent) ||
            (ref_position == 0 && in_valid && $urandom_range(3) == 0);
      end
    end

    // AUTO count up to saturation, with valid held high
    apply_reset(3);
    settings = SettingsReset;
    settings.mode = ModeAuto;
    settings.auto_windows = 8'd255;
    in_valid = 1'b1;
    stall_request = 1'b0;
    auto_restart = 1'b0;
    for (int unsigned cycle = 0; cycle < SaturationWindows * 64; cycle++) begin
      @(negedge clk);
      check_registers();
      in_beat = random_beat();
    end
    in_valid = 1'b0;
    @(negedge clk);
    check_registers();

    $display(
        "%0d beats in %0d windows, %0d in DD, longest position %0d, count peak %0d, %0d resets, %0d errors",
        accepted, windows, dd_windows, longest, count_peak, resets, errors);
    $display("%0d restarts and %0d settings changes in a first beat's cycle",
             auto_restarts_at_first, settings_at_first);
    if (longest < 1023 || count_peak < 255 || auto_restarts_at_first == 0) begin
      report("the run missed a directed case");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
