// One build of the cpr_cd_output testbench, against rounded beats and counts from output_vectors.py
module bench_cpr_cd_output #(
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
  localparam int unsigned TimeWidth = fft_out_width(Points, 1'b1);
  localparam int unsigned CountWidth = $clog2(4 * Samples + 1);
  localparam int unsigned WatchdogCycles = 500;
  localparam int unsigned DrainCycles = 40;
  localparam int unsigned PhaseCycles = 300;

  typedef logic [Samples-1:0][2*TimeWidth-1:0] time_t;

  typedef enum int {
    KindBubble = 0,
    KindBeat   = 1,
    KindReset  = 2
  } kind_e;

  typedef struct {
    kind_e kind;
    time_t time_x;
    time_t time_y;
    beat_t beat;
    int    count;
  } slot_t;

  typedef enum int unsigned {
    ReadyAlways,
    ReadyRandom,
    ReadySlow,
    ReadyBlocked,
    ReadyAlternate,
    ReadyCount
  } ready_e;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic stall_q;
  logic advance;

  info_t info_in = '0;
  time_t time_x_in;
  time_t time_y_in;
  logic out_valid;
  logic out_ready = 1'b0;
  beat_t out_beat;
  logic stall_request;
  logic saturated_valid;
  logic [CountWidth-1:0] saturated_count;

  always #1.389 clk = ~clk;

  cpr_cd_output #(
      .CFG(CFG),
      .beat_t(beat_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .advance_i(advance),
      .info_i(info_in),
      .time_x_i(time_x_in),
      .time_y_i(time_y_in),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_beat_o(out_beat),
      .stall_request_o(stall_request),
      .saturated_valid_o(saturated_valid),
      .saturated_count_o(saturated_count)
  );

  // Stall register, as the top builds it from the request of this unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 1'b1;
    end else begin
      stall_q <= stall_request;
    end
  end

  assign advance = !stall_q;

  // Vectors
  slot_t slots[$];

  task automatic load_vectors(input string directory);
    int fd;
    int fields;
    int kind;
    string name;
    slot_t slot;

    name = {directory, "/", Build, "_slots.hex"};
    fd   = $fopen(name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    while (!$feof(
        fd
    )) begin
      fields =
          $fscanf(fd, "%d %h %h %h %d\n", kind, slot.time_x, slot.time_y, slot.beat, slot.count);
      if (fields == 5 && kind inside {[0 : 2]} && slot.count >= 0 && slot.count <= 4 * Samples) begin
        slot.kind = kind_e'(kind);
        slots.push_back(slot);
      end else if (fields > 0 || !$feof(fd)) begin
        $fatal(1, "unparsed line %0d of %s", slots.size() + 1, name);
      end
    end
    $fclose(fd);
    if (slots.size() == 0) $fatal(1, "no slots in %s", name);
  endtask

  // Reference: the slot in the rounding stage and the beats in the buffer, oldest first
  int stage = -1;
  int buffer[$];
  int next_slot = 0;
  int presented = -1;
  logic checking = 1'b0;
  // The pipeline stops after a cycle that ends with two beats buffered, and in the first cycle after reset
  logic stopped = 1'b1;

  int unsigned errors = 0;
  logic done = 1'b0;

  assign done_o   = done;
  assign errors_o = errors;

  int unsigned cycles = 0;
  int unsigned stalls = 0;
  int unsigned delivered = 0;
  int unsigned counted = 0;
  int unsigned saturated_total = 0;
  int unsigned full_counts = 0;
  int unsigned resets = 0;
  int unsigned first_cycle_slots = 0;
  logic first_cycle = 1'b0;
  // Buffer phase seen: occupancy, push, ready
  bit phase_seen[3][2][2];

  task automatic report(input string message);
    errors++;
    if (errors <= 20) $display("%0t: %s build: %s", $time, Build, message);
  endtask

  // Handshakes of the cycle that ends at this edge, then the reference step
  always @(posedge clk) begin
    if (rst_n && checking) begin
      logic push;
      logic pop;
      int   occupancy;
      cycles++;
      stalls += int'(!advance);
      occupancy = buffer.size();

      if (out_valid !== (occupancy != 0)) begin
        report($sformatf("out_valid %b with %0d beats buffered", out_valid, occupancy));
      end
      if (occupancy != 0 && out_beat !== slots[buffer[0]].beat) begin
        report($sformatf("slot %0d: beat differs from the expected one", buffer[0]));
      end
      if (advance !== !stopped) begin
        report($sformatf("advance %b with %0d beats buffered", advance, occupancy));
      end

      push = advance && stage >= 0 && slots[stage].kind == KindBeat;
      pop = (occupancy != 0) && out_ready;
      phase_seen[occupancy][push][out_ready] = 1'b1;

      if (saturated_valid !== push) begin
        report($sformatf("saturated_valid %b, expected %b", saturated_valid, push));
      end else if (push) begin
        if (saturated_count !== CountWidth'(slots[stage].count)) begin
          report($sformatf(
                 "slot %0d: saturated count %0d, expected %0d",
                 stage,
                 saturated_count,
                 slots[stage].count
                 ));
        end
        counted++;
        saturated_total += slots[stage].count;
        full_counts += int'(slots[stage].count == 4 * Samples);
      end

      if (pop) begin
        void'(buffer.pop_front());
        delivered++;
      end
      if (push) buffer.push_back(stage);
      if (stall_request !== (buffer.size() == 2)) begin
        report($sformatf(
               "stall request %b with %0d beats after the cycle", stall_request, buffer.size()));
      end
      stopped = (buffer.size() == 2);

      if (advance) begin
        stage = presented;
        if (presented >= 0) begin
          next_slot = presented + 1;
          first_cycle_slots += int'(first_cycle && slots[presented].kind == KindBeat);
        end
        first_cycle = 1'b0;
      end
    end
  end

  function automatic time_t noise();
    logic [$bits(time_t)-1:0] value;
    for (int unsigned b = 0; b < $bits(time_t); b += 32)
    value = (value << 32) | $bits(time_t)'($urandom());
    return time_t'(value);
  endfunction

  task automatic present(input int index);
    presented = index;
    if (index < 0) begin
      info_in   = '0;
      time_x_in = noise();
      time_y_in = noise();
      return;
    end
    info_in.valid = (slots[index].kind == KindBeat);
    info_in.apply = ($urandom_range(15) == 0);
    time_x_in = slots[index].time_x;
    time_y_in = slots[index].time_y;
  endtask

  task automatic apply_reset(input int unsigned cycles_low);
    checking = 1'b0;
    rst_n = 1'b0;
    stage = -1;
    buffer.delete();
    presented = -1;
    stopped   = 1'b1;
    resets++;
    repeat (cycles_low) begin
      @(negedge clk);
      if (out_valid !== 1'b0) report("out_valid high in reset");
      if (saturated_valid !== 1'b0) report("saturated_valid high in reset");
      if (stall_request !== 1'b0) report("stall request in reset");
    end
    rst_n = 1'b1;
    checking = 1'b1;
    first_cycle = 1'b1;
  endtask

  function automatic logic ready_of(ready_e mode, int unsigned cycle);
    unique case (mode)
      ReadyAlways: return 1'b1;
      ReadyRandom: return $urandom_range(1) == 1;
      ReadySlow: return $urandom_range(4) == 0;
      ReadyBlocked: return (cycle % 50) >= 40;
      default: return cycle % 2 == 0;
    endcase
  endfunction

  initial begin
    string directory;
    ready_e mode;
    int unsigned idle_cycles;
    int unsigned waiting;
    int unsigned missed;

    if (!$value$plusargs("vectors=%s", directory)) $fatal(1, "+vectors=DIR is required");
    load_vectors(directory);
    present(-1);

    // Reset after time 0, because a simulator can miss a falling edge at time 0
    #1 apply_reset(3);

    mode = ReadyRandom;
    idle_cycles = 0;
    waiting = 0;
    while (next_slot < slots.size() || idle_cycles < DrainCycles) begin
      @(negedge clk);

      // Watchdog
      if (advance === 1'b1) begin
        waiting = 0;
      end else if (++waiting > WatchdogCycles) begin
        report($sformatf("the pipeline has not advanced for %0d cycles", waiting));
        break;
      end
      if (cycles % PhaseCycles == 0) mode = ready_e'($urandom_range(ReadyCount - 1));

      if (next_slot < slots.size() && slots[next_slot].kind == KindReset) begin
        next_slot++;
        apply_reset(1 + $urandom_range(2));
        continue;
      end

      out_ready = ready_of(mode, cycles);
      if (next_slot < slots.size() && $urandom_range(15) != 0) begin
        present(next_slot);
      end else begin
        present(-1);
        if (next_slot >= slots.size()) begin
          out_ready = 1'b1;
          idle_cycles++;
        end
      end
    end

    // Buffer phases seen, leaving out a push into a full buffer because that stops the pipeline
    missed = 0;
    for (int occupancy = 0; occupancy < 3; occupancy++) begin
      for (int push = 0; push < 2; push++) begin
        for (int ready = 0; ready < 2; ready++) begin
          if (!(occupancy == 2 && push == 1) && !phase_seen[occupancy][push][ready]) begin
            $display("%s build: buffer phase %0d beats, push %0d, ready %0d never seen", Build,
                     occupancy, push, ready);
            missed++;
          end
        end
      end
    end

    $display(
        "%s build: %0d slots, %0d beats delivered, %0d counted (%0d components, %0d at 4M), %0d cycles",
        Build, slots.size(), delivered, counted, saturated_total, full_counts, cycles);
    $display("%s build: %0d stalled cycles, %0d resets, %0d beats in a first cycle after reset",
             Build, stalls, resets, first_cycle_slots);
    if (missed != 0 || full_counts == 0 || stalls == 0 || first_cycle_slots == 0 || delivered == 0) begin
      report("the run missed a directed case");
    end
    done = 1'b1;
  end

endmodule
