// Row-centring measurement of the tap bank
//
// A start, at the acceptance of the last beat of a window that adapts, walks the FIR taps one position a
// cycle. Each position also reads the two positions on either side, zero past the ends, and smooths every
// part by 1 4 6 4 1. The energy E and the moment M of both rows are then summed over five stages (smoothing,
// division by 256 towards zero and square, the energy of the position, its weight, the sums). The products
// of the centroid difference take five stages more, by halves of the first factor and quarters of E, and
// both centroid readbacks a restoring division of one quotient bit a cycle, in parallel. The results hold
// from done until the next start, which the tap bank only gives after the window's report beat.
module cpr_eq_centroid #(
    parameter cpr_eq_pkg::cpr_eq_cfg_t CFG = cpr_eq_pkg::CPR_EQ_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input cpr_eq_pkg::cplx_tap_t [cpr_eq_pkg::Filters-1:0][CFG.taps-1:0] taps_i,
    output logic done_o,
    output cpr_eq_pkg::centre_measure_t measure_o
);

  import cpr_eq_pkg::*;

  localparam int unsigned Taps = CFG.taps;
  localparam int unsigned Centre = (Taps - 1) / 2;
  localparam int unsigned Rows = 2;
  localparam int unsigned RowX = 0;
  localparam int unsigned RowY = 1;
  localparam int unsigned CrossYX = 0;  // M_Y E_X
  localparam int unsigned CrossXY = 1;  // M_X E_Y
  localparam int unsigned Parts = 4;  // re and im of the row's two filters
  localparam int unsigned KernelTaps = 5;
  localparam int unsigned KernelHalf = KernelTaps / 2;
  localparam int unsigned SquareWidth = 2 * CentreQuantWidth - 1;
  localparam int unsigned PositionWidth = SquareWidth + 2;  // e_r(k), up to 2^16
  localparam int unsigned WeightWidth = $clog2(Centre + 1) + 1;
  localparam int unsigned WeightedWidth = PositionWidth + WeightWidth;
  // Products by halves of the first factor and quarters of E, added in pairs and then whole
  localparam int unsigned Quarters = 4;
  localparam int unsigned Quarter = EnergyWidth / Quarters;
  localparam int unsigned MomentSplit = MomentWidth / 2;
  localparam int unsigned MomentHalfWidth = MomentWidth - MomentSplit + Quarter + 1;
  localparam int unsigned MomentPartWidth = MomentWidth + Quarter + 1;
  localparam int unsigned MomentPairWidth = MomentPartWidth + Quarter;
  localparam int unsigned CrossWidth = MomentWidth + EnergyWidth + 1;  // M_Y E_X
  localparam int unsigned CrossDiffWidth = CrossWidth + 1;
  localparam int unsigned EnergySplit = EnergyWidth / 2;
  localparam int unsigned EnergyHalfWidth = EnergyWidth - EnergySplit + Quarter;
  localparam int unsigned EnergyPartWidth = EnergyWidth + Quarter;
  localparam int unsigned EnergyPairWidth = EnergyPartWidth + Quarter;

  // The quotient 256 |M| / E stays at or below 256 Centre
  localparam int unsigned QuotientWidth = $clog2((Centre << CentroidFrac) + 1);
  localparam int unsigned DividendWidth = MomentWidth + CentroidFrac;
  localparam int unsigned DivisorWidth = EnergyWidth + QuotientWidth - 1;
  localparam int unsigned RemainderWidth = DividendWidth + 1;

  // Schedule, in cycles counted from the one after the start
  localparam int unsigned SumFirst = 4;
  localparam int unsigned Summed = Taps + SumFirst;
  localparam int unsigned DiffReady = Summed + 6;
  localparam int unsigned DivideLast = Summed + QuotientWidth;
  localparam int unsigned CentroidReady = DivideLast + 2;
  localparam int unsigned Finish = (DiffReady > CentroidReady) ? DiffReady : CentroidReady;
  localparam int unsigned SequenceWidth = $clog2(Finish + 1);

  typedef logic [SequenceWidth-1:0] count_t;
  typedef logic signed [CentreSmoothWidth-1:0] smooth_t;
  typedef tap_t [KernelTaps-1:0] kernel_t;
  typedef logic signed [CentreQuantWidth-1:0] quant_t;
  typedef logic [SquareWidth-1:0] square_t;
  typedef logic [PositionWidth-1:0] position_t;
  typedef logic signed [WeightWidth-1:0] weight_t;
  typedef logic signed [WeightedWidth-1:0] weighted_t;
  typedef logic [EnergyWidth-1:0] energy_t;
  typedef logic signed [MomentWidth-1:0] moment_t;
  typedef logic signed [MomentHalfWidth-1:0] moment_half_t;
  typedef struct packed {
    moment_half_t low;
    moment_half_t high;
  } moment_part_t;
  typedef logic signed [MomentPartWidth-1:0] moment_whole_t;
  typedef logic signed [MomentPairWidth-1:0] moment_pair_t;
  typedef logic signed [CrossWidth-1:0] cross_t;
  typedef logic signed [CrossDiffWidth-1:0] cross_diff_t;
  typedef logic [EnergyHalfWidth-1:0] energy_half_t;
  typedef struct packed {
    energy_half_t low;
    energy_half_t high;
  } energy_part_t;
  typedef logic [EnergyPartWidth-1:0] energy_whole_t;
  typedef logic [EnergyPairWidth-1:0] energy_pair_t;
  typedef logic signed [CentreDiffWidth-1:0] diff_t;
  typedef logic [DividendWidth-1:0] dividend_t;
  typedef logic [DivisorWidth-1:0] divisor_t;
  typedef logic signed [RemainderWidth-1:0] remainder_t;
  typedef logic [QuotientWidth-1:0] quotient_t;

  typedef moment_part_t [Quarters-1:0] moment_parts_t;
  typedef moment_pair_t [1:0] moment_pairs_t;
  typedef energy_part_t [Quarters-1:0] energy_parts_t;
  typedef energy_pair_t [1:0] energy_pairs_t;

  typedef struct packed {
    dividend_t remainder;
    divisor_t divisor;
    quotient_t quotient;
    logic negative;
    logic zero;
  } divide_t;

  // g = T(k - 2) + 4 T(k - 1) + 6 T(k) + 4 T(k + 1) + T(k + 2)
  function automatic smooth_t smooth_of(kernel_t part);
    smooth_t outer;
    smooth_t inner;
    smooth_t middle;
    outer  = smooth_t'(part[0]) + smooth_t'(part[4]);
    inner  = smooth_t'(part[1]) + smooth_t'(part[3]);
    middle = smooth_t'(part[2]);
    return outer + (inner <<< 2) + (middle <<< 2) + (middle <<< 1);
  endfunction

  // The floor, plus one for a negative g with a fraction, divides by 256 towards zero
  function automatic quant_t quant_of(smooth_t value);
    logic round_up;
    round_up = value[CentreSmoothWidth-1] && (value[CentreQuantShift-1:0] != '0);
    return quant_t'(value >>> CentreQuantShift) + quant_t'({1'b0, round_up});
  endfunction

  function automatic square_t square_of(smooth_t value);
    logic signed [SquareWidth:0] wide;
    wide = (SquareWidth + 1)'(quant_of(value));
    return square_t'(wide * wide);
  endfunction

  // Distance from the centre of the position that the weighing stage holds
  function automatic weight_t weight_of(count_t count);
    return weight_t'(int'(count) - int'(Centre) - int'(SumFirst) + 1);
  endfunction

  // M times each quarter of E, by the low (unsigned) and high (signed) halves of M
  function automatic moment_parts_t moment_parts_of(moment_t moment, energy_t energy);
    moment_parts_t parts;
    moment_half_t quarter_value;
    for (int quarter = 0; quarter < int'(Quarters); quarter++) begin
      quarter_value = moment_half_t'({1'b0, energy[Quarter*quarter+:Quarter]});
      parts[quarter].low = moment_half_t'({1'b0, moment[MomentSplit-1:0]}) * quarter_value;
      parts[quarter].high = moment_half_t'($signed(moment[MomentWidth-1:MomentSplit])) * quarter_value;
    end
    return parts;
  endfunction

  function automatic moment_whole_t moment_whole_of(moment_part_t part);
    return moment_whole_t'(part.low) + (moment_whole_t'(part.high) <<< MomentSplit);
  endfunction

  function automatic moment_pairs_t moment_pairs_of(moment_parts_t parts);
    moment_pairs_t pairs;
    for (int pair = 0; pair < 2; pair++) begin
      pairs[pair] = moment_pair_t'(moment_whole_of(parts[2*pair])) +
          (moment_pair_t'(moment_whole_of(parts[2*pair+1])) <<< Quarter);
    end
    return pairs;
  endfunction

  function automatic cross_t cross_of(moment_pairs_t pairs);
    return cross_t'($signed(pairs[0])) + (cross_t'($signed(pairs[1])) <<< (2 * Quarter));
  endfunction

  // The first E times each quarter of the second, by halves of the first
  function automatic energy_parts_t energy_parts_of(energy_t first, energy_t second);
    energy_parts_t parts;
    energy_half_t quarter_value;
    for (int quarter = 0; quarter < int'(Quarters); quarter++) begin
      quarter_value = energy_half_t'(second[Quarter*quarter+:Quarter]);
      parts[quarter].low = energy_half_t'(first[EnergySplit-1:0]) * quarter_value;
      parts[quarter].high = energy_half_t'(first[EnergyWidth-1:EnergySplit]) * quarter_value;
    end
    return parts;
  endfunction

  function automatic energy_whole_t energy_whole_of(energy_part_t part);
    return energy_whole_t'(part.low) + (energy_whole_t'(part.high) << EnergySplit);
  endfunction

  function automatic energy_pairs_t energy_pairs_of(energy_parts_t parts);
    energy_pairs_t pairs;
    for (int pair = 0; pair < 2; pair++) begin
      pairs[pair] = energy_pair_t'(energy_whole_of(parts[2*pair])) +
          (energy_pair_t'(energy_whole_of(parts[2*pair+1])) << Quarter);
    end
    return pairs;
  endfunction

  function automatic moment_t moment_abs(moment_t value);
    return value[MomentWidth-1] ? -value : value;
  endfunction

  function automatic divide_t divide_start(moment_t moment, energy_t energy);
    divide_t state;
    state.remainder = dividend_t'(moment_abs(moment)) << CentroidFrac;
    state.divisor = divisor_t'(energy) << (QuotientWidth - 1);
    state.quotient = '0;
    state.negative = moment[MomentWidth-1];
    state.zero = (energy == '0);
    return state;
  endfunction

  // One quotient bit, from the highest down
  function automatic divide_t divide_step(divide_t state);
    divide_t next;
    remainder_t trial;
    next = state;
    trial = remainder_t'(state.remainder) - remainder_t'(state.divisor);
    next.quotient = {state.quotient[QuotientWidth-2:0], !trial[RemainderWidth-1]};
    if (!trial[RemainderWidth-1]) begin
      next.remainder = dividend_t'(trial);
    end
    next.divisor = state.divisor >> 1;
    return next;
  endfunction

  function automatic centroid_t centroid_of(quotient_t quotient, logic negative, logic zero);
    centroid_t value;
    value = centroid_t'({1'b0, quotient});
    if (zero) return '0;
    return negative ? -value : value;
  endfunction

  logic busy_q;
  logic done_q;
  count_t count_q;
  logic [Taps-1:0] walk_q;

  kernel_t [Rows-1:0][Parts-1:0] kernel;
  smooth_t [Rows-1:0][Parts-1:0] smooth_q;
  square_t [Rows-1:0][Parts-1:0] square_q;
  position_t [Rows-1:0] position_q;
  position_t [Rows-1:0] weighed_energy_q;
  weighted_t [Rows-1:0] weighted_q;
  energy_t [Rows-1:0] energy_q;
  moment_t [Rows-1:0] moment_q;

  // Operand copies of the sums, one for each product that reads them, so that no sum bit drives every
  // multiplier of the product stage. Synthesis would merge equal registers, so keep marks each copy.
  (* keep *) moment_t [1:0] operand_moment_q;
  (* keep *) energy_t [1:0] operand_energy_q;
  (* keep *) energy_t [1:0] operand_energy_pair_q;
  moment_parts_t [1:0] moment_parts_q;
  moment_pairs_t [1:0] moment_pairs_q;
  energy_parts_t energy_parts_q;
  energy_pairs_t energy_pairs_q;
  cross_t [1:0] cross_q;
  cross_diff_t diff_wide;
  diff_t diff_q;
  divide_t [Rows-1:0] divide_q;
  centre_measure_t measure_q;

  // Sequence, with the position read by the smoothing also kept one-hot in walk_q so that the tap
  // multiplexers take a register as their select rather than a decode of count_q
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
      walk_q  <= '0;
    end else if (start_i) begin
      busy_q  <= 1'b1;
      done_q  <= 1'b0;
      count_q <= '0;
      walk_q  <= Taps'(1);
    end else if (busy_q) begin
      count_q <= count_q + 1'b1;
      walk_q  <= walk_q << 1;
      if (count_q == count_t'(Finish - 1)) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  assign done_o = done_q;

  // Tap positions count_q - 2 to count_q + 2, zero outside the filter
  always_comb begin
    kernel = '0;
    for (int offset = 0; offset < int'(KernelTaps); offset++) begin
      for (int tap = 0; tap < int'(Taps); tap++) begin
        for (int position = 0; position < int'(Taps); position++) begin
          if (position + offset == tap + int'(KernelHalf)) begin
            for (int row = 0; row < int'(Rows); row++) begin
              for (int filter = 0; filter < 2; filter++) begin
                kernel[row][2*filter][offset] |= walk_q[position] ? taps_i[2*row+filter][tap].re : '0;
                kernel[row][2*filter+1][offset] |= walk_q[position] ? taps_i[2*row+filter][tap].im : '0;
              end
            end
          end
        end
      end
    end
  end

  // Smoothing of position count_q
  always_ff @(posedge clk_i) begin
    if (busy_q && count_q < count_t'(Taps)) begin
      for (int row = 0; row < int'(Rows); row++) begin
        for (int part = 0; part < int'(Parts); part++) begin
          smooth_q[row][part] <= smooth_of(kernel[row][part]);
        end
      end
    end
  end

  // Divided by 256 and squared
  always_ff @(posedge clk_i) begin
    if (busy_q && count_q <= count_t'(Taps)) begin
      for (int row = 0; row < int'(Rows); row++) begin
        for (int part = 0; part < int'(Parts); part++) begin
          square_q[row][part] <= square_of(smooth_q[row][part]);
        end
      end
    end
  end

  // Energy of the position, then weighted by its distance from the centre
  always_ff @(posedge clk_i) begin
    if (busy_q) begin
      for (int row = 0; row < int'(Rows); row++) begin
        position_q[row] <= position_t'(square_q[row][0]) + position_t'(square_q[row][1]) +
            position_t'(square_q[row][2]) + position_t'(square_q[row][3]);
        weighed_energy_q[row] <= position_q[row];
        weighted_q[row] <= weighted_t'($signed(
            {1'b0, position_q[row]}
        )) * weighted_t'(weight_of(
            count_q
        ));
      end
    end
  end

  // Row sums, cleared by the start
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      energy_q <= '0;
      moment_q <= '0;
    end else if (busy_q && count_q >= count_t'(SumFirst) && count_q < count_t'(Summed)) begin
      for (int row = 0; row < int'(Rows); row++) begin
        energy_q[row] <= energy_q[row] + energy_t'(weighed_energy_q[row]);
        moment_q[row] <= moment_q[row] + moment_t'($signed(weighted_q[row]));
      end
    end
  end

  // Operand copies, cross products in quarters of E, their pairs, the whole products, the difference, then
  // its magnitude
  always_ff @(posedge clk_i) begin
    if (busy_q && count_q == count_t'(Summed)) begin
      operand_moment_q[CrossYX] <= moment_q[RowY];
      operand_moment_q[CrossXY] <= moment_q[RowX];
      operand_energy_q[CrossYX] <= energy_q[RowX];
      operand_energy_q[CrossXY] <= energy_q[RowY];
      operand_energy_pair_q <= energy_q;
      measure_q.energy_x <= energy_q[RowX];
      measure_q.moment_x_negative <= moment_q[RowX][MomentWidth-1];
      measure_q.moment_x_abs <= moment_abs(moment_q[RowX]);
    end
    if (busy_q && count_q == count_t'(Summed + 1)) begin
      moment_parts_q[CrossYX] <= moment_parts_of(
          operand_moment_q[CrossYX], operand_energy_q[CrossYX]
      );
      moment_parts_q[CrossXY] <= moment_parts_of(
          operand_moment_q[CrossXY], operand_energy_q[CrossXY]
      );
      energy_parts_q <= energy_parts_of(operand_energy_pair_q[RowX], operand_energy_pair_q[RowY]);
    end
    if (busy_q && count_q == count_t'(Summed + 2)) begin
      moment_pairs_q[CrossYX] <= moment_pairs_of(moment_parts_q[CrossYX]);
      moment_pairs_q[CrossXY] <= moment_pairs_of(moment_parts_q[CrossXY]);
      energy_pairs_q <= energy_pairs_of(energy_parts_q);
    end
    if (busy_q && count_q == count_t'(Summed + 3)) begin
      cross_q[CrossYX] <= cross_of(moment_pairs_q[CrossYX]);
      cross_q[CrossXY] <= cross_of(moment_pairs_q[CrossXY]);
      measure_q.energy_product <= EnergyProductWidth'(energy_pairs_q[0]) +
          (EnergyProductWidth'(energy_pairs_q[1]) << (2 * Quarter));
    end
    if (busy_q && count_q == count_t'(Summed + 4)) begin
      diff_q <= diff_t'(diff_wide);
    end
    if (busy_q && count_q == count_t'(Summed + 5)) begin
      measure_q.diff_negative <= diff_q[CentreDiffWidth-1];
      measure_q.diff_abs <= diff_q[CentreDiffWidth-1] ? CentreDiffWidth'(-diff_q) :
          CentreDiffWidth'(diff_q);
    end
  end

  assign diff_wide = cross_diff_t'($signed(
      cross_q[CrossYX]
  )) - cross_diff_t'($signed(
      cross_q[CrossXY]
  ));

  // Centroid readbacks
  always_ff @(posedge clk_i) begin
    if (busy_q && count_q == count_t'(Summed)) begin
      for (int row = 0; row < int'(Rows); row++) begin
        divide_q[row] <= divide_start(moment_q[row], energy_q[row]);
      end
    end else if (busy_q && count_q > count_t'(Summed) && count_q <= count_t'(DivideLast)) begin
      for (int row = 0; row < int'(Rows); row++) begin
        divide_q[row] <= divide_step(divide_q[row]);
      end
    end
    if (busy_q && count_q == count_t'(DivideLast + 1)) begin
      measure_q.centroid_x <= centroid_of(
          divide_q[RowX].quotient, divide_q[RowX].negative, divide_q[RowX].zero
      );
      measure_q.centroid_y <= centroid_of(
          divide_q[RowY].quotient, divide_q[RowY].negative, divide_q[RowY].zero
      );
    end
  end

  assign measure_o = measure_q;

  // Assertions
`ifndef SYNTHESIS
  // The window's result reaches the tap bank no sooner than this many cycles after its last beat
  localparam int unsigned ResultDelay = LatencyIngress + LatencyFir + LatencyError + LatencyGrad;

  if (Finish + 1 > ResultDelay) begin : g_schedule_check
    $error(
        "cpr_eq_centroid: the measurement takes %0d cycles, more than %0d", Finish + 1, ResultDelay
    );
  end

  typedef logic signed [63:0] wide_t;

  localparam wide_t SmoothMin = -(wide_t'(1) <<< (CentreSmoothWidth - 1));
  localparam wide_t QuantMin = -(wide_t'(1) <<< (CentreQuantWidth - 1));
  localparam wide_t QuantStep = wide_t'(1) <<< CentreQuantShift;
  localparam wide_t KernelWeight[KernelTaps] = '{1, 4, 6, 4, 1};

  wide_t [Rows-1:0] energy_whole;
  wide_t [Rows-1:0] moment_whole;
  wide_t diff_whole;
  wide_t [Rows-1:0] centroid_whole;
  logic smooth_whole_fits;
  logic quant_truncates;

  function automatic wide_t tap_whole(int filter, int tap, logic imaginary);
    if (tap < 0 || tap >= int'(Taps)) return '0;
    return imaginary ? wide_t'(taps_i[filter][tap].im) : wide_t'(taps_i[filter][tap].re);
  endfunction

  // Sums of the design's arithmetic on the taps as they stand, with the division rounding towards zero
  always_comb begin
    smooth_whole_fits = 1'b1;
    for (int row = 0; row < int'(Rows); row++) begin
      energy_whole[row] = '0;
      moment_whole[row] = '0;
      for (int tap = 0; tap < int'(Taps); tap++) begin
        for (int filter = 2 * row; filter < 2 * row + 2; filter++) begin
          for (int imaginary = 0; imaginary < 2; imaginary++) begin
            wide_t smooth;
            wide_t quant;
            smooth = '0;
            for (int offset = 0; offset < int'(KernelTaps); offset++) begin
              smooth += KernelWeight[offset] *
                  tap_whole(filter, tap + offset - int'(KernelHalf), imaginary[0]);
            end
            quant = smooth / QuantStep;
            smooth_whole_fits &= smooth >= SmoothMin && smooth < -SmoothMin && quant >= QuantMin &&
                quant < -QuantMin;
            energy_whole[row] += quant * quant;
            moment_whole[row] += (wide_t'(tap) - wide_t'(Centre)) * quant * quant;
          end
        end
      end
      centroid_whole[row] = (energy_whole[row] == 0) ? wide_t'(0) :
          (moment_whole[row] <<< CentroidFrac) / energy_whole[row];
    end
    diff_whole = moment_whole[RowY] * energy_whole[RowX] - moment_whole[RowX] * energy_whole[RowY];
  end

  // The rounding that the square stage forms, against a division and against the negated g
  always_comb begin
    quant_truncates = 1'b1;
    for (int row = 0; row < int'(Rows); row++) begin
      for (int part = 0; part < int'(Parts); part++) begin
        wide_t smooth;
        wide_t quant;
        smooth = wide_t'(smooth_q[row][part]);
        quant  = wide_t'(quant_of(smooth_q[row][part]));
        quant_truncates &= quant == smooth / QuantStep;
        if (smooth != SmoothMin) begin
          quant_truncates &= wide_t'(quant_of(-smooth_q[row][part])) == -quant;
        end
      end
    end
  end

  // The taps hold still from the start to done, so the whole sums on them must match
  a_taps_still_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q && !start_i |=> $stable(taps_i));
  a_smooth_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) smooth_whole_fits);
  a_quant_truncates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   busy_q && count_q >= count_t'(1) && count_q <= count_t'(Taps) |-> quant_truncates);
  a_sums_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   energy_whole[RowX] < (1 << EnergyWidth) && energy_whole[RowY] < (1 << EnergyWidth) &&
                   moment_whole[RowX] >= -(1 << (MomentWidth - 1)) &&
                   moment_whole[RowX] < (1 << (MomentWidth - 1)) &&
                   moment_whole[RowY] >= -(1 << (MomentWidth - 1)) &&
                   moment_whole[RowY] < (1 << (MomentWidth - 1)));
  a_diff_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   diff_whole >= -(wide_t'(1) <<< (CentreDiffWidth - 1)) &&
                   diff_whole < (wide_t'(1) <<< (CentreDiffWidth - 1)));
  a_diff_wide_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   busy_q && count_q == count_t'(Summed + 4) |-> wide_t'(diff_wide) == wide_t'(diff_t'(diff_wide)));
  a_measure_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   busy_q && !start_i && count_q == count_t'(Finish - 1) |=>
                   wide_t'(measure_q.energy_x) == energy_whole[RowX] &&
                   wide_t'(measure_q.moment_x_abs) ==
                   (moment_whole[RowX] < 0 ? -moment_whole[RowX] : moment_whole[RowX]) &&
                   measure_q.moment_x_negative == (moment_whole[RowX] < 0) &&
                   wide_t'(measure_q.diff_abs) == (diff_whole < 0 ? -diff_whole : diff_whole) &&
                   measure_q.diff_negative == (diff_whole < 0) &&
                   wide_t'(measure_q.energy_product) == energy_whole[RowX] * energy_whole[RowY] &&
                   wide_t'(measure_q.centroid_x) == centroid_whole[RowX] &&
                   wide_t'(measure_q.centroid_y) == centroid_whole[RowY]);
  a_centroid_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_q |->
                   measure_q.centroid_x >= -centroid_t'(Centre << CentroidFrac) &&
                   measure_q.centroid_x <= centroid_t'(Centre << CentroidFrac) &&
                   measure_q.centroid_y >= -centroid_t'(Centre << CentroidFrac) &&
                   measure_q.centroid_y <= centroid_t'(Centre << CentroidFrac));
  a_done_after_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(busy_q && done_q));
  a_walk_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   walk_q == ((busy_q && count_q < count_t'(Taps)) ? (Taps'(1) << count_q) : '0));
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> count_q < count_t'(Finish));
`endif

endmodule
