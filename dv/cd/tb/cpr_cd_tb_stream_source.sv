// Sample stream, resets and register accesses of the compensator, played from stim.txt
module cpr_cd_tb_stream_source #(
    parameter type beat_t     = logic,
    parameter type apb_req_t  = logic,
    parameter type apb_resp_t = logic
) (
    input  logic                clk_i,
    input  logic                start_i,
    input  int unsigned         seed_i,
    output logic                rst_no,
    output logic                in_valid_o,
    input  logic                in_ready_i,
    output beat_t               in_beat_o,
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
  import cpr_cd_tb_pkg::*;

  localparam int unsigned BeatBits = $bits(beat_t);
  localparam int unsigned BeatDigits = (BeatBits + 3) / 4;
  localparam int unsigned FillBits = (BeatBits + 31) / 32 * 32;
  localparam int unsigned PowerOnResetCycles = 4;
  localparam int unsigned ResetSyncEdges = 3;
  localparam int unsigned WordDigits = 8;

  // One line of a segment. A beat's count is its idle cycles, a C line's its length.
  typedef struct {
    line_kind_e  kind;
    int unsigned count;
    beat_t       beat;
    apb_op_t     op;
    int          line;
  } line_t;

  typedef struct {
    int unsigned idle;
    beat_t       beat;
    int          line;
  } beat_item_t;

  // What ends a reset segment
  typedef enum int unsigned {
    EndNone,
    EndReset,
    EndStop
  } segment_end_e;

  // The segment being read, one ahead of the one being played, because a reset can carry its first beat
  // and its first access over the fall
  line_t        read_lines         [         $];
  segment_end_e segment_end;
  int unsigned  end_number;
  int unsigned  end_hold;
  bit           end_span;
  int           end_line;
  int unsigned  parsed;
  bit           traffic;
  bit           scripted;
  int           first_traffic_line;
  int           first_script_line;

  // The segment being played, and the reset that ends it
  line_t        lines              [         $];
  beat_item_t   beats              [         $];
  apb_op_t      ops                [         $];
  bit           playing_traffic;
  segment_end_e playing_end;
  int unsigned  reset_cycles;
  int unsigned  reset_hold;
  bit           reset_span;
  int           reset_line;
  int unsigned  current;

  // Access set up in the segment's last cycle and held in its access phase through the reset
  bit           span_setup;
  bit           carried;

  int unsigned  between_kinds      [CycleKinds];
  int unsigned  aimed_kinds        [CycleKinds] [CycleKinds];

  int unsigned  random_state;
  int           file;
  string        stim_path;
  int           line_number;

  cpr_cd_tb_apb_master #(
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
  function automatic beat_t random_beat();
    logic [FillBits-1:0] fill;
    for (int i = 0; i < FillBits / 32; i++) fill[32*i+:32] = next_random(random_state);
    return beat_t'(fill[BeatBits-1:0]);
  endfunction

  function automatic void drive_stream(input bit present, input beat_t beat);
    if (present) begin
      in_valid_o = 1'b1;
      in_beat_o  = beat;
    end else if (in_valid_o !== 1'b0) begin
      in_valid_o = 1'b0;
      in_beat_o  = random_beat();
    end
  endfunction

  function automatic void count(input apb_op_t op, input cycle_kind_e kind);
    if (op.between) between_kinds[kind]++;
    else aimed_kinds[op.aim][kind]++;
  endfunction

  // Where the accesses completed, printed by the top with its verdict
  function automatic void print_accesses();
    int unsigned total;
    total = between_kinds[CycleAccept] + between_kinds[CycleStall] + between_kinds[CycleGap];
    $display("tb: %0d accesses between beats (%0d stall, %0d gap cycles)", total,
             between_kinds[CycleStall], between_kinds[CycleGap]);
    for (int aim = 0; aim < CycleKinds; aim++) begin
      total = aimed_kinds[aim][CycleAccept] + aimed_kinds[aim][CycleStall] +
          aimed_kinds[aim][CycleGap];
      $display("tb: %0d accesses aimed at %s cycles (%0d accept, %0d stall, %0d gap cycles)",
               total, kind_name(cycle_kind_e'(aim)), aimed_kinds[aim][CycleAccept],
               aimed_kinds[aim][CycleStall], aimed_kinds[aim][CycleGap]);
    end
  endfunction

  // Stimulus lines

  function automatic bit is_field(input string text);
    return is_hex(text) && text.len() <= WordDigits;
  endfunction

  task automatic parse_access(input string line);
    apb_op_t op;
    line_t item;
    int words;
    int placed;
    string aim;

    words = count_words(line);
    op.write = line[0] == "W";
    op.line = line_number;
    op.strb = '0;
    op.mask = '0;
    op.between = words == 5;
    op.aim = CycleGap;
    op.placed = parsed;
    if (!(words inside {5, 7}) || word(
            line, 0
        ).len() != 1 || !is_field(
            word(line, 1)
        ) || !is_field(
            word(line, 2)
        ) || !is_field(
            word(line, 3)
        ) || !(word(
            line, 4
        ) inside {"0", "1"})) begin
      fail($sformatf("stim.txt line %0d: bad %s line", line_number, line.substr(0, 0)));
    end
    void'($sscanf(word(line, 1), "%h", op.addr));
    void'($sscanf(word(line, 2), "%h", op.data));
    if (op.write) void'($sscanf(word(line, 3), "%h", op.strb));
    else void'($sscanf(word(line, 3), "%h", op.mask));
    if (op.write && word(line, 3).len() > 1) begin
      fail($sformatf("stim.txt line %0d: strobe wider than 4 bits", line_number));
    end
    op.error = word(line, 4) == "1";
    if (!u_apb.fits(op.addr)) begin
      fail($sformatf("stim.txt line %0d: APB address %h is wider than PADDR", line_number, op.addr
           ));
    end

    if (op.between) begin
      scripted = 1'b1;
      if (first_script_line < 0) first_script_line = line_number;
    end else begin
      traffic = 1'b1;
      if (first_traffic_line < 0) first_traffic_line = line_number;
      if (!is_decimal(word(line, 5))) begin
        fail($sformatf("stim.txt line %0d: bad beat number", line_number));
      end
      void'($sscanf(word(line, 5), "%d", placed));
      if (placed != int'(parsed)) begin
        fail($sformatf(
             "stim.txt line %0d: placed before beat %0d, but beat %0d of the segment follows",
             line_number,
             placed,
             parsed
             ));
      end
      aim = word(line, 6);
      case (aim)
        "accept": op.aim = CycleAccept;
        "stall": op.aim = CycleStall;
        "gap": op.aim = CycleGap;
        default: fail($sformatf("stim.txt line %0d: unknown aim %s", line_number, aim));
      endcase
    end
    item.kind = LineAccess;
    item.count = 0;
    item.beat = '0;
    item.op = op;
    item.line = line_number;
    read_lines.push_back(item);
  endtask

  // Count of a line of two words, such as "C 12"
  task automatic parse_count(input string line, output int unsigned number);
    if (count_words(line) != 2 || word(line, 0).len() != 1 || !is_decimal(word(line, 1))) begin
      fail($sformatf("stim.txt line %0d: bad %s line", line_number, line.substr(0, 0)));
    end
    void'($sscanf(word(line, 1), "%d", number));
  endtask

  // "X CYCLES", or "X CYCLES HOLD SPAN" for a reset across whose fall the next beat stays offered for HOLD
  // cycles and, with SPAN 1, the next segment's first line, an access, is in its access phase
  task automatic parse_reset(input string line, output int unsigned number);
    int words;
    words = count_words(line);
    end_hold = 0;
    end_span = 1'b0;
    if (words == 2) begin
      parse_count(line, number);
      return;
    end
    if (words != 4 || word(
            line, 0
        ).len() != 1 || !is_decimal(
            word(line, 1)
        ) || !is_decimal(
            word(line, 2)
        ) || !(word(
            line, 3
        ) inside {"0", "1"})) begin
      fail($sformatf("stim.txt line %0d: bad X line", line_number));
    end
    void'($sscanf(word(line, 1), "%d", number));
    void'($sscanf(word(line, 2), "%d", end_hold));
    end_span = word(line, 3) == "1";
    if (end_hold > number) begin
      fail($sformatf("stim.txt line %0d: beat held longer than the reset", line_number));
    end
  endtask

  // One line that is not a comment. B, W, R and C lines join the segment, X and E end it.
  task automatic parse_line();
    string line;
    string hex;
    int unsigned number;
    line_t item;

    forever begin
      if ($fgets(line, file) == 0) fail("stim.txt ends without an E line");
      line_number++;
      line = strip(line);
      if (line.len() != 0 && line[0] != "#") break;
    end
    item.count = 0;
    item.beat  = '0;
    item.line  = line_number;
    case (line[0])
      "B": begin
        hex = word(line, 2);
        if (count_words(
                line
            ) != 3 || word(
                line, 0
            ).len() != 1 || !is_decimal(
                word(line, 1)
            ) || hex.len() != BeatDigits || !is_hex(
                hex
            )) begin
          fail($sformatf("stim.txt line %0d: bad B line", line_number));
        end
        void'($sscanf(word(line, 1), "%d", number));
        void'($sscanf(hex, "%h", item.beat));
        item.kind  = LineBeat;
        item.count = number;
        read_lines.push_back(item);
        parsed++;
      end

      "W", "R": parse_access(line);

      "C": begin
        parse_count(line, number);
        scripted = 1'b1;
        if (first_script_line < 0) first_script_line = line_number;
        item.kind  = LineIdle;
        item.count = number;
        read_lines.push_back(item);
      end

      "X": begin
        parse_reset(line, number);
        if (number == 0) fail($sformatf("stim.txt line %0d: reset of no cycles", line_number));
        segment_end = EndReset;
        end_number  = number;
        end_line    = line_number;
      end

      "E": begin
        parse_count(line, number);
        segment_end = EndStop;
        end_number  = number;
      end

      default: fail($sformatf("stim.txt line %0d: unknown event", line_number));
    endcase
  endtask

  task automatic read_segment();
    read_lines.delete();
    segment_end = EndNone;
    end_hold = 0;
    end_span = 1'b0;
    parsed = 0;
    traffic = 1'b0;
    scripted = 1'b0;
    first_traffic_line = -1;
    first_script_line = -1;
    while (segment_end == EndNone) parse_line();
    if (traffic && scripted) begin
      fail($sformatf(
           "stim.txt lines %0d and %0d: accesses during traffic and between beats in one segment",
           first_script_line,
           first_traffic_line
           ));
    end
  endtask

  // The segment just read becomes the one to play. The segment after a reset is read at once, because the
  // reset may carry its first beat and access over the fall.
  task automatic take_segment();
    lines = read_lines;
    playing_traffic = traffic;
    playing_end = segment_end;
    reset_cycles = end_number;
    reset_hold = end_hold;
    reset_span = end_span;
    reset_line = end_line;
    current = 0;
    span_setup = 1'b0;
    if (playing_end != EndReset) return;
    read_segment();
    if (reset_span && (read_lines.size() == 0 || read_lines[0].kind != LineAccess)) begin
      fail($sformatf(
           "stim.txt line %0d: an access spans the reset, but no access follows it", reset_line));
    end
    if (reset_hold > 0 && first_beat() < 0) begin
      fail($sformatf(
           "stim.txt line %0d: a beat is held across the reset, but none follows it", reset_line));
    end
  endtask

  function automatic int first_beat();
    foreach (read_lines[i]) if (read_lines[i].kind == LineBeat) return i;
    return -1;
  endfunction

  // Nothing but empty C lines left
  function automatic bit lines_done();
    foreach (lines[i]) if (lines[i].kind != LineIdle || lines[i].count != 0) return 1'b0;
    return 1'b1;
  endfunction

  // The setup phase of an access that spans the coming reset, in the segment's last cycle
  function automatic void drive_span_setup();
    u_apb.drive_setup(read_lines[0].op);
    span_setup = 1'b1;
  endfunction

  task automatic check_span_setup();
    if (reset_span && !span_setup) begin
      fail($sformatf(
           "stim.txt line %0d: no free cycle before the reset for the setup phase", reset_line));
    end
  endtask

  // Response of an access at the edge that ends its access phase
  task automatic check_access(input apb_op_t op);
    string message;
    if (apb_resp_i.pready !== 1'b1) begin
      fail($sformatf("stim.txt line %0d: PREADY low in an access phase outside reset", op.line));
    end
    message = u_apb.check_response(op);
    if (message != "") fail($sformatf("stim.txt line %0d: %s", op.line, message));
  endtask

  // Segment between beats, one line after the other. Each cycle is decided at the falling edge, when
  // in_ready_o has settled, and sampled at the rising edge. The first cycle is the last one of the reset
  // synchronizer, which takes the setup phase of a leading access or the offer of a leading beat without
  // idle cycles, and no other line.
  task automatic play_between();
    line_t       item;
    bit          have;
    bit          prelude;
    bit          ready;
    bit          present;
    int unsigned phase;

    have = 1'b0;
    prelude = 1'b1;
    phase = 0;
    forever begin
      if (!have) begin
        while (lines.size() > 0 && lines[0].kind == LineIdle && lines[0].count == 0) begin
          void'(lines.pop_front());
        end
        if (lines.size() == 0) break;
        if (!prelude || lines[0].kind == LineAccess ||
            (lines[0].kind == LineBeat && lines[0].count == 0)) begin
          item  = lines.pop_front();
          have  = 1'b1;
          phase = 0;
        end
      end

      @(negedge clk_i);
      ready   = in_ready_i === 1'b1;
      present = have && item.kind == LineBeat && phase >= item.count;
      drive_stream(present, item.beat);
      if (have && item.kind == LineAccess) begin
        // An access carried over the reset keeps its access phase through the last synchronizer cycle
        if (phase == 0 && !carried) u_apb.drive_setup(item.op);
        else u_apb.drive_access();
      end else if (reset_span && have && lines_done() && !prelude &&
                   (item.kind == LineBeat ? present && ready : phase + 1 >= item.count)) begin
        drive_span_setup();
      end else begin
        u_apb.drive_idle();
      end

      @(posedge clk_i);
      if ((in_ready_i === 1'b1) != ready) begin
        fail("in_ready_o changed between the falling and the rising edge");
      end
      if (have) begin
        case (item.kind)
          LineBeat: begin
            if (present && ready) begin
              if (prelude) begin
                fail(
                    $sformatf(
                    "stim.txt line %0d: beat accepted before the first cycle after reset", item.line
                    ));
              end
              accepted_o++;
              current++;
              have = 1'b0;
            end else if (!present) begin
              phase++;
            end
          end
          LineAccess: begin
            if (phase == 0) phase = 1;
            else begin
              check_access(item.op);
              count(item.op, ready ? CycleGap : CycleStall);
              have = 1'b0;
              carried = 1'b0;
            end
          end
          default: begin
            phase++;
            if (phase >= item.count) have = 1'b0;
          end
        endcase
      end
      prelude = 1'b0;
    end
    check_span_setup();
  endtask

  // Segment during traffic. The current beat is held back only while an access placed before it is
  // outstanding. An access then completes after the acceptance of the previous beat and no later than that
  // of the beat it is placed before. A leading beat without idle cycles is offered in cycle 0, the last
  // cycle of the reset synchronizer, and a leading access can set up in it.
  task automatic play_traffic();
    longint      now;
    longint      due;
    longint      due_ahead;
    bit          ready;
    bit          completing;
    bit          setup;
    bit          present;
    bit          accept_now;
    bit          blocked;
    bit          has_beat;
    bit          in_gap;
    bit          stall_ahead;
    bit          start;
    bit          last;
    int unsigned ahead;
    int unsigned later;
    apb_op_t     flight;
    apb_op_t     head;
    beat_item_t  beat_item;

    beats.delete();
    ops.delete();
    foreach (lines[i]) begin
      if (lines[i].kind == LineBeat) begin
        beat_item.idle = lines[i].count;
        beat_item.beat = lines[i].beat;
        beat_item.line = lines[i].line;
        beats.push_back(beat_item);
      end else begin
        ops.push_back(lines[i].op);
      end
    end
    lines.delete();

    now   = 0;
    setup = 1'b0;
    due   = beats.size() == 0 || beats[0].idle == 0 ? 0 : 1 + longint'(beats[0].idle);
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
        if (completing && flight.placed <= current && flight.aim == CycleGap) blocked = 1'b1;
        present = !blocked || !ready;
      end
      drive_stream(present, present ? beats[0].beat : '0);
      accept_now = present && ready;

      // Setup of the next access, which completes in the next cycle
      if (!completing && ops.size() > 0) begin
        head = ops[0];
        if (head.placed <= current || (head.placed == current + 1 && accept_now)) begin
          ahead = head.placed - current;
          has_beat = beats.size() > ahead;
          due_ahead = ahead == 0 ? due : now + 1 + longint'(has_beat ? beats[ahead].idle : 0);
          later = 0;
          for (int i = 1; i < ops.size() && ops[i].placed == head.placed; i++) later++;

          // A stopped pipeline whose output is not taken stays stopped in the next cycle
          stall_ahead = !ready && out_valid_i === 1'b1 && out_ready_i !== 1'b1;
          in_gap = now + 1 < due_ahead;
          if (!has_beat || carried) start = 1'b1;
          else begin
            case (head.aim)
              CycleAccept: start = later > 0 ? !(stall_ahead && in_gap) : !in_gap && !stall_ahead;
              CycleStall: start = stall_ahead || !in_gap;
              default: start = !(stall_ahead && in_gap);
            endcase
          end
          if (start) begin
            // An access carried over the reset stays in its access phase and completes in the next cycle
            if (carried) u_apb.drive_access();
            else u_apb.drive_setup(head);
            carried = 1'b0;
            flight  = ops.pop_front();
            setup   = 1'b1;
          end
        end
      end

      // The last beat of a segment before a reset that an access spans
      last = accept_now && beats.size() == 1 && ops.size() == 0 && !setup;
      if (!completing && !setup) begin
        if (reset_span && last) drive_span_setup();
        else u_apb.drive_idle();
      end

      @(posedge clk_i);
      if ((in_ready_i === 1'b1) != ready) begin
        fail("in_ready_o changed between the falling and the rising edge");
      end
      if (completing) begin
        check_access(flight);
        if (flight.placed != current) begin
          fail($sformatf(
               "stim.txt line %0d: completed after %0d beats of the segment, placed before beat %0d",
               flight.line,
               current,
               flight.placed
               ));
        end
        count(flight, accept_now ? CycleAccept : !ready ? CycleStall : CycleGap);
      end
      if (accept_now) begin
        if (now == 0) begin
          fail($sformatf(
               "stim.txt line %0d: beat accepted before the first cycle after reset", beats[0].line
               ));
        end
        accepted_o++;
        current++;
        void'(beats.pop_front());
        if (beats.size() > 0) due = now + 1 + longint'(beats[0].idle);
      end
      now++;
    end
    check_span_setup();
  endtask

  // Called at a rising edge. The first two cycles of the synchronizer offer a leading beat without
  // idle cycles, which must not be taken, and the players start in the third.
  task automatic play_release();
    rst_no <= 1'b1;
    if (lines.size() > 0 && lines[0].kind == LineBeat && lines[0].count == 0) begin
      in_valid_o <= 1'b1;
      in_beat_o  <= lines[0].beat;
    end
    repeat (ResetSyncEdges - 1) @(posedge clk_i);
  endtask

  // Called at the rising edge that ends the segment, so that rst_ni falls with the clock. The next beat may
  // stay offered for some cycles of the reset, and an access set up in the segment's last cycle stays in
  // its access phase until it completes after the release.
  task automatic play_reset();
    if (reset_hold > 0) begin
      in_valid_o <= 1'b1;
      in_beat_o  <= read_lines[first_beat()].beat;
    end else begin
      in_valid_o <= 1'b0;
      in_beat_o  <= random_beat();
    end
    if (reset_span) u_apb.access_after_edge();
    else u_apb.idle_after_edge();
    carried = reset_span;
    rst_no <= 1'b0;
    for (int unsigned edge_count = 1; edge_count <= reset_cycles; edge_count++) begin
      @(posedge clk_i);
      if (edge_count <= reset_hold && in_ready_i !== 1'b0) begin
        fail($sformatf(
             "stim.txt line %0d: in_ready_o not low with a beat offered in reset", reset_line));
      end
      if (reset_span && apb_resp_i.pready !== 1'b0) begin
        fail($sformatf("stim.txt line %0d: PREADY not low with an access held in reset", reset_line
             ));
      end
      if (edge_count == reset_hold) begin
        in_valid_o <= 1'b0;
        in_beat_o  <= random_beat();
      end
    end
  endtask

  task automatic play_end(input int unsigned idle);
    in_valid_o <= 1'b0;
    in_beat_o  <= random_beat();
    u_apb.idle_after_edge();
    repeat (idle) @(posedge clk_i);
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
    line_number = 0;
    foreach (between_kinds[kind]) between_kinds[kind] = 0;
    foreach (aimed_kinds[aim, kind]) aimed_kinds[aim][kind] = 0;
    #1 rst_no = 1'b0;
    wait (start_i);
    random_state = seed_state(seed_i, 1);

    if (!$value$plusargs("case_dir=%s", stim_path)) fail("no +case_dir");
    stim_path = {stim_path, "/stim.txt"};
    file = $fopen(stim_path, "r");
    if (file == 0) fail({"cannot open ", stim_path});

    // Power-on reset, after which the file plays as after an X line
    in_beat_o = random_beat();
    repeat (PowerOnResetCycles) @(posedge clk_i);
    carried = 1'b0;
    read_segment();
    forever begin
      take_segment();
      play_release();
      if (playing_traffic) play_traffic();
      else play_between();
      if (playing_end == EndStop) break;
      play_reset();
    end
    play_end(reset_cycles);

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
