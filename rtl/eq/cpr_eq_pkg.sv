// Butterfly equalizer configuration, element types and settings
package cpr_eq_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned lanes;
    int unsigned taps;
    int unsigned k_update;
  } cpr_eq_cfg_t;

  localparam cpr_eq_cfg_t CPR_EQ_CFG_DEFAULT = '{lanes: 48, taps: 11, k_update: 56};
  localparam cpr_eq_cfg_t CPR_EQ_CFG_LAYOUT = '{lanes: 12, taps: 11, k_update: 56};

  // The row-centring widths hold up to 15 taps, and the centre tap falls on an even sample only when
  // taps mod 4 is 3
  localparam int unsigned TapsMax = 15;

  function automatic bit taps_valid(int unsigned taps);
    return taps % 4 == 3 && taps <= TapsMax;
  endfunction

  // Adaptation subset, lanes 6i and 6i+1
  localparam int unsigned SubsetSpacing = 6;

  function automatic int unsigned subset_pairs(int unsigned lanes);
    return lanes / SubsetSpacing;
  endfunction

  function automatic int unsigned subset_lane(int unsigned index);
    return SubsetSpacing * (index / 2) + index % 2;
  endfunction

  // Datapath widths
  localparam int unsigned SampleWidth = 8;  // input and output I or Q
  localparam int unsigned TapWidth = 12;  // FIR tap, unity 2^TapFrac
  localparam int unsigned TapFrac = 10;
  localparam int unsigned AccWidth = 24;  // tap accumulator, unity 2^AccFrac
  localparam int unsigned AccFrac = 22;
  localparam int unsigned FullWidth = 25;  // FIR output before rounding
  localparam int unsigned SubsetWidth = 10;  // subset symbol p, quarter output LSB
  localparam int unsigned SubsetShift = TapFrac - 2;
  localparam int unsigned ErrorWidth = 8;  // quantized error
  localparam int unsigned GradWidth = 32;  // gradient sum of a window
  localparam int unsigned PhaseWidth = 18;  // carrier phase, turns
  localparam int unsigned AngleWidth = 16;  // omega and theta, 2^-18 turn
  localparam int unsigned SumWidth = 20;  // fourth-power sums handed to the CORDIC
  localparam int unsigned SmoothFrac = 8;  // extra bits of the frequency smoother
  localparam int unsigned SmoothWidth = SumWidth + SmoothFrac + 2;
  localparam int unsigned PowerWidth = 32;  // window power and error sums
  localparam int unsigned InputPowerWidth = 20;  // input power of one beat, which sets the step's scale
  localparam int unsigned CorrWidth = 32;  // window correlations
  localparam int unsigned ThetaSumWidth = 26;  // window sum of X-Y phase differences
  localparam int unsigned CountWidth = 16;  // event counters, saturating
  localparam int unsigned CentreLimitWidth = 6;  // row-centring limits, quarter taps
  localparam int unsigned CentroidWidth = 16;  // centroid readback, 2^-8 tap
  localparam int unsigned CentroidFrac = 8;
  localparam int unsigned BeatCountWidth = 32;
  localparam int unsigned WindowLogMin = 6;  // G = 2^(WindowLogMin + WINDOW.GLOG)
  localparam int unsigned WindowLogMax = 10;
  localparam int unsigned ApbAddrWidth = 12;

  // Pipeline latency per unit, in advancing cycles
  localparam int unsigned LatencyIngress = 1;
  localparam int unsigned LatencyFir = 4;
  localparam int unsigned LatencyOutput = 2;
  localparam int unsigned Latency = LatencyIngress + LatencyFir + LatencyOutput;

  // Adaptation path, FIR output to formed update
  // Their sum with the ingress and FIR latencies must stay within k_update, because an update has to be
  // formed before the beat that loads it.
  localparam int unsigned LatencyError = 32;
  localparam int unsigned LatencyGrad = 8;
  localparam int unsigned LatencyForm = 10;

  // Element types
  typedef cpr_pkg::cplx8_t cplx8_t;

  typedef logic signed [FullWidth-1:0] full_t;
  typedef struct packed {
    full_t re;
    full_t im;
  } cplx_full_t;

  typedef logic signed [TapWidth-1:0] tap_t;
  typedef struct packed {
    tap_t re;
    tap_t im;
  } cplx_tap_t;

  typedef logic signed [AccWidth-1:0] acc_t;
  typedef struct packed {
    acc_t re;
    acc_t im;
  } cplx_acc_t;

  typedef logic signed [ErrorWidth-1:0] error_t;
  typedef struct packed {
    error_t re;
    error_t im;
  } cplx_error_t;

  typedef logic signed [GradWidth-1:0] grad_t;
  typedef struct packed {
    grad_t re;
    grad_t im;
  } cplx_grad_t;

  typedef logic signed [CorrWidth-1:0] corr_t;
  typedef struct packed {
    corr_t re;
    corr_t im;
  } cplx_corr_t;

  typedef logic signed [AngleWidth-1:0] angle_t;

  // Filters of the butterfly, in tap-index order
  typedef enum logic [1:0] {
    FilterXX = 2'd0,
    FilterXY = 2'd1,
    FilterYX = 2'd2,
    FilterYY = 2'd3
  } filter_e;
  localparam int unsigned Filters = 4;

  // Modes
  typedef enum logic [1:0] {
    ModeCma  = 2'd0,
    ModeDd   = 2'd1,
    ModeAuto = 2'd2,
    ModeDd3  = 2'd3
  } mode_e;

  // Register settings, as written
  typedef struct packed {
    mode_e mode;
    logic mod_16qam;
    logic freeze;
    logic xy_align;
    logic centre;
    logic [15:0] r2_qpsk;
    logic [15:0] r2_16qam;
    logic [7:0] level_qpsk;
    logic [7:0] level_16qam;
    logic [4:0] mu_cma;
    logic [4:0] mu_dd;
    logic [4:0] lambda;
    logic [3:0] xy_shift;
    logic [4:0] cma_shift;
    logic [2:0] glog;
    logic [7:0] auto_windows;
    logic [3:0] freq_smooth;
    logic [19:0] track_threshold;
    logic [15:0] ring_inner;
    logic [15:0] ring_outer;
    logic [19:0] los_threshold;
    logic [19:0] floor_threshold;
    logic [7:0] rho;
    logic [CentreLimitWidth-1:0] centre_tc;
    logic [CentreLimitWidth-1:0] centre_td;
  } settings_t;

  localparam settings_t SettingsReset = '{
      mode: ModeCma,
      mod_16qam: 1'b0,
      freeze: 1'b0,
      xy_align: 1'b1,
      centre: 1'b1,
      r2_qpsk: 16'd4050,
      r2_16qam: 16'd2970,
      level_qpsk: 8'd45,
      level_16qam: 8'd15,
      mu_cma: 5'd4,
      mu_dd: 5'd4,
      lambda: 5'd0,
      xy_shift: 4'd2,
      cma_shift: 5'd16,
      glog: 3'd0,
      auto_windows: 8'd16,
      freq_smooth: 4'd4,
      track_threshold: 20'd64,
      ring_inner: 16'd1100,
      ring_outer: 16'd3100,
      los_threshold: 20'd16,
      floor_threshold: 20'd64,
      rho: 8'd128,
      centre_tc: 6'd6,
      centre_td: 6'd4
  };

  // Settings of one accumulation window, taken at its first beat
  typedef struct packed {
    settings_t settings;
    logic dd;  // DD error in this window (DD, or AUTO past its CMA windows)
    logic [3:0] window_log;  // log2 G
  } window_settings_t;

  // Sideband of a beat down the pipeline
  typedef struct packed {
    logic valid;
    logic first;  // first beat of an accumulation window
    logic last;   // last beat of an accumulation window
  } info_t;

  // Window result, correlator to tap bank
  typedef struct packed {
    window_settings_t window;
    logic los;
    logic reload;
    logic reinit;
    logic signed [AngleWidth-1:0] dtheta;  // mean X-Y phase difference, 2^-18 turn
    logic [PowerWidth-1:0] error_power;
    logic [InputPowerWidth-1:0] input_power;  // P_in >> g, as the LOS decision reads it
    angle_t omega;
  } window_result_t;

  // Window report, tap bank to registers at the report beat
  typedef logic signed [CentroidWidth-1:0] centroid_t;

  // Row-centring measurement of one window, from the centroid unit to the tap bank
  localparam int unsigned CentreKernelGain = 4;  // 1 4 6 4 1 sums to 2^4
  localparam int unsigned CentreSmoothWidth = TapWidth + CentreKernelGain;  // g, signed
  localparam int unsigned CentreQuantShift = 8;  // q = trunc(g / 2^8)
  localparam int unsigned CentreQuantWidth = CentreSmoothWidth - CentreQuantShift;  // q, signed
  localparam int unsigned EnergyWidth = 20;  // E of a row, unsigned
  localparam int unsigned MomentWidth = 24;  // M of a row, signed
  localparam int unsigned CentreDiffWidth = 42;  // D_c = M_Y E_X - M_X E_Y, signed
  localparam int unsigned EnergyProductWidth = 2 * EnergyWidth;

  typedef struct packed {
    logic [EnergyWidth-1:0] energy_x;
    logic moment_x_negative;
    logic [MomentWidth-1:0] moment_x_abs;
    logic diff_negative;
    logic [CentreDiffWidth-1:0] diff_abs;
    logic [EnergyProductWidth-1:0] energy_product;
    centroid_t centroid_x;
    centroid_t centroid_y;
  } centre_measure_t;

  typedef struct packed {
    logic los;
    logic reload;
    logic reinit;
    logic shift;  // the update moved a row
    logic measured;  // centroids measured in this window (not frozen)
    centroid_t centroid_x;
    centroid_t centroid_y;
    logic [PowerWidth-1:0] error_power;
    angle_t omega;
  } report_t;

endpackage
