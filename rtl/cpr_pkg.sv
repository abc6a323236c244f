// Alterf-CPR configuration, element types and settings
package cpr_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned lanes;
    int unsigned d_max;
    int unsigned gap_slack;
    int unsigned k_delay;
  } cpr_cfg_t;

  localparam cpr_cfg_t CPR_CFG_DEFAULT = '{lanes: 48, d_max: 16, gap_slack: 2, k_delay: 18};
  localparam cpr_cfg_t CPR_CFG_LAYOUT = '{lanes: 12, d_max: 11, gap_slack: 2, k_delay: 18};

  // Datapath widths
  localparam int unsigned SampleWidth = 8;  // input and output I or Q
  localparam int unsigned SymbolWidth = 10;  // frequency-derotated I or Q, half-LSB units
  localparam int unsigned TermWidth = 12;  // joint fourth-power term U
  localparam int unsigned CoefWidth = 20;  // beta powers, unsigned fraction
  localparam int unsigned GuardBits = 6;  // filter guard bits below the U LSB
  localparam int unsigned StateWidth = 27;  // filter state F
  localparam int unsigned EstimateWidth = 20;  // filter output S as handed to the root
  localparam int unsigned PhaseWidth = 24;  // frequency accumulator, turns
  localparam int unsigned DeltaWidth = 22;  // frequency offset per symbol, turns
  localparam int unsigned AngleWidth = 12;  // arg of S, turns
  localparam int unsigned ThetaWidth = 14;  // phase estimate, turns
  localparam int unsigned TrigIndexWidth = 10;  // sine and cosine table index, turns
  localparam int unsigned TrigWidth = 12;  // sine and cosine value, amplitude 2047
  localparam int unsigned LaneWidth = 6;
  localparam int unsigned PilotTableDepth = 64;
  localparam int unsigned HardWidth = 4;
  localparam int unsigned RingWidth = 17;  // ring thresholds on the derotated power
  localparam int unsigned SignalWidth = 16;  // signal threshold, in units of 2^12 of the differential sum
  localparam int unsigned UpdateWidth = DeltaWidth;  // frequency-loop update of delta

  // Pipeline latency per unit, in advancing cycles
  localparam int unsigned LatencyIngress = 1;
  localparam int unsigned LatencyFreq = 3;
  localparam int unsigned LatencyModrem = 3;
  localparam int unsigned LatencyWiener = 16;
  localparam int unsigned LatencyUnwrap = 11;
  localparam int unsigned LatencyDerot = 4;

  // Frequency-error estimator beside the filter, in cycles from the modulation-removal output. The update
  // delay is the most that the loop delay K leaves, and the estimator may deliver its update earlier.
  localparam int unsigned FreqEstSignalDelay = 3;
  localparam int unsigned FreqEstUpdateDelay = 12;

  // Engine latency
  localparam int unsigned Latency = LatencyIngress + LatencyFreq + LatencyModrem + LatencyWiener +
      LatencyUnwrap + LatencyDerot;

  // Element types
  typedef logic signed [SampleWidth-1:0] sample_t;
  typedef struct packed {
    sample_t re;
    sample_t im;
  } cplx8_t;

  typedef logic signed [SymbolWidth-1:0] symbol_t;
  typedef struct packed {
    symbol_t re;
    symbol_t im;
  } cplx_symbol_t;

  typedef logic signed [TermWidth-1:0] term_t;
  typedef struct packed {
    term_t re;
    term_t im;
  } cplx_term_t;

  typedef logic signed [EstimateWidth-1:0] estimate_t;
  typedef struct packed {
    estimate_t re;
    estimate_t im;
  } cplx_estimate_t;

  typedef logic [CoefWidth-1:0] coef_t;
  typedef logic [ThetaWidth-1:0] theta_t;
  typedef logic [1:0] quadrant_t;
  typedef logic [HardWidth-1:0] hard_t;
  typedef logic [LaneWidth-1:0] lane_t;

  // Pilot slot, filled in lane order
  typedef struct packed {
    logic valid;
    lane_t lane;
    quadrant_t value_y;
    quadrant_t value_x;
  } pilot_slot_t;

  // One more slot than ceil(lanes/32), because a resynchronizing frame start can add a pilot
  function automatic int unsigned pilot_slots(int unsigned lanes);
    return (lanes + 31) / 32 + 1;
  endfunction

  // Pilot table entry
  typedef struct packed {
    quadrant_t y;
    quadrant_t x;
  } pilot_entry_t;

  // Settings other than the beta table
  typedef struct packed {
    // symbol group
    logic mod_16qam;
    logic differential;
    logic pilot_spacing_64;
    pilot_entry_t [PilotTableDepth-1:0] pilot_table;
    logic [RingWidth-1:0] ring_inner;
    logic [RingWidth-1:0] ring_outer;
    logic [2:0] outer_shift;
    logic [SampleWidth-2:0] slice_threshold;
    // estimator group
    logic [4:0] lag;
    logic [3:0] u_shift;
    logic signed [DeltaWidth-1:0] delta;
    logic loop_enable;
    logic [2:0] loop_gain;
    logic keep_delta;
    logic [SignalWidth-1:0] signal_threshold;
  } settings_t;

  localparam settings_t SettingsReset = '{
      mod_16qam: 1'b0,
      differential: 1'b0,
      pilot_spacing_64: 1'b0,
      pilot_table: '0,
      ring_inner: RingWidth'(5400),
      ring_outer: RingWidth'(12600),
      outer_shift: 3'd6,
      slice_threshold: 7'd30,
      lag: 5'd0,
      u_shift: 4'd8,
      delta: '0,
      loop_enable: 1'b0,
      loop_gain: 3'd0,
      keep_delta: 1'b0,
      signal_threshold: SignalWidth'(16)
  };

  // Monitors
  localparam int unsigned MonitorCountWidth = 16;  // slip and pilot-error counters, saturating
  localparam int unsigned ResidualWidth = 20;  // one beat's residual pilot sums
  localparam int unsigned MspeWidth = 32;  // a window's residual sums
  localparam int unsigned WindowWidth = 4;  // log2 of the window, in judged pilots
  localparam int unsigned WindowReset = 8;

  // APB4 address width
  localparam int unsigned ApbAddrWidth = 12;

endpackage
