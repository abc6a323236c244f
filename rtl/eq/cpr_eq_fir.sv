// Butterfly FIR, four complex filters of N taps on 2L outputs
//
// We form each complex product with three multiplies, (a + jb)(c + jd) = (k1 - k3) + j(k1 + k2) with
// k1 = c(a + b), k2 = a(d - c) and k3 = b(c + d). Stage 1 registers local copies of the pre-added taps and
// samples, and stage 2 sums the products of each input polarization apart, which keeps the adder trees and
// their carry networks short. Stage 3 adds the two halves into the real and imaginary parts, and stage 4 only
// holds the output, which gives placement a free cycle to carry it to the output unit and the tracker.
module cpr_eq_fir #(
    parameter cpr_eq_pkg::cpr_eq_cfg_t CFG = cpr_eq_pkg::CPR_EQ_CFG_DEFAULT
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic                                                            advance_i,
    input  cpr_eq_pkg::info_t                                               info_i,
    input  cpr_eq_pkg::cplx8_t     [2*CFG.lanes+CFG.taps-3:0]               x_i,
    input  cpr_eq_pkg::cplx8_t     [2*CFG.lanes+CFG.taps-3:0]               y_i,
    input  cpr_eq_pkg::cplx_tap_t  [ cpr_eq_pkg::Filters-1:0][CFG.taps-1:0] taps_i,
    output cpr_eq_pkg::info_t                                               info_o,
    output cpr_eq_pkg::cplx_full_t [           CFG.lanes-1:0]               x_o,
    output cpr_eq_pkg::cplx_full_t [           CFG.lanes-1:0]               y_o
);

  import cpr_eq_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned Taps = CFG.taps;
  localparam int unsigned WindowSamples = 2 * Lanes + Taps - 2;
  localparam int unsigned Stages = LatencyFir;
  localparam int unsigned Polarizations = 2;

  // Each lane has a tap copy, and a sample copy for each output polarization, so that each register bit
  // feeds a single multiply. Synthesis leaves the buffers of a large load to layout, and a copy that four
  // lanes share puts about a nanosecond of unbuffered slew ahead of the first adder. The copies hold 133,056
  // register bits at 48 lanes. They all load at the same advance, which gives all lanes of a beat the same
  // taps.
  //
  // Tap k of lane n reads window element 2n + N - 1 - k.
  localparam int unsigned NewestOffset = Taps - 1;

  typedef logic signed [SampleWidth:0] sample_sum_t;
  typedef logic signed [TapWidth:0] tap_sum_t;

  // A sample with the sum of its parts
  typedef struct packed {
    cpr_pkg::sample_t re;
    cpr_pkg::sample_t im;
    sample_sum_t sum;
  } gauss_sample_t;

  // A tap with the difference and the sum of its parts
  typedef struct packed {
    tap_t re;
    tap_sum_t diff;
    tap_sum_t sum;
  } gauss_tap_t;

  typedef gauss_tap_t [Filters-1:0][Taps-1:0] tap_set_t;
  typedef gauss_sample_t [WindowSamples-1:0] sample_window_t;
  typedef gauss_sample_t [Taps-1:0] lane_window_t;

  // The three product sums of one output, re = common - real_term and im = common + imag_term
  typedef struct packed {
    full_t common;
    full_t imag_term;
    full_t real_term;
  } product_sums_t;

  // Partial sums of one lane by output and input polarization
  typedef product_sums_t [Polarizations-1:0][Polarizations-1:0] lane_partials_t;
  typedef cplx_full_t [Polarizations-1:0] lane_output_t;

  function automatic gauss_sample_t gauss_sample(cplx8_t value);
    gauss_sample_t result;
    result.re  = value.re;
    result.im  = value.im;
    result.sum = sample_sum_t'(value.re) + sample_sum_t'(value.im);
    return result;
  endfunction

  function automatic gauss_tap_t gauss_tap(cplx_tap_t value);
    gauss_tap_t result;
    result.re   = value.re;
    result.diff = tap_sum_t'(value.im) - tap_sum_t'(value.re);
    result.sum  = tap_sum_t'(value.re) + tap_sum_t'(value.im);
    return result;
  endfunction

  function automatic full_t product(full_t a, full_t b);
    return a * b;
  endfunction

  info_t [Stages-1:0] info_q;

  tap_set_t tap_d;
  // Keep the copies apart, because synthesis would merge equal registers.
  (* keep *) tap_set_t [Lanes-1:0] tap_q;
  sample_window_t [Polarizations-1:0] sample_d;
  (* keep *) lane_window_t [Lanes-1:0][Polarizations-1:0][Polarizations-1:0] sample_q;

  lane_partials_t [Lanes-1:0] partial_d;
  lane_partials_t [Lanes-1:0] partial_q;
  lane_output_t [Lanes-1:0] output_d;
  lane_output_t [Lanes-1:0] output_q;
  lane_output_t [Lanes-1:0] output_late_q;

  // Beat sideband
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_q <= '0;
    end else if (advance_i) begin
      info_q <= {info_q[Stages-2:0], info_i};
    end
  end

  assign info_o = info_q[Stages-1];

  // Stage 1: tap and sample copies with their pre-adds
  always_comb begin
    for (int filter = 0; filter < Filters; filter++) begin
      for (int k = 0; k < Taps; k++) begin
        tap_d[filter][k] = gauss_tap(taps_i[filter][k]);
      end
    end
    for (int element = 0; element < WindowSamples; element++) begin
      sample_d[0][element] = gauss_sample(x_i[element]);
      sample_d[1][element] = gauss_sample(y_i[element]);
    end
  end

  // Tap copies by lane, sample copies by lane and output polarization
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        tap_q[lane] <= tap_d;
        for (int target = 0; target < Polarizations; target++) begin
          for (int source = 0; source < Polarizations; source++) begin
            for (int k = 0; k < Taps; k++) begin
              sample_q[lane][target][source][k] <= sample_d[source][2*lane+NewestOffset-k];
            end
          end
        end
      end
    end
  end

  // Stage 2: partial sums of products by input polarization
  // Filter 2p + q takes input polarization q into output polarization p.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int target = 0; target < Polarizations; target++) begin
        for (int source = 0; source < Polarizations; source++) begin
          partial_d[lane][target][source] = '0;
          for (int k = 0; k < Taps; k++) begin
            gauss_tap_t tap;
            gauss_sample_t sample;
            tap = tap_q[lane][Polarizations*target+source][k];
            sample = sample_q[lane][target][source][k];
            partial_d[lane][target][source].common += product(full_t'(tap.re), full_t'(sample.sum));
            partial_d[lane][target][source].imag_term += product(
                full_t'(tap.diff), full_t'(sample.re)
            );
            partial_d[lane][target][source].real_term += product(
                full_t'(tap.sum), full_t'(sample.im)
            );
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      partial_q <= partial_d;
    end
  end

  // Stage 3: halves merged into real and imaginary parts
  // The partial sums wrap like the whole sum, so the result is exact in FullWidth bits.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int target = 0; target < Polarizations; target++) begin
        product_sums_t first;
        product_sums_t second;
        first = partial_q[lane][target][0];
        second = partial_q[lane][target][1];
        output_d[lane][target].re = first.common + second.common - first.real_term - second.real_term;
        output_d[lane][target].im = first.common + second.common + first.imag_term + second.imag_term;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      output_q <= output_d;
    end
  end

  // Stage 4: output register
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      output_late_q <= output_q;
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_output
    assign x_o[lane] = output_late_q[lane][0];
    assign y_o[lane] = output_late_q[lane][1];
  end

  // Assertions
`ifndef SYNTHESIS
  // The disable terms read the reset as a plain signal, which Verilator takes for a synchronous use.
  // verilator lint_off SYNCASYNCNET
  info_t [Stages-1:0] shadow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
    end else if (advance_i) begin
      shadow_q[0] <= info_i;
      for (int stage = 1; stage < Stages; stage++) begin
        shadow_q[stage] <= shadow_q[stage-1];
      end
    end
  end

  a_info_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) info_o == shadow_q[Stages-1]);
  a_sideband_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable(info_o));
  a_output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i && info_o.valid |=> $stable(
      x_o
  ) && $stable(
      y_o
  ));
  a_taps_at_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && info_i.valid |=> tap_q[0] == $past(
      tap_d
  ));

  lane_window_t [Lanes-1:0][Polarizations-1:0] sample_expected;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int source = 0; source < Polarizations; source++) begin
        for (int k = 0; k < Taps; k++) begin
          sample_expected[lane][source][k] = sample_d[source][2*lane+NewestOffset-k];
        end
      end
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_copy_checks
    for (genvar target = 0; target < Polarizations; target++) begin : g_target
      a_samples_at_advance :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          advance_i && info_i.valid |=> sample_q[lane][target] == $past(
          sample_expected[lane]
      ));
    end

    if (lane > 0) begin : g_tap_copy
      a_copies_agree :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          info_q[0].valid |-> tap_q[lane] == tap_q[0]);
    end
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
