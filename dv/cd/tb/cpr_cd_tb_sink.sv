// Downstream model driving out_ready_i
module cpr_cd_tb_sink (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  cpr_tb_pkg::sink_mode_e mode_i,
    input  int unsigned            ready_pct_i,
    input  int unsigned            seed_i,
    input  logic                   in_valid_i,
    input  logic                   in_ready_i,
    input  logic                   out_valid_i,
    output logic                   out_ready_o,
    output int unsigned            gap_stall_cycles_o
);

  import cpr_tb_pkg::*;

  // A gap stall burst holds ready low until the pipeline has stopped in a few idle input cycles,
  // or until the burst has run too long because nothing is coming out
  localparam int unsigned GapHitsMax = 4;
  localparam int unsigned HoldCyclesMax = 48;
  localparam int unsigned RunCyclesMax = 16;
  localparam int unsigned WaitDelayMax = 3;
  localparam int unsigned ResetSyncEdges = 3;

  int unsigned random_state;
  int unsigned countdown;
  int unsigned gap_hits;
  int unsigned pending_gap_stalls;
  int unsigned gap_goal;
  int unsigned hold_cycles;
  int unsigned cycles_out_of_reset;
  bit          holding;
  bit          armed;

  function automatic int unsigned draw(int unsigned range);
    return next_random(random_state) % range;
  endfunction

  initial begin
    out_ready_o = 1'b0;
    gap_stall_cycles_o = 0;
    pending_gap_stalls = 0;
    cycles_out_of_reset = 0;
    holding = 1'b0;
    armed = 1'b0;
    countdown = 0;
    gap_hits = 0;
    gap_goal = 1;
    hold_cycles = 0;
    wait (start_i);
    random_state = seed_state(seed_i, 2);
    out_ready_o  = mode_i inside {SinkAlways, SinkGapStall};
  end

  always @(posedge clk_i) begin
    if (start_i) begin
      bit gap_stall;

      // Idle input cycle in which the pipeline stood still
      gap_stall = rst_ni === 1'b1 && cycles_out_of_reset >= ResetSyncEdges &&
          in_valid_i === 1'b0 && in_ready_i === 1'b0;

      // Counted when the gap ends with an accepted beat, to leave out the idle tail of the stimulus
      if (rst_ni !== 1'b1) pending_gap_stalls = 0;
      else if (in_valid_i === 1'b1 && in_ready_i === 1'b1) begin
        gap_stall_cycles_o <= gap_stall_cycles_o + pending_gap_stalls;
        pending_gap_stalls = 0;
      end else if (gap_stall) pending_gap_stalls++;
      cycles_out_of_reset = rst_ni === 1'b1 ? cycles_out_of_reset + 1 : 0;

      case (mode_i)
        SinkAlways: out_ready_o <= 1'b1;

        SinkRandom: out_ready_o <= draw(100) < ready_pct_i;

        // Ready rises only after valid, after a random delay, and falls with the delivery
        SinkWaitValid: begin
          if (rst_ni !== 1'b1) begin
            out_ready_o <= 1'b0;
            armed = 1'b0;
          end else if (out_ready_o) begin
            if (out_valid_i === 1'b1) out_ready_o <= 1'b0;
          end else if (armed) begin
            if (countdown == 0) begin
              out_ready_o <= 1'b1;
              armed = 1'b0;
            end else begin
              countdown--;
            end
          end else if (out_valid_i === 1'b1) begin
            countdown = draw(WaitDelayMax + 1);
            if (countdown == 0) out_ready_o <= 1'b1;
            else begin
              countdown--;
              armed = 1'b1;
            end
          end
        end

        // Bursts of low ready aimed at idle input cycles, so that stalls land inside gaps
        SinkGapStall: begin
          if (holding) begin
            hold_cycles++;
            if (gap_stall) gap_hits++;
            if (gap_hits >= gap_goal || hold_cycles >= HoldCyclesMax) begin
              holding   = 1'b0;
              countdown = draw(RunCyclesMax + 1);
              out_ready_o <= 1'b1;
            end
          end else if (countdown == 0) begin
            holding = 1'b1;
            hold_cycles = 0;
            gap_hits = 0;
            gap_goal = 1 + draw(GapHitsMax);
            out_ready_o <= 1'b0;
          end else begin
            countdown--;
          end
        end

        default: out_ready_o <= 1'b1;
      endcase
    end
  end

endmodule
