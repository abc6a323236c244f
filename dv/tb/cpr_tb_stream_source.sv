// Equalizer stream, resets and register accesses played from stim.txt
module cpr_tb_stream_source #(
    parameter type in_beat_t  = logic,
    parameter type apb_req_t  = logic,
    parameter type apb_resp_t = logic
) (
    input  logic                clk_i,
    input  logic                start_i,
    input  int unsigned         seed_i,
    output logic                rst_no,
    output logic                in_valid_o,
    input  logic                in_ready_i,
    output in_beat_t            in_beat_o,
    output apb_req_t            apb_req_o,
    input  apb_resp_t           apb_resp_i,
    output logic                done_o,
    output int unsigned         accepted_o,
    output logic                failed_o,
    output cpr_tb_pkg::reason_t reason_o
);

  import cpr_tb_pkg::*;

  localparam int unsigned BeatBits = $bits(in_beat_t);
  localparam int unsigned BeatDigits = (BeatBits + 3) / 4;
  localparam int unsigned FillBits = (BeatBits + 31) / 32 * 32;
  localparam int unsigned PowerOnResetCycles = 4;
  localparam int unsigned ResetSyncEdges = 3;
  localparam int unsigned ResetWaits = 2;

  typedef struct {
    bit          write;
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    logic [31:0] mask;
    bit          error;
    int          line;
  } apb_op_t;

  typedef struct {
    string text;
    int    number;
  } stim_line_t;

  apb_op_t     apb_queue        [$];
  stim_line_t  ahead            [$];
  int unsigned random_state;
  longint      edges;
  string       stim_path;
  int          stim_file;
  int          lines_read;
  int          line_number;
  bit          after_reset;
  bit          beat_after_reset;

  // Access that spans a held reset, run beside the beats
  apb_op_t     span_op;
  bit          span_started;
  bit          span_running;

  cpr_tb_apb_master #(
      .apb_req_t (apb_req_t),
      .apb_resp_t(apb_resp_t)
  ) u_apb (
      .clk_i     (clk_i),
      .apb_req_o (apb_req_o),
      .apb_resp_i(apb_resp_i)
  );

  initial edges = 0;
  always @(posedge clk_i) edges <= edges + 1;

  // Report once, then park this thread
  task automatic fail(input string text);
    if (!failed_o) begin
      reason_o = to_reason(text);
      failed_o = 1'b1;
    end
    forever @(posedge clk_i);
  endtask

  function automatic in_beat_t random_beat();
    logic [FillBits-1:0] fill;
    for (int i = 0; i < FillBits / 32; i++) fill[32*i+:32] = next_random(random_state);
    return in_beat_t'(fill[BeatBits-1:0]);
  endfunction

  task automatic run_apb(input apb_op_t op, input int expected_waits);
    bit ok;
    string message;
    if (op.write) u_apb.write(op.addr, op.data, op.strb, op.error, expected_waits, ok, message);
    else u_apb.read(op.addr, op.data, op.mask, op.error, expected_waits, ok, message);
    if (!ok) begin
      $display("source: stim.txt line %0d: %s", op.line, message);
      fail($sformatf("line %0d: %s", op.line, message));
    end
  endtask

  // Stimulus lines without blanks and comments, read ahead as far as asked
  function automatic bit peek_line(input int unsigned index, output string text);
    string raw;
    while (ahead.size() <= index) begin
      if ($fgets(raw, stim_file) == 0) return 1'b0;
      lines_read++;
      raw = strip(raw);
      if (raw.len() != 0 && raw[0] != "#") ahead.push_back('{raw, lines_read});
    end
    text = ahead[index].text;
    return 1'b1;
  endfunction

  function automatic bit parse_apb(input string line, input int number, output apb_op_t op);
    int fields;
    int error;
    op.write = line[0] == "W";
    op.line  = number;
    op.strb  = '0;
    op.mask  = '0;
    if (op.write) fields = $sscanf(line, "W %h %h %h %d", op.addr, op.data, op.strb, error);
    else fields = $sscanf(line, "R %h %h %h %d", op.addr, op.data, op.mask, error);
    op.error = error[0];
    return fields == 4 && count_words(line) == 5 && error inside {0, 1};
  endfunction

  function automatic bit parse_beat(input string line, output in_beat_t beat);
    int fields;
    int number;
    string hex;
    fields = $sscanf(line, "B %d %s", number, hex);
    if (fields != 2 || count_words(
            line
        ) != 3 || number < 0 || hex.len() != BeatDigits || !is_lower_hex(
            hex
        )) begin
      return 1'b0;
    end
    void'($sscanf(hex, "%h", beat));
    return 1'b1;
  endfunction

  // X CYCLES, or X CYCLES HOLD for a reset across which the next beat stays offered for HOLD edges
  function automatic bit parse_reset(input string line, output int cycles, output int hold);
    int fields;
    hold = 0;
    case (count_words(
        line
    ))
      2: fields = $sscanf(line, "X %d", cycles) == 1;
      3: fields = $sscanf(line, "X %d %d", cycles, hold) == 2 && hold >= 1 && hold <= cycles;
      default: fields = 0;
    endcase
    return fields != 0 && cycles >= 2;
  endfunction

  function automatic bit is_apb_line(input string line);
    return line.len() > 0 && (line[0] == "W" || line[0] == "R");
  endfunction

  // APB lines of a gap, run back to back from the current edge; returns the edges they took
  task automatic run_apb_queue(output int unsigned taken);
    longint first;
    first = edges;
    while (apb_queue.size() > 0) run_apb(apb_queue.pop_front(), 0);
    taken = int'(edges - first);
  endtask

  // Beat with its idle cycles, started right after the previous beat was accepted. With span, the access
  // in span_op is started so that its setup phase ends at the edge that accepts the beat.
  task automatic play_beat(input int unsigned idle, input in_beat_t beat, input bit span,
                           input int span_waits);
    int unsigned taken;
    if (idle > 0 || apb_queue.size() > 0) begin
      in_valid_o <= 1'b0;
      in_beat_o  <= random_beat();
    end
    run_apb_queue(taken);
    if (taken > idle) begin
      fail($sformatf(
           "line %0d: idle too short (%0d idle cycles, register accesses took %0d)",
           line_number,
           idle,
           taken
           ));
    end
    repeat (idle - taken) @(posedge clk_i);
    in_valid_o <= 1'b1;
    in_beat_o  <= beat;
    if (span) begin
      // in_ready_o is settled by the falling edge, so the setup phase goes out there, half a cycle before
      // the edge that accepts the beat. Starting it at a rising edge would need that acceptance known a
      // whole cycle ahead, which a stalling demapper does not allow.
      do @(negedge clk_i); while (in_ready_i !== 1'b1);
      span_started = 1'b1;
      span_running = 1'b1;
      fork
        begin
          run_apb(span_op, span_waits);
          span_running = 1'b0;
        end
      join_none
      @(posedge clk_i);
      if (in_ready_i !== 1'b1) begin
        fail($sformatf(
             "line %0d: in_ready_o fell between the falling and the rising edge", line_number));
      end
    end else begin
      do @(posedge clk_i); while (in_ready_i !== 1'b1);
    end
    accepted_o++;
  endtask

  // First beat after a release, presented together with at most one APB line while still in reset
  task automatic play_beat_after_reset(input in_beat_t beat);
    int edges_to_accept;
    if (apb_queue.size() > 1) begin
      fail($sformatf(
           "line %0d: more than one register access between X and the next beat", line_number));
    end
    in_valid_o <= 1'b1;
    in_beat_o  <= beat;
    fork
      begin
        if (apb_queue.size() > 0) run_apb(apb_queue.pop_front(), ResetWaits);
      end
      begin
        edges_to_accept = 0;
        do begin
          @(posedge clk_i);
          edges_to_accept++;
        end while (in_ready_i !== 1'b1);
        in_valid_o <= 1'b0;
      end
    join
    accepted_o++;
    if (edges_to_accept != ResetSyncEdges + 1) begin
      fail($sformatf(
           "line %0d: first beat after reset accepted %0d cycles after the release, expected %0d",
           line_number,
           edges_to_accept - 1,
           ResetSyncEdges
           ));
    end
  endtask

  task automatic play_reset(input int unsigned cycles);
    int unsigned taken;
    if (after_reset) repeat (ResetSyncEdges + 1) @(posedge clk_i);
    run_apb_queue(taken);
    rst_no <= 1'b0;
    in_valid_o <= 1'b0;
    in_beat_o <= random_beat();
    repeat (cycles) @(posedge clk_i);
    rst_no <= 1'b1;
    after_reset = 1'b1;
  endtask

  // Reset that falls at the edge that accepted the previous beat, while the next beat stays offered for
  // hold edges of the reset. The beat is offered again from the release on, like any first beat after a
  // reset, and an access started with the previous beat is held by PREADY until then.
  task automatic play_held_reset(input int unsigned cycles, input int unsigned hold,
                                 input in_beat_t beat);
    rst_no <= 1'b0;
    in_valid_o <= 1'b1;
    in_beat_o <= beat;
    repeat (hold) @(posedge clk_i);
    if (hold < cycles) begin
      in_valid_o <= 1'b0;
      in_beat_o  <= random_beat();
      repeat (cycles - hold) @(posedge clk_i);
    end
    rst_no <= 1'b1;
    after_reset = 1'b1;
  endtask

  task automatic play_end(input int unsigned idle);
    int unsigned taken;
    in_valid_o <= 1'b0;
    in_beat_o  <= random_beat();
    if (after_reset && apb_queue.size() > 0) run_apb(apb_queue.pop_front(), ResetWaits);
    run_apb_queue(taken);
    if (taken < idle) repeat (idle - taken) @(posedge clk_i);
  endtask

  // Stimulus
  initial begin
    string line;
    string next;
    int    fields;
    int    number;
    int    cycles;
    int    hold;
    int    span_waits;
    bit    span;
    apb_op_t op;
    in_beat_t beat;
    bit    ended;

    // Reset falls after time 0, so the asynchronous reset also acts in a two-state simulator
    rst_no = 1'b1;
    in_valid_o = 1'b0;
    in_beat_o = '0;
    done_o = 1'b0;
    accepted_o = 0;
    failed_o = 1'b0;
    reason_o = '0;
    after_reset = 1'b0;
    beat_after_reset = 1'b0;
    span_started = 1'b0;
    span_running = 1'b0;
    lines_read = 0;
    line_number = 0;
    ended = 1'b0;
    #1 rst_no = 1'b0;
    wait (start_i);
    random_state = seed_state(seed_i, 1);

    if (!$value$plusargs("case_dir=%s", stim_path)) fail("no +case_dir");
    stim_path = {stim_path, "/stim.txt"};
    stim_file = $fopen(stim_path, "r");
    if (stim_file == 0) fail({"cannot open ", stim_path});

    // Power-on reset; the stimulus starts once the engine is out of reset
    in_beat_o = random_beat();
    repeat (PowerOnResetCycles) @(posedge clk_i);
    rst_no <= 1'b1;
    repeat (ResetSyncEdges) @(posedge clk_i);

    while (!ended) begin
      if (!peek_line(0, line)) fail("stim.txt ends without an E line");
      line_number = ahead[0].number;
      void'(ahead.pop_front());
      case (line[0])
        "B": begin
          if (!parse_beat(line, beat))
            fail($sformatf("stim.txt line %0d: bad B line", line_number));
          void'($sscanf(line, "B %d", number));
          if (after_reset) begin
            play_beat_after_reset(beat);
            wait (!span_running);
          end else begin
            // A held reset next with an access of its own starts that access with this beat
            span = 1'b0;
            span_waits = 0;
            if (peek_line(
                    0, next
                ) && next[0] == "X" && parse_reset(
                    next, cycles, hold
                ) && hold > 0 && peek_line(
                    1, next
                ) && is_apb_line(
                    next
                )) begin
              if (!parse_apb(next, ahead[1].number, span_op)) begin
                fail($sformatf("stim.txt line %0d: bad %s line", ahead[1].number, next.substr(0, 0)
                     ));
              end
              span = 1'b1;
              span_waits = cycles + ResetSyncEdges;
            end
            play_beat(number, beat, span, span_waits);
          end
          beat_after_reset = after_reset;
          after_reset = 1'b0;
        end
        "W", "R": begin
          if (!parse_apb(line, line_number, op)) begin
            fail($sformatf("stim.txt line %0d: bad %s line", line_number, line.substr(0, 0)));
          end
          apb_queue.push_back(op);
        end
        "X": begin
          if (!parse_reset(line, cycles, hold))
            fail($sformatf("stim.txt line %0d: bad X line", line_number));
          if (hold == 0) play_reset(cycles);
          else begin
            if (after_reset || beat_after_reset || accepted_o == 0 || apb_queue.size() > 0) begin
              fail($sformatf(
                   "stim.txt line %0d: a held reset must follow a beat in traffic directly",
                   line_number
                   ));
            end

            // The access, if any, is already running, and the beat is offered from the fall on
            if (span_started) void'(ahead.pop_front());
            span_started = 1'b0;
            if (!peek_line(0, next) || !parse_beat(next, beat)) begin
              fail($sformatf(
                   "stim.txt line %0d: a held reset needs its access and then a beat", line_number
                   ));
            end
            play_held_reset(cycles, hold, beat);
          end
        end
        "E": begin
          fields = $sscanf(line, "E %d", number);
          if (fields != 1 || count_words(line) != 2 || number < 0)
            fail($sformatf("stim.txt line %0d: bad E line", line_number));
          play_end(number);
          ended = 1'b1;
        end
        default: fail($sformatf("stim.txt line %0d: unknown event", line_number));
      endcase
    end

    // Nothing but comments may follow E
    if (peek_line(0, line)) fail($sformatf("stim.txt line %0d: event after E", ahead[0].number));
    $fclose(stim_file);
    done_o = 1'b1;
  end

endmodule
