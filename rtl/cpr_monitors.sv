// Slip and pilot-error counters and the residual pilot error window
//
// Each beat leaving the unwrap unit brings its counts and its residual sums in one cycle. The two counters
// saturate at their maximum. The window sums run until the judged-pilot count reaches 2^W at the end of a
// beat, then the sums and the count move to the closed registers that software reads and the window starts
// again from zero. CLEAR and a window restart act after the beat of the same cycle, so CLEAR leaves zeros.
module cpr_monitors #(
    parameter cpr_pkg::cpr_cfg_t CFG = cpr_pkg::CPR_CFG_DEFAULT
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clear_i,
    input  logic                                  window_restart_i,
    input  logic [      cpr_pkg::WindowWidth-1:0] window_i,
    input  logic                                  beat_i,
    input  logic [                           1:0] slip_pilots_i,
    input  logic [                           2:0] pilot_errors_i,
    input  logic [                           1:0] judged_pilots_i,
    input  logic [    cpr_pkg::ResidualWidth-1:0] residual_num_i,
    input  logic [    cpr_pkg::ResidualWidth-1:0] residual_den_i,
    output logic [cpr_pkg::MonitorCountWidth-1:0] slip_count_o,
    output logic [cpr_pkg::MonitorCountWidth-1:0] pilot_error_count_o,
    output logic [cpr_pkg::MonitorCountWidth-1:0] mspe_pilots_o,
    output logic [        cpr_pkg::MspeWidth-1:0] mspe_num_o,
    output logic [        cpr_pkg::MspeWidth-1:0] mspe_den_o
);

  import cpr_pkg::*;

  typedef logic [MonitorCountWidth-1:0] count_t;
  typedef logic [MspeWidth-1:0] sum_t;

  localparam count_t CountMax = '1;

  // The window sums cannot wrap. Soft components saturate to plus or minus 127, so one polarization adds
  // at most 254^2 = 64516 to either sum and one judged pilot at most 129032. A window holds at most 2^W - 1
  // judged pilots before its closing beat and at most 3 in it, so with W = 15 a sum is at most
  // 32770 * 129032 = 4228378640 < 2^32. The judged-pilot count stays below 2^15 + 3 for the same reason.

  logic unused_cfg;
  assign unused_cfg = ^CFG;

  count_t slip_count_q;
  count_t error_count_q;
  count_t slip_sum;
  count_t error_sum;
  logic   slip_carry;
  logic   error_carry;

  count_t window_pilots_q;
  sum_t   window_num_q;
  sum_t   window_den_q;
  count_t window_pilots;
  sum_t   window_num;
  sum_t   window_den;
  count_t window_size;
  logic   window_close;

  count_t closed_pilots_q;
  sum_t   closed_num_q;
  sum_t   closed_den_q;

  // Saturating counters
  assign {slip_carry, slip_sum}   = slip_count_q + count_t'(slip_pilots_i);
  assign {error_carry, error_sum} = error_count_q + count_t'(pilot_errors_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slip_count_q  <= '0;
      error_count_q <= '0;
    end else if (clear_i) begin
      slip_count_q  <= '0;
      error_count_q <= '0;
    end else if (beat_i) begin
      slip_count_q  <= slip_carry ? CountMax : slip_sum;
      error_count_q <= error_carry ? CountMax : error_sum;
    end
  end

  // Window in progress, with this beat
  assign window_pilots = window_pilots_q + count_t'(judged_pilots_i);
  assign window_num = window_num_q + sum_t'(residual_num_i);
  assign window_den = window_den_q + sum_t'(residual_den_i);
  assign window_size = count_t'(1) << window_i;
  assign window_close = beat_i && window_pilots >= window_size;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_pilots_q <= '0;
      window_num_q <= '0;
      window_den_q <= '0;
    end else if (clear_i || window_restart_i || window_close) begin
      window_pilots_q <= '0;
      window_num_q <= '0;
      window_den_q <= '0;
    end else if (beat_i) begin
      window_pilots_q <= window_pilots;
      window_num_q <= window_num;
      window_den_q <= window_den;
    end
  end

  // Last closed window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_pilots_q <= '0;
      closed_num_q <= '0;
      closed_den_q <= '0;
    end else if (clear_i) begin
      closed_pilots_q <= '0;
      closed_num_q <= '0;
      closed_den_q <= '0;
    end else if (window_close) begin
      closed_pilots_q <= window_pilots;
      closed_num_q <= window_num;
      closed_den_q <= window_den;
    end
  end

  assign slip_count_o = slip_count_q;
  assign pilot_error_count_o = error_count_q;
  assign mspe_pilots_o = closed_pilots_q;
  assign mspe_num_o = closed_num_q;
  assign mspe_den_o = closed_den_q;

  // Assertions
`ifndef SYNTHESIS
  a_open_window_below_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_pilots_q < window_size);
  a_slips_at_judged_pilots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_i |-> slip_pilots_i <= judged_pilots_i);
  a_errors_at_judged_pilots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_i |-> pilot_errors_i <= 3'(2 * judged_pilots_i));
  a_residual_needs_judged_pilot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_i && judged_pilots_i == '0 |-> residual_num_i == '0 && residual_den_i == '0);
  a_window_sums_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_i |-> window_num >= window_num_q && window_den >= window_den_q);
  a_counters_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |=> slip_count_o >= $past(
      slip_count_o
  ) && pilot_error_count_o >= $past(
      pilot_error_count_o
  ));
`endif

endmodule
