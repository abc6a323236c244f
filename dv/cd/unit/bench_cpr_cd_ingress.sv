// One build of the cpr_cd_ingress testbench, against a beat-level reference of the history and monitors
module bench_cpr_cd_ingress #(
    parameter cpr_cd_pkg::cpr_cd_cfg_t CFG = cpr_cd_pkg::CPR_CD_CFG_DEFAULT,
    parameter type beat_t = cpr_cd_beat_pkg::beat_t,
    parameter string Build = "full"
) (
    output logic        done_o,
    output int unsigned errors_o
);

  import cpr_cd_pkg::*;

  localparam int unsigned Samples = CFG.samples;
  localparam int unsigned Points = CFG.points;
  localparam int unsigned History = CFG.history;
  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned PhaseCycles = 400;

  typedef cplx8_t [Points-1:0] block_t;
  typedef cplx8_t [History-1:0] history_t;

  typedef enum int unsigned {
    PhaseSteady,
    PhaseGappy,
    PhaseStalled,
    PhaseTagged,
    PhaseCount
  } phase_e;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic stall_q;
  logic stall_request = 1'b0;
  logic advance;

  logic in_valid = 1'b0;
  logic in_ready;
  beat_t in_beat;
  logic apply_tag = 1'b0;
  logic accept;
  logic started;
  logic [CountWidth-1:0] beat_count;
  info_t info;
  block_t block_x;
  block_t block_y;

  always #1.389 clk = ~clk;

  cpr_cd_ingress #(
      .CFG(CFG),
      .beat_t(beat_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .advance_i(advance),
      .in_valid_i(in_valid),
      .in_ready_o(in_ready),
      .in_beat_i(in_beat),
      .apply_tag_i(apply_tag),
      .accept_o(accept),
      .started_o(started),
      .beat_count_o(beat_count),
      .info_o(info),
      .block_x_o(block_x),
      .block_y_o(block_y)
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
  info_t ref_info;
  block_t ref_x;
  block_t ref_y;
  history_t ref_history_x;
  history_t ref_history_y;
  logic ref_after_gap;
  logic idle_since_accept;
  longint unsigned counted_beats;

  int unsigned errors = 0;
  logic done = 1'b0;

  assign done_o   = done;
  assign errors_o = errors;

  int unsigned cycles = 0;
  int unsigned accepted = 0;
  int unsigned stalls = 0;
  int unsigned first_beats = 0;
  int unsigned first_cycle_beats = 0;
  int unsigned gap_beats = 0;
  int unsigned tagged_beats = 0;
  int unsigned tagged_bubbles = 0;
  int unsigned tags_in_stall = 0;
  int unsigned resets = 0;
  logic first_cycle = 1'b0;
  logic checking = 1'b0;

  task automatic report(input string message);
    errors++;
    if (errors <= 20) $display("%0t: %s build: %s", $time, Build, message);
  endtask

  function automatic void reference_reset();
    ref_started = 1'b0;
    ref_beats = 0;
    ref_info = '0;
    ref_history_x = '0;
    ref_history_y = '0;
    counted_beats = 0;
    ref_after_gap = 1'b0;
    idle_since_accept = 1'b0;
  endfunction

  // Handshake of the cycle that ends at this edge, then the reference step
  always @(posedge clk) begin
    if (rst_n && checking) begin
      logic take;
      take = in_valid && advance;
      cycles++;
      stalls += int'(!advance);

      if (in_ready !== advance) report($sformatf("in_ready %b with advance %b", in_ready, advance));
      if (accept !== take) report($sformatf("accept %b, expected %b", accept, take));
      tags_in_stall += int'(apply_tag && !advance);

      if (advance) begin
        ref_info = '{valid: in_valid, apply: apply_tag};
        tagged_beats += int'(apply_tag && in_valid);
        tagged_bubbles += int'(apply_tag && !in_valid);
        first_cycle_beats += int'(first_cycle && in_valid);
        first_cycle = 1'b0;
      end
      if (take) begin
        ref_x = {in_beat.x, ref_history_x};
        ref_y = {in_beat.y, ref_history_y};
        ref_history_x = in_beat.x[Samples-1-:History];
        ref_history_y = in_beat.y[Samples-1-:History];
        ref_after_gap = idle_since_accept;
        idle_since_accept = 1'b0;
        ref_beats++;
        ref_started = 1'b1;
        accepted++;
      end else begin
        idle_since_accept = 1'b1;
      end
    end
  end

  // Registered outputs, half a cycle after the edge
  task automatic check_registers();
    if (!rst_n) begin
      if (in_ready !== 1'b0) report("in_ready high in reset");
      if (accept !== 1'b0) report("accept in reset");
    end
    if (info !== ref_info) report($sformatf("info %b, expected %b", info, ref_info));
    if (started !== ref_started) report($sformatf("started %b, expected %b", started, ref_started));
    if (beat_count !== CountWidth'(ref_beats)) begin
      report($sformatf("beat count %0d, expected %0d", beat_count, ref_beats));
    end
    // Directed cases, once per beat in the slot
    if (info.valid === 1'b1 && ref_beats != counted_beats) begin
      counted_beats = ref_beats;
      if (ref_beats == 1) begin
        first_beats++;
        if (block_x[History-1:0] !== '0 || block_y[History-1:0] !== '0) begin
          report("first beat after reset sees a history other than zero");
        end
      end
      gap_beats += int'(ref_after_gap);
    end
    if (info.valid === 1'b1) begin
      for (int unsigned e = 0; e < Points; e++) begin
        if (block_x[e] !== ref_x[e] || block_y[e] !== ref_y[e]) begin
          report($sformatf(
                 "beat %0d block sample %0d: x %h y %h, expected x %h y %h",
                 ref_beats - 1,
                 e,
                 block_x[e],
                 block_y[e],
                 ref_x[e],
                 ref_y[e]
                 ));
          break;
        end
      end
    end
  endtask

  function automatic beat_t random_beat();
    beat_t beat;
    for (int unsigned b = 0; b < $bits(beat_t); b += 32) beat[b+:32] = $urandom();
    // Now and then an extreme beat, so that the history carries -128 and 127
    if ($urandom_range(15) == 0) begin
      for (int unsigned j = 0; j < Samples; j++) begin
        beat.x[j] = ($urandom_range(1) == 0) ?
            '{re: -8'sd128, im: 8'sd127} : '{re: 8'sd127, im: -8'sd128};
        beat.y[j] = ($urandom_range(1) == 0) ?
            '{re: -8'sd128, im: -8'sd128} : '{re: 8'sd127, im: 8'sd127};
      end
    end
    return beat;
  endfunction

  task automatic apply_reset(input int unsigned cycles_low);
    checking = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    apply_tag = 1'b0;
    reference_reset();
    resets++;
    repeat (cycles_low) begin
      @(negedge clk);
      check_registers();
      // A beat may wait at the port through the reset
      in_valid = ($urandom_range(1) == 0);
      in_beat  = random_beat();
    end
    rst_n = 1'b1;
    checking = 1'b1;
    first_cycle = 1'b1;
  endtask

  initial begin
    int unsigned valid_percent;
    int unsigned stall_percent;
    int unsigned tag_percent;
    phase_e phase;

    in_beat = random_beat();
    reference_reset();

    // Reset after time 0, because a simulator can miss a falling edge at time 0
    #1 apply_reset(3);

    valid_percent = 80;
    stall_percent = 10;
    tag_percent   = 3;
    for (int unsigned cycle = 1; cycle <= RandomCycles; cycle++) begin
      @(negedge clk);
      check_registers();

      if (cycle % PhaseCycles == 0) begin
        phase = phase_e'($urandom_range(PhaseCount - 1));
        valid_percent = (phase == PhaseGappy) ? 10 + $urandom_range(40) : 70 + $urandom_range(30);
        stall_percent = (phase == PhaseStalled) ?
            30 + $urandom_range(40) : (phase == PhaseSteady) ? 0 : $urandom_range(20);
        tag_percent = (phase == PhaseTagged) ? 30 : 3;
      end
      if ($urandom_range(1999) == 0) begin
        apply_reset(1 + $urandom_range(3));
        continue;
      end

      in_valid = ($urandom_range(99) < valid_percent);
      in_beat = random_beat();
      apply_tag = ($urandom_range(99) < tag_percent);
      stall_request = ($urandom_range(99) < stall_percent);
    end

    // Reset with a beat waiting, which must be taken in the first cycle after reset
    apply_reset(2);
    in_valid = 1'b1;
    stall_request = 1'b0;
    repeat (4) begin
      @(negedge clk);
      check_registers();
      in_beat = random_beat();
    end
    in_valid = 1'b0;
    @(negedge clk);
    check_registers();

    $display("%s build: %0d beats in %0d cycles, %0d stalled, %0d resets", Build, accepted, cycles,
             stalls, resets);
    $display("%s build: %0d first beats after reset, %0d of them in the first cycle", Build,
             first_beats, first_cycle_beats);
    $display("%s build: %0d beats after a gap, tags on %0d beats, %0d bubbles and %0d stalls",
             Build, gap_beats, tagged_beats, tagged_bubbles, tags_in_stall);
    if (first_beats < 3 || first_cycle_beats == 0 || gap_beats == 0 || tagged_beats == 0 ||
        tagged_bubbles == 0 || tags_in_stall == 0) begin
      report("the run missed a directed case");
    end
    done = 1'b1;
  end

endmodule
