// This unit holds the shadow bank, which software writes through COEF_DATA or the chirp generator fills. A
// GENERATE copies CHIRP and EDGE and runs the phase recursion over f = -N/2 to N/2 - 1, one bin a cycle,
// through the table, the band window and the rounding into the bank in five stages. PENDING holds from an
// accepted APPLY to the bank load in the multiply unit, and an APPLY that meets a stopped pipeline waits in
// a flag until the next advancing cycle, where the ingress takes the tag.
module cpr_cd_coef #(
    parameter cpr_cd_pkg::cpr_cd_cfg_t CFG = cpr_cd_pkg::CPR_CD_CFG_DEFAULT
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            advance_i,
    // Only the monitor reads the power window
    // verilator lint_off UNUSEDSIGNAL
    input  cpr_cd_pkg::settings_t                           settings_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                            apply_i,
    input  logic                                            generate_i,
    input  logic                                            coef_write_i,
    input  logic                   [$clog2(CFG.points)-1:0] coef_index_i,
    input  cpr_cd_pkg::cplx_coef_t                          coef_wdata_i,
    input  logic                                            load_i,
    output cpr_cd_pkg::cplx_coef_t [        CFG.points-1:0] shadow_o,
    output logic                                            busy_o,
    output logic                                            pending_o,
    output logic                                            apply_tag_o
);

  import cpr_cd_pkg::*;

  localparam int unsigned Points = CFG.points;
  localparam int unsigned History = CFG.history;
  localparam int unsigned IndexWidth = $clog2(Points);
  localparam int unsigned TrigIndexWidth = cpr_pkg::TrigIndexWidth;
  localparam int unsigned TrigWidth = cpr_pkg::TrigWidth;
  localparam int unsigned WeightWidth = WindowFrac + 1;
  localparam int unsigned ProductWidth = TrigWidth + WeightWidth + 1;
  localparam int unsigned RoundShift = WindowFrac + 1;
  localparam int unsigned DistanceWidth = IndexWidth + 2;
  localparam int unsigned BusyCycles = Points + GenerateLatency;

  // Stages of a bin, by the bit of stage_valid_q that it sets
  localparam int unsigned StagePhase = 0;
  localparam int unsigned StageIndex = 1;
  localparam int unsigned StageTrig = 2;
  localparam int unsigned StageProduct = 3;
  localparam int unsigned StageRound = 4;
  localparam int unsigned Stages = 5;

  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic [IndexWidth-1:0] count_t;
  typedef logic [IndexWidth:0] magnitude_t;
  typedef logic [WeightWidth-1:0] weight_t;
  typedef logic signed [TrigWidth-1:0] trig_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [DistanceWidth-1:0] distance_t;

  // b f in 2^-32 turn per bin, -P/(2N) turns
  localparam phase_t LinearStep = phase_t'(-(longint'(History) << (PhaseWidth - IndexWidth - 1)));
  localparam magnitude_t EdgeMax = magnitude_t'(Points / 2);
  localparam product_t RoundHalf = product_t'(1 << (RoundShift - 1));
  localparam coef_t CoefMax = coef_t'(CoefLimit);
  localparam coef_t CoefMin = coef_t'(-CoefLimit);

  // Taper weights past the band edge
  localparam weight_t WeightOne = weight_t'(1 << WindowFrac);
  localparam weight_t WeightTaper1 = weight_t'(219);
  localparam weight_t WeightTaper2 = weight_t'(128);
  localparam weight_t WeightTaper3 = weight_t'(37);

  function automatic weight_t weight_of(magnitude_t magnitude, magnitude_t band_edge);
    distance_t distance;
    distance = distance_t'(magnitude) - distance_t'(band_edge);
    if (distance <= 0) return WeightOne;
    if (distance == distance_t'(1)) return WeightTaper1;
    if (distance == distance_t'(2)) return WeightTaper2;
    if (distance == distance_t'(3)) return WeightTaper3;
    return '0;
  endfunction

  // Divide by 2^9 with halves away from zero, which keeps the set symmetric
  function automatic coef_t round_away(product_t value);
    product_t biased;
    biased = value + RoundHalf - product_t'(value < 0);
    return coef_t'(biased >>> RoundShift);
  endfunction

  logic [Stages-1:0] stage_valid_q;

  // Phase recursion
  phase_t chirp;
  phase_t phase_q;
  phase_t step_q;
  phase_t twice_chirp_q;
  count_t count_q;
  magnitude_t band_edge_q;
  logic last_bin;

  // Later stages
  logic [TrigIndexWidth-1:0] trig_index_q;
  count_t index_bin_q;
  weight_t index_weight_q;
  trig_t cos_value;
  trig_t sin_value;
  trig_t cos_q;
  trig_t sin_q;
  count_t trig_bin_q;
  weight_t trig_weight_q;
  product_t product_re_q;
  product_t product_im_q;
  count_t product_bin_q;
  cplx_coef_t round_coef_q;
  count_t round_bin_q;

  // Bank port
  logic bank_write;
  count_t bank_index;
  cplx_coef_t bank_wdata;
  cplx_coef_t [Points-1:0] bank_q;

  logic pending_q;
  logic waiting_q;

  // Stage valids
  assign last_bin = count_q == count_t'(Points - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q[StagePhase] <= generate_i || (stage_valid_q[StagePhase] && !last_bin);
      stage_valid_q[Stages-1:1] <= stage_valid_q[Stages-2:0];
    end
  end

  assign busy_o = |stage_valid_q;

  // Phase recursion, exact on wrapping 32-bit words
  assign chirp  = settings_i.chirp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      step_q <= '0;
      twice_chirp_q <= '0;
      count_q <= '0;
      band_edge_q <= '0;
    end else if (generate_i) begin
      phase_q <= chirp << (2 * IndexWidth - 2);
      step_q <= chirp - (chirp << IndexWidth) + LinearStep;
      twice_chirp_q <= chirp << 1;
      count_q <= '0;
      band_edge_q <= (settings_i.band_edge > EdgeWidth'(EdgeMax)) ? EdgeMax :
          magnitude_t'(settings_i.band_edge);
    end else if (stage_valid_q[StagePhase]) begin
      phase_q <= phase_q + step_q;
      step_q  <= step_q + twice_chirp_q;
      count_q <= count_q + 1'b1;
    end
  end

  // Table index and window weight. Bin k = f mod N is the count with its top bit flipped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_index_q <= '0;
      index_bin_q <= '0;
      index_weight_q <= '0;
    end else if (stage_valid_q[StagePhase]) begin
      trig_index_q <= phase_q[PhaseWidth-1-:TrigIndexWidth] +
          TrigIndexWidth'(phase_q[PhaseWidth-TrigIndexWidth-1]);
      index_bin_q <= {~count_q[IndexWidth-1], count_q[IndexWidth-2:0]};
      index_weight_q <= weight_of(
          count_q[IndexWidth-1] ? magnitude_t'(count_q[IndexWidth-2:0]) :
          EdgeMax - magnitude_t'(count_q),
          band_edge_q
      );
    end
  end

  // Sine and cosine
  cpr_sincos u_sincos (
      .index_i(trig_index_q),
      .cos_o  (cos_value),
      .sin_o  (sin_value)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cos_q <= '0;
      sin_q <= '0;
      trig_bin_q <= '0;
      trig_weight_q <= '0;
    end else if (stage_valid_q[StageIndex]) begin
      cos_q <= cos_value;
      sin_q <= sin_value;
      trig_bin_q <= index_bin_q;
      trig_weight_q <= index_weight_q;
    end
  end

  // Window weight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_re_q  <= '0;
      product_im_q  <= '0;
      product_bin_q <= '0;
    end else if (stage_valid_q[StageTrig]) begin
      product_re_q  <= product_t'(signed'({1'b0, trig_weight_q}) * cos_q);
      product_im_q  <= product_t'(signed'({1'b0, trig_weight_q}) * sin_q);
      product_bin_q <= trig_bin_q;
    end
  end

  // Rounding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_coef_q <= '0;
      round_bin_q  <= '0;
    end else if (stage_valid_q[StageProduct]) begin
      round_coef_q.re <= round_away(product_re_q);
      round_coef_q.im <= round_away(product_im_q);
      round_bin_q <= product_bin_q;
    end
  end

  // Shadow bank, written by the generator or by software, never both in one cycle
  assign bank_write = stage_valid_q[StageRound] || coef_write_i;
  assign bank_index = stage_valid_q[StageRound] ? round_bin_q : coef_index_i;
  assign bank_wdata = stage_valid_q[StageRound] ? round_coef_q : coef_wdata_i;

  for (genvar k = 0; k < Points; k++) begin : g_bank
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_q[k] <= delay_coef(Points, k);
      end else if (bank_write && bank_index == count_t'(k)) begin
        bank_q[k] <= bank_wdata;
      end
    end
  end

  assign shadow_o = bank_q;

  // APPLY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      waiting_q <= 1'b0;
    end else begin
      pending_q <= apply_i || (pending_q && !load_i);
      waiting_q <= (apply_i || waiting_q) && !advance_i;
    end
  end

  assign pending_o   = pending_q;
  assign apply_tag_o = advance_i && (apply_i || waiting_q);

  // Assertions
`ifndef SYNTHESIS
  // The disable terms read the reset as a plain signal, which Verilator takes for a synchronous use
  // verilator lint_off SYNCASYNCNET
  typedef logic [$clog2(BusyCycles+2)-1:0] busy_age_t;

  logic tagged_q;
  busy_age_t busy_age_q;

  // Cycles since the GENERATE, counted to one past BUSY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_age_q <= '0;
    end else if (generate_i) begin
      busy_age_q <= busy_age_t'(1);
    end else if (busy_age_q != '0 && busy_age_q <= busy_age_t'(BusyCycles)) begin
      busy_age_q <= busy_age_q + 1'b1;
    end else begin
      busy_age_q <= '0;
    end
  end

  // Set by the tag, cleared by the next APPLY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tagged_q <= 1'b0;
    end else if (apply_tag_o) begin
      tagged_q <= 1'b1;
    end else if (apply_i) begin
      tagged_q <= 1'b0;
    end
  end

  a_one_request_a_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(apply_i && generate_i) && !(apply_i && coef_write_i) && !(generate_i && coef_write_i));
  a_requests_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply_i || generate_i || coef_write_i |-> !busy_o && !pending_o);
  a_busy_pending_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(busy_o && pending_o));
  a_busy_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_o == (busy_age_q != '0 && busy_age_q <= busy_age_t'(BusyCycles)));
  a_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(stage_valid_q[StageRound] && coef_write_i));
  a_bank_held_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_o |-> !bank_write);
  a_bank_stable_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_o |=> $stable(bank_q));
  a_load_only_when_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> pending_o && !waiting_q);
  a_pending_from_apply :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_i |=> pending_o);
  a_tag_needs_apply :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_tag_o |-> apply_i || waiting_q);
  a_tag_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_tag_o |-> apply_i || !tagged_q);
  a_wait_ends_at_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting_q && advance_i |=> !waiting_q);
  a_waiting_means_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting_q |-> pending_o);
  a_coefficients_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_write |-> bank_wdata.re >= CoefMin && bank_wdata.re <= CoefMax &&
      bank_wdata.im >= CoefMin && bank_wdata.im <= CoefMax);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
