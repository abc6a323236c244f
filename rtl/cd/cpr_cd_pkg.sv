// Dispersion compensator configuration, arithmetic schedule and element types
package cpr_cd_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned samples;  // M, new samples per polarization a beat
    int unsigned points;   // N, transform length
    int unsigned history;  // P, samples kept from the previous beat
  } cpr_cd_cfg_t;

  localparam cpr_cd_cfg_t CPR_CD_CFG_DEFAULT = '{samples: 96, points: 128, history: 32};
  localparam cpr_cd_cfg_t CPR_CD_CFG_LAYOUT = '{samples: 24, points: 32, history: 8};

  // The schedule tables below cover these two transform lengths
  function automatic bit cfg_valid(cpr_cd_cfg_t cfg);
    return (cfg.points == 128 || cfg.points == 32) && cfg.history == cfg.points / 4 &&
        cfg.samples == cfg.points - cfg.history;
  endfunction

  // Stream and coefficient formats
  localparam int unsigned SampleWidth = 8;
  localparam int unsigned CoefWidth = 12;  // bank entry, unity 2^CoefFrac
  localparam int unsigned CoefFrac = 10;
  localparam int signed CoefLimit = 1 << CoefFrac;  // components within [-CoefLimit, CoefLimit]
  localparam int unsigned TwiddleFrac = 10;  // FFT twiddles, unity 2^TwiddleFrac
  localparam int unsigned OutputShift = 3;  // inverse transform to output LSB

  // Chirp generator
  localparam int unsigned PhaseWidth = 32;  // phase and chirp, 2^-32 turn
  localparam int unsigned EdgeWidth = 8;  // band edge E, bins
  localparam int unsigned WindowFrac = 8;  // taper weights, unity 2^WindowFrac
  localparam int unsigned GenerateLatency = 4;  // busy for points + GenerateLatency cycles

  // Monitors and registers
  localparam int unsigned PowerLogWidth = 4;
  localparam int unsigned PowerLogMax = 10;  // window of 2^LOG accepted beats
  localparam int unsigned PowerWidth = 32;
  localparam int unsigned CountWidth = 32;
  localparam int unsigned ApbAddrWidth = 12;
  localparam logic [31:0] IdValue = 32'h4344_4310;

  // Pipeline latency per unit, in advancing cycles
  localparam int unsigned LatencyIngress = 1;
  localparam int unsigned LatencyMult = 2;
  localparam int unsigned LatencyOutput = 2;

  // Radix-4 steps ahead of the last radix-2 layer, log2 N = 2 steps + 1
  localparam int unsigned StepsMax = 3;

  function automatic int unsigned fft_steps(int unsigned points);
    return ($clog2(points) - 1) / 2;
  endfunction

  // One cycle for the two butterfly layers of a step and one for its twiddle layer. The last twiddle layer
  // shares its cycle with the radix-2 layer.
  function automatic int unsigned fft_latency(int unsigned points);
    return 2 * fft_steps(points);
  endfunction

  function automatic int unsigned latency(cpr_cd_cfg_t cfg);
    return LatencyIngress + 2 * fft_latency(cfg.points) + LatencyMult + LatencyOutput;
  endfunction

  // Advancing cycles from the cycle that takes an APPLY tag into the ingress to the bank load, inclusive
  function automatic int unsigned load_delay(cpr_cd_cfg_t cfg);
    return LatencyIngress + fft_latency(cfg.points) + 1;
  endfunction

  // Arithmetic schedule
  // Right shift with rounding after each twiddle layer, by step, and the signed word widths that hold any
  // value of a layer for any 8-bit input and any bank within the coefficient range. Index 0 of the width
  // table is the transform input, then each step's butterfly output and twiddle output, then the radix-2
  // output.
  typedef int unsigned step_table_t[StepsMax];
  typedef int unsigned width_table_t[2*StepsMax+2];

  function automatic int unsigned twiddle_shift(int unsigned points, bit inverse,
                                                int unsigned step);
    step_table_t table_128_forward = '{8, 11, 11};
    step_table_t table_128_inverse = '{12, 12, 10};
    step_table_t table_32_forward = '{8, 12, 0};
    step_table_t table_32_inverse = '{12, 10, 0};
    if (points == 128) return inverse ? table_128_inverse[step] : table_128_forward[step];
    return inverse ? table_32_inverse[step] : table_32_forward[step];
  endfunction

  function automatic int unsigned fft_width(int unsigned points, bit inverse, int unsigned layer);
    width_table_t table_128_forward = '{8, 11, 13, 15, 14, 16, 15, 16};
    width_table_t table_128_inverse = '{17, 18, 16, 17, 15, 16, 16, 16};
    width_table_t table_32_forward = '{8, 11, 13, 15, 13, 14, 0, 0};
    width_table_t table_32_inverse = '{15, 16, 14, 15, 15, 15, 0, 0};
    if (points == 128) return inverse ? table_128_inverse[layer] : table_128_forward[layer];
    return inverse ? table_32_inverse[layer] : table_32_forward[layer];
  endfunction

  // Transform output width, which is the last entry in use
  function automatic int unsigned fft_out_width(int unsigned points, bit inverse);
    return fft_width(points, inverse, 2 * fft_steps(points) + 1);
  endfunction

  // Element types
  typedef cpr_pkg::cplx8_t cplx8_t;

  typedef logic signed [CoefWidth-1:0] coef_t;
  typedef struct packed {
    coef_t re;
    coef_t im;
  } cplx_coef_t;

  // Sideband of a pipeline slot
  typedef struct packed {
    logic valid;  // the slot holds an accepted beat
    logic apply;  // the slot carries the APPLY tag
  } info_t;

  // Register settings
  typedef struct packed {
    logic [PhaseWidth-1:0] chirp;
    logic [EdgeWidth-1:0] band_edge;
    logic [PowerLogWidth-1:0] power_log;
  } settings_t;

  function automatic settings_t settings_reset(cpr_cd_cfg_t cfg);
    settings_t settings;
    settings.chirp = '0;
    settings.band_edge = EdgeWidth'(cfg.points / 2);
    settings.power_log = PowerLogWidth'(PowerLogMax);
    return settings;
  endfunction

  // Reset bank entry of bin k, a pure delay of P/2 samples given by exp(-j 2 pi f / 8) with f the signed bin
  // index. The generator writes the same value with a zero chirp and no band edge.
  function automatic cplx_coef_t delay_coef(int unsigned points, int unsigned bin);
    int unsigned eighth;
    cplx_coef_t  value;
    eighth = bin % 8;
    unique case (eighth)
      0: value = '{re: 12'sd1024, im: 12'sd0};
      1: value = '{re: 12'sd724, im: -12'sd724};
      2: value = '{re: 12'sd0, im: -12'sd1024};
      3: value = '{re: -12'sd724, im: -12'sd724};
      4: value = '{re: -12'sd1024, im: 12'sd0};
      5: value = '{re: -12'sd724, im: 12'sd724};
      6: value = '{re: 12'sd0, im: 12'sd1024};
      default: value = '{re: 12'sd724, im: 12'sd724};
    endcase
    return value;
  endfunction

endpackage
