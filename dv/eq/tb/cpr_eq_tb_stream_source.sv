// Sample stream, resets and register accesses of the equalizer, played from stim.txt
module cpr_eq_tb_stream_source #(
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
    input  logic                out_valid_i,
    input  logic                out_ready_i,
    output apb_req_t            apb_req_o,
    input  apb_resp_t           apb_resp_i,
    output logic                done_o,
    output int unsigned         accepted_o,
    output logic                failed_o,
    output cpr_tb_pkg::reason_t reason_o
);

  import cpr_tb_pkg::*;
  import cpr_eq_tb_pkg::*;

  localparam int unsigned BeatBits = $bits(in_beat_t);
  localparam int unsigned BeatDigits = (BeatBits + 3) / 4;
  localparam int unsigned FillBits = (BeatBits + 31) / 32 * 32;
  localparam int unsigned PowerOnResetCycles = 4;
  localparam int unsigned ResetSyncEdges = 3;
  localparam int unsigned ResetWaits = ResetSyncEdges - 1;

  typedef struct {
    int unsigned idle;
    in_beat_t    beat;
    int          line;
  } beat_item_t;

  // What ends a reset segment
  typedef enum int unsigned {
    EndNone,
    EndReset,
    EndStop
  } segment_end_e;

  // Beats of the segment not yet accepted, from the current beat on, and accesses not yet started, parsed
  // ahead of the cycle being played
  beat_item_t   beats        [         $];
  apb_op_t      ops          [         $];
  segment_end_e segment_end;
  int unsigned  end_number;
  int unsigned  end_offer;
  bit           end_span;
  int unsigned  parsed;
  int unsigned  current;
  longint       since_accept;

  int unsigned  between_kinds[CycleKinds];
  int unsigned  aimed_kinds  [CycleKinds] [CycleKinds];

  int unsigned  random_state;
  int           file;
  string        stim_path;
  int           line_number;
  bit           after_reset;

  // Access of the last X line read whose access phase spans the fall, and the one that the reset just
  // played holds until the first cycle after the release
  apb_op_t      span_op;
  bit           span_setup;
  apb_op_t      held_op;
  bit           span_held;

  cpr_eq_tb_apb_master #(
      .apb_req_t (apb_req_t),
      .apb_resp_t(apb_resp_t)
  ) u_apb (
      .clk_i     (clk_i),
      .apb_req_o (apb_req_o),
      .apb_resp_i(apb_resp_i)
  );

  // Report once, then park this thread
  task automatic fail(input string text);
    if (!failed_o) begin
      $display("source: %s", text);
      reason_o = to_reason(text);
      failed_o = 1'b1;
    end
    forever @(posedge clk_i);
  endtask

  // Idle cycles carry random data, so a beat taken without in_valid shows up as a mismatch
  function automatic in_beat_t random_beat();
    logic [FillBits-1:0] fill;
    for (int i = 0; i < FillBits / 32; i++) fill[32*i+:32] = next_random(random_state);
    return in_beat_t'(fill[BeatBits-1:0]);
  endfunction

  function automatic void count(input apb_op_t op, input cycle_kind_e kind);
    if (op.between) between_kinds[kind]++;
    else aimed_kinds[op.aim][kind]++;
  endfunction

  // Where the accesses completed, printed by the top with its verdict
  function automatic void print_accesses();
    int unsigned total;
    total = between_kinds[CycleAccept] + between_kinds[CycleStall] + between_kinds[CycleGap];
    $display("tb: %0d accesses between beats (%0d accept, %0d stall, %0d gap cycles)", total,
             between_kinds[CycleAccept], between_kinds[CycleStall], between_kinds[CycleGap]);
    for (int aim = 0; aim < CycleKinds; aim++) begin
      total = aimed_kinds[aim][CycleAccept] + aimed_kinds[aim][CycleStall] +
          aimed_kinds[aim][CycleGap];
      $display("tb: %0d accesses aimed at %s cycles (%0d accept, %0d stall, %0d gap cycles)",
               total, kind_name(cycle_kind_e'(aim)), aimed_kinds[aim][CycleAccept],
               aimed_kinds[aim][CycleStall], aimed_kinds[aim][CycleGap]);
    end
  endfunction

  // Stimulus lines

  task automatic parse_access(input string line);
    apb_op_t op;
    int fields;
    int error;
    int placed;
    int words;
    string aim;

    words = count_words(line);
    op.write = line[0] == "W";
    op.line = line_number;
    op.strb = '0;
    op.mask = '0;
    op.placed = parsed;
    op.between = words == 5;
    op.aim = CycleGap;
    placed = -1;
    aim = "";
    // One format for each form, because a simulator may count a short line as an error
    if (op.between && op.write) begin
      fields = $sscanf(line, "W %h %h %h %d", op.addr, op.data, op.strb, error);
    end else if (op.between) begin
      fields = $sscanf(line, "R %h %h %h %d", op.addr, op.data, op.mask, error);
    end else if (op.write) begin
      fields = $sscanf(line, "W %h %h %h %d %d %s", op.addr, op.data, op.strb, error, placed, aim);
    end else begin
      fields = $sscanf(line, "R %h %h %h %d %d %s", op.addr, op.data, op.mask, error, placed, aim);
    end
    if (fields != (op.between ? 4 : 6) || !(words inside {5, 7}) || !(error inside {0, 1})) begin
      fail($sformatf("stim.txt line %0d: bad %s line", line_number, line.substr(0, 0)));
    end
    if (!op.between) begin
      if (placed != int'(parsed)) begin
        fail($sformatf(
             "stim.txt line %0d: placed before beat %0d, but beat %0d of the segment follows",
             line_number,
             placed,
             parsed
             ));
      end
      case (aim)
        "accept": op.aim = CycleAccept;
        "stall": op.aim = CycleStall;
        "gap": op.aim = CycleGap;
        default: fail($sformatf("stim.txt line %0d: unknown aim %s", line_number, aim));
      endcase
    end
    if (!u_apb.fits(op.addr)) begin
      fail($sformatf("stim.txt line %0d: APB address %h is wider than PADDR", line_number, op.addr
           ));
    end
    op.error = error[0];
    ops.push_back(op);
  endtask

  // The access line after an X line whose access spans the fall. It is placed before the first beat
  // of the next segment and read here, because its setup phase comes before the reset.
  task automatic parse_span_access();
    string line;
    int unsigned beats_parsed;

    forever begin
      if ($fgets(line, file) == 0)
        fail("stim.txt ends after an X line with an access across the fall");
      line_number++;
      line = strip(line);
      if (line.len() != 0 && line[0] != "#") break;
    end
    if (line[0] != "W" && line[0] != "R") begin
      fail(
          $sformatf(
          "stim.txt line %0d: no access after an X line with an access across the fall", line_number
          ));
    end
    beats_parsed = parsed;
    parsed = 0;
    parse_access(line);
    parsed  = beats_parsed;
    span_op = ops.pop_back();
  endtask

  // One line that is not a comment. B, W and R lines join the segment, X and E end it.
  task automatic parse_line();
    string line;
    string hex;
    int fields;
    int number;
    int offer;
    int span;
    int words;
    beat_item_t item;

    offer = 0;
    span  = 0;
    forever begin
      if ($fgets(line, file) == 0) fail("stim.txt ends without an E line");
      line_number++;
      line = strip(line);
      if (line.len() != 0 && line[0] != "#") break;
    end
    case (line[0])
      "B": begin
        fields = $sscanf(line, "B %d %s", number, hex);
        if (fields != 2 || count_words(
                line
            ) != 3 || number < 0 || hex.len() != BeatDigits || !is_lower_hex(
                hex
            )) begin
          fail($sformatf("stim.txt line %0d: bad B line", line_number));
        end
        void'($sscanf(hex, "%h", item.beat));
        item.idle = number;
        item.line = line_number;
        beats.push_back(item);
        parsed++;
      end

      "W", "R": parse_access(line);

      "X": begin
        words = count_words(line);
        if (words == 2) fields = $sscanf(line, "X %d", number) + 2;
        else fields = $sscanf(line, "X %d %d %d", number, offer, span);
        if (fields != 3 || !(words inside {2, 4}) || number < 2 || offer < 0 || offer > number ||
            !(span inside {0, 1})) begin
          fail($sformatf("stim.txt line %0d: bad X line", line_number));
        end
        segment_end = EndReset;
        end_number  = number;
        end_offer   = offer;
        end_span    = span[0];
        if (end_span) parse_span_access();
      end

      "E": begin
        fields = $sscanf(line, "E %d", number);
        if (fields != 1 || count_words(line) != 2 || number < 0)
          fail($sformatf("stim.txt line %0d: bad E line", line_number));
        segment_end = EndStop;
        end_number  = number;
      end

      default: fail($sformatf("stim.txt line %0d: unknown event", line_number));
    endcase
  endtask

  // Parsed up to the beat after the current one, so that the accesses placed before it are known
  task automatic fill();
    while (beats.size() < 2 && segment_end == EndNone) parse_line();
  endtask

  // Stream and register port, one cycle at a time. Each cycle is decided at the falling edge, when
  // in_ready_o and the sink's out_ready_i of the cycle have settled, and driven until the next one.
  // The current beat is held back only while an access placed before it is outstanding. An access then
  // completes after the acceptance of the previous beat and no later than that of the beat it is placed
  // before.
  task automatic play_segment();
    longint      now;
    longint      due;
    longint      due_ahead;
    longint      last_accept;
    bit          ready;
    bit          completing;
    bit          setup;
    bit          present;
    bit          accept_now;
    bit          blocked;
    bit          blocked_between;
    bit          has_beat;
    bit          in_gap;
    bit          stall_ahead;
    bit          start;
    int unsigned ahead;
    int unsigned later;
    apb_op_t     flight;
    apb_op_t     head;
    string       message;

    now = 0;
    last_accept = -1;
    setup = 1'b0;
    due = beats.size() > 0 ? longint'(beats[0].idle) : 0;
    while (beats.size() > 0 || ops.size() > 0 || setup) begin
      @(negedge clk_i);
      ready = in_ready_i === 1'b1;
      completing = setup;
      setup = 1'b0;
      if (completing) u_apb.drive_access();

      // Current beat
      present = 1'b0;
      if (beats.size() > 0 && now >= due) begin
        blocked = ops.size() > 0 && ops[0].placed <= current;
        blocked_between = blocked && ops[0].between;
        if (completing && flight.placed <= current && (flight.between || flight.aim == CycleGap)) begin
          blocked = 1'b1;
          blocked_between |= flight.between;
        end
        if (blocked_between) begin
          fail(
              $sformatf(
              "stim.txt line %0d: idle too short for the register accesses before it", beats[0].line
              ));
        end
        present = !blocked || !ready;
      end
      if (present) begin
        in_valid_o = 1'b1;
        in_beat_o  = beats[0].beat;
      end else if (in_valid_o !== 1'b0) begin
        in_valid_o = 1'b0;
        in_beat_o  = random_beat();
      end
      accept_now = present && ready;

      // Setup of the next access, which completes in the next cycle. An access between beats
      // starts in the cycle after the acceptance of the beat before it, as soon as it can.
      if (!completing && ops.size() > 0) begin
        head = ops[0];
        if (head.placed <= current || (head.placed == current + 1 && accept_now && !head.between)) begin
          ahead = head.placed - current;
          has_beat = beats.size() > ahead;
          due_ahead = ahead == 0 ? due : now + 1 + longint'(has_beat ? beats[ahead].idle : 0);
          later = 0;
          for (int i = 1; i < ops.size() && ops[i].placed == head.placed; i++) later++;

          // A stopped pipeline whose output is not taken stays stopped in the next cycle
          stall_ahead = !ready && out_valid_i === 1'b1 && out_ready_i !== 1'b1;
          in_gap = now + 1 < due_ahead;
          if (head.between || !has_beat) start = 1'b1;
          else begin
            case (head.aim)
              CycleAccept: start = later > 0 ? !(stall_ahead && in_gap) : !in_gap && !stall_ahead;
              CycleStall: start = stall_ahead || !in_gap;
              default: start = !(stall_ahead && in_gap);
            endcase
          end
          if (start) begin
            u_apb.drive_setup(head);
            flight = ops.pop_front();
            setup  = 1'b1;
          end
        end
      end
      // The access across the fall takes its setup phase in the cycle that accepts the last beat, when
      // the port is free in it
      if (!completing && !setup) begin
        if (segment_end == EndReset && end_span && accept_now && beats.size() == 1 && ops.size() == 0)
        begin
          u_apb.drive_setup(span_op);
          span_setup = 1'b1;
        end else begin
          u_apb.drive_idle();
        end
      end

      @(posedge clk_i);
      now++;
      if ((in_ready_i === 1'b1) != ready) begin
        fail("in_ready_o changed between the falling and the rising edge");
      end
      if (completing) begin
        if (apb_resp_i.pready !== 1'b1) begin
          fail($sformatf(
               "stim.txt line %0d: PREADY low in an access phase outside reset", flight.line));
        end
        message = u_apb.check_response(flight);
        if (message != "") fail($sformatf("stim.txt line %0d: %s", flight.line, message));
        if (flight.placed != current) begin
          fail($sformatf(
               "stim.txt line %0d: completed after %0d beats of the segment, placed before beat %0d",
               flight.line,
               current,
               flight.placed
               ));
        end
        count(flight, present && ready ? CycleAccept : !ready ? CycleStall : CycleGap);
      end
      if (accept_now) begin
        accepted_o++;
        current++;
        void'(beats.pop_front());
        fill();
        last_accept = now - 1;
        if (beats.size() > 0) due = now + longint'(beats[0].idle);
      end
    end
    if (!span_setup) u_apb.idle_after_edge();
    since_accept = now - last_accept - 1;
  endtask

  // The first beat after a release is presented from the release on, beside at most one access.
  // Both must complete at the edge after the synchronizer's three edges. An access held across the
  // reset is already in its access phase.
  task automatic play_beat_after_reset();
    int edges_to_accept;
    bit with_access;
    apb_op_t op;
    string message;

    with_access = ops.size() > 0 && ops[0].placed == 0;
    if ((ops.size() > 1 && ops[1].placed == 0) || (with_access && span_held)) begin
      fail($sformatf(
           "stim.txt line %0d: more than one register line between X and the next beat",
           beats[0].line
           ));
    end
    if (with_access) op = ops.pop_front();
    if (span_held) op = held_op;
    in_valid_o <= 1'b1;
    in_beat_o  <= beats[0].beat;
    fork
      begin
        if (span_held) begin
          u_apb.complete(op, ResetSyncEdges, message);
          if (message != "")
            fail($sformatf("stim.txt line %0d: after the release, %s", op.line, message));
        end else if (with_access) begin
          u_apb.access(op, ResetWaits, message);
          if (message != "") fail($sformatf("stim.txt line %0d: %s", op.line, message));
        end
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
           "stim.txt line %0d: first beat after reset accepted %0d cycles after release, not %0d",
           beats[0].line,
           edges_to_accept - 1,
           ResetSyncEdges
           ));
    end
    if (with_access || span_held) count(op, CycleAccept);
    span_held = 1'b0;
    void'(beats.pop_front());
    current = 1;
    fill();
  endtask

  // Reset or end with no beat since the last reset. The access before E is held through the
  // synchronizer, and those before X wait until it has passed.
  task automatic play_without_beat_after_reset();
    bit first;
    apb_op_t op;
    string message;

    if (span_held)
      fail($sformatf("stim.txt line %0d: no beat after an access across the fall", held_op.line));
    if (segment_end == EndReset) repeat (ResetSyncEdges + 1) @(posedge clk_i);
    first = segment_end == EndStop;
    while (ops.size() > 0) begin
      op = ops.pop_front();
      u_apb.access(op, first ? ResetWaits : 0, message);
      if (message != "") fail($sformatf("stim.txt line %0d: %s", op.line, message));
      count(op, CycleGap);
      first = 1'b0;
    end
  endtask

  // The reset falls with the clock. The first beat of the next segment can be offered from the fall
  // on, at the first `offer` edges of the reset, and an access can be in its access phase across the
  // fall, held by the low PREADY until the first cycle after the release.
  task automatic play_reset(input int unsigned cycles, input int unsigned offer, input bit span,
                            input apb_op_t op);
    if (offer > 0 && beats.size() == 0) fail("stim.txt: no beat after a reset that offers one");

    // Setup phase in a cycle of its own when the port was busy in the last cycle of the segment
    if (span && !span_setup) begin
      in_valid_o <= 1'b0;
      in_beat_o  <= random_beat();
      @(negedge clk_i);
      u_apb.drive_setup(op);
      @(posedge clk_i);
    end
    if (span) u_apb.enter_access(op);
    if (offer > 0) begin
      in_valid_o <= 1'b1;
      in_beat_o  <= beats[0].beat;
    end else begin
      in_valid_o <= 1'b0;
      in_beat_o  <= random_beat();
    end
    rst_no <= 1'b0;
    for (int unsigned edges = 1; edges <= cycles; edges++) begin
      @(posedge clk_i);
      if (edges == offer && offer < cycles) begin
        in_valid_o <= 1'b0;
        in_beat_o  <= random_beat();
      end
    end
    rst_no <= 1'b1;
    after_reset = 1'b1;
    held_op = op;
    span_held = span;
    span_setup = 1'b0;
  endtask

  task automatic play_end(input int unsigned idle);
    in_valid_o <= 1'b0;
    in_beat_o  <= random_beat();
    if (idle > since_accept) repeat (idle - since_accept) @(posedge clk_i);
  endtask

  // Stimulus
  initial begin
    string line;

    // Reset falls after time 0, so that the asynchronous reset also acts in a two-state simulator
    rst_no = 1'b1;
    in_valid_o = 1'b0;
    in_beat_o = '0;
    done_o = 1'b0;
    accepted_o = 0;
    failed_o = 1'b0;
    reason_o = '0;
    after_reset = 1'b0;
    span_setup = 1'b0;
    span_held = 1'b0;
    end_offer = 0;
    end_span = 1'b0;
    line_number = 0;
    since_accept = 0;
    foreach (between_kinds[kind]) between_kinds[kind] = 0;
    foreach (aimed_kinds[aim, kind]) aimed_kinds[aim][kind] = 0;
    #1 rst_no = 1'b0;
    wait (start_i);
    random_state = seed_state(seed_i, 1);

    if (!$value$plusargs("case_dir=%s", stim_path)) fail("no +case_dir");
    stim_path = {stim_path, "/stim.txt"};
    file = $fopen(stim_path, "r");
    if (file == 0) fail({"cannot open ", stim_path});

    // Power-on reset, then the stimulus from the first cycle after the synchronizer
    in_beat_o = random_beat();
    repeat (PowerOnResetCycles) @(posedge clk_i);
    rst_no <= 1'b1;
    repeat (ResetSyncEdges) @(posedge clk_i);

    segment_end = EndNone;
    parsed = 0;
    current = 0;
    fill();
    forever begin
      int unsigned cycles;
      int unsigned offer;
      bit span;
      apb_op_t op;

      if (after_reset) begin
        if (beats.size() > 0) play_beat_after_reset();
        else play_without_beat_after_reset();
      end
      after_reset = 1'b0;
      play_segment();
      if (segment_end == EndStop) break;

      // The next segment is read before the reset, whose fall may already carry its first beat
      cycles = end_number;
      offer = end_offer;
      span = end_span;
      op = span_op;
      segment_end = EndNone;
      parsed = 0;
      current = 0;
      fill();
      play_reset(cycles, offer, span, op);
    end
    play_end(end_number);

    // Nothing but comments after E
    while ($fgets(
        line, file
    ) != 0) begin
      line_number++;
      line = strip(line);
      if (line.len() != 0 && line[0] != "#")
        fail($sformatf("stim.txt line %0d: event after E", line_number));
    end
    $fclose(file);
    done_o = 1'b1;
  end

endmodule
