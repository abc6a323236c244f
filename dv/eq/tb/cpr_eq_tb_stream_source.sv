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
  localparam int unsigned ResetWaits = ResetSyncEdges - 1;

  typedef struct {
    bit          write;
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    logic [31:0] mask;
    bit          error;
    int          line;
  } apb_op_t;

  apb_op_t     apb_queue    [$];
  int unsigned random_state;
  longint      edges;
  string       stim_path;
  int          line_number;
  bit          after_reset;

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

  // Idle cycles carry random data, so a beat taken without in_valid shows up as a mismatch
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
      fail($sformatf("stim.txt line %0d: %s", op.line, message));
    end
  endtask

  // Queued register lines, back to back from the current edge
  task automatic run_apb_queue(output int unsigned taken);
    longint first;
    first = edges;
    while (apb_queue.size() > 0) run_apb(apb_queue.pop_front(), 0);
    taken = int'(edges - first);
  endtask

  // A beat with its idle cycles, started at the edge that accepted the beat before
  task automatic play_beat(input int unsigned idle, input in_beat_t beat);
    int unsigned taken;
    if (idle > 0 || apb_queue.size() > 0) begin
      in_valid_o <= 1'b0;
      in_beat_o  <= random_beat();
    end
    run_apb_queue(taken);
    if (taken > idle) begin
      fail($sformatf(
           "stim.txt line %0d: idle too short (%0d idle cycles, register accesses took %0d)",
           line_number,
           idle,
           taken
           ));
    end
    repeat (idle - taken) @(posedge clk_i);
    in_valid_o <= 1'b1;
    in_beat_o  <= beat;
    do @(posedge clk_i); while (in_ready_i !== 1'b1);
    accepted_o++;
  endtask

  // The first beat after a release is presented from the release on, beside at most one register
  // line. Both must complete at the edge after the synchronizer's three edges.
  task automatic play_beat_after_reset(input in_beat_t beat);
    int edges_to_accept;
    if (apb_queue.size() > 1) begin
      fail($sformatf(
           "stim.txt line %0d: more than one register line between X and the next beat", line_number
           ));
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
           "stim.txt line %0d: first beat after reset accepted %0d cycles after release, not %0d",
           line_number,
           edges_to_accept - 1,
           ResetSyncEdges
           ));
    end
  endtask

  task automatic play_reset(input int unsigned cycles);
    int unsigned taken;
    in_valid_o <= 1'b0;
    in_beat_o  <= random_beat();
    if (after_reset) repeat (ResetSyncEdges + 1) @(posedge clk_i);
    run_apb_queue(taken);
    rst_no <= 1'b0;
    repeat (cycles) @(posedge clk_i);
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
    int       file;
    string    line;
    string    hex;
    int       fields;
    int       number;
    int       error;
    apb_op_t  op;
    in_beat_t beat;
    bit       ended;

    // Reset falls after time 0, so that the asynchronous reset also acts in a two-state simulator
    rst_no = 1'b1;
    in_valid_o = 1'b0;
    in_beat_o = '0;
    done_o = 1'b0;
    accepted_o = 0;
    failed_o = 1'b0;
    reason_o = '0;
    after_reset = 1'b0;
    line_number = 0;
    ended = 1'b0;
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

    while (!ended) begin
      if ($fgets(line, file) == 0) fail("stim.txt ends without an E line");
      line_number++;
      line = strip(line);
      if (line.len() == 0 || line[0] == "#") continue;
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
          void'($sscanf(hex, "%h", beat));
          if (after_reset) play_beat_after_reset(beat);
          else play_beat(number, beat);
          after_reset = 1'b0;
        end

        "W", "R": begin
          op.write = line[0] == "W";
          op.line  = line_number;
          op.strb  = '0;
          op.mask  = '0;
          if (op.write) begin
            fields = $sscanf(line, "W %h %h %h %d", op.addr, op.data, op.strb, error);
          end else begin
            fields = $sscanf(line, "R %h %h %h %d", op.addr, op.data, op.mask, error);
          end
          if (fields != 4 || count_words(line) != 5 || !(error inside {0, 1})) begin
            fail($sformatf("stim.txt line %0d: bad %s line", line_number, line.substr(0, 0)));
          end
          op.error = error[0];
          apb_queue.push_back(op);
        end

        "X": begin
          fields = $sscanf(line, "X %d", number);
          if (fields != 1 || count_words(line) != 2 || number < 2)
            fail($sformatf("stim.txt line %0d: bad X line", line_number));
          play_reset(number);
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
