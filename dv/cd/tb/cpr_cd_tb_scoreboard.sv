// Delivered beats against expect.txt, written to received.txt, with the output stream rules
module cpr_cd_tb_scoreboard #(
    parameter type beat_t = logic,
    parameter int unsigned Samples = 96,
    parameter int unsigned Latency = 17
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                start_i,
    input  logic                check_latency_i,
    input  logic                in_valid_i,
    input  logic                in_ready_i,
    input  logic                out_valid_i,
    input  logic                out_ready_i,
    input  beat_t               out_beat_i,
    output logic                complete_o,
    output int unsigned         delivered_o,
    output int unsigned         resets_o,
    output logic                failed_o,
    output cpr_tb_pkg::reason_t reason_o
);

  import cpr_tb_pkg::*;

  localparam int unsigned BeatBits = $bits(beat_t);
  localparam int unsigned BeatDigits = (BeatBits + 3) / 4;

  // Expected beats, with the first index and length of each reset segment
  beat_t       expected        [$];
  int unsigned segment_length  [$];
  int unsigned segment_first   [$];

  int unsigned segment;
  int unsigned position;
  int unsigned accepted;
  longint      advanced;
  longint      accept_marks    [$];
  bit          released;
  bit          held;
  beat_t       held_beat;
  int          received;
  bit          past_first_edge;

  task automatic fail(input string text);
    if (!failed_o) begin
      reason_o = to_reason(text);
      failed_o = 1'b1;
    end
    if (received != 0) $fflush(received);
  endtask

  // Through int, because a part of a wide packed struct printed signed came out wrong
  function automatic string cplx_text(input cpr_pkg::cplx8_t value);
    int re;
    int im;
    re = int'($signed(value.re));
    im = int'($signed(value.im));
    return $sformatf("(%0d,%0d)", re, im);
  endfunction

  function automatic void print_diff(input beat_t got, input beat_t want);
    string diffs;
    diffs = "";
    for (int n = 0; n < Samples; n++) begin
      if (got.x[n] !== want.x[n]) begin
        diffs = {diffs, $sformatf(" %0d:%s/%s", n, cplx_text(got.x[n]), cplx_text(want.x[n]))};
      end
    end
    if (diffs != "") $display("  x samples (sample:got/expected)%s", diffs);
    diffs = "";
    for (int n = 0; n < Samples; n++) begin
      if (got.y[n] !== want.y[n]) begin
        diffs = {diffs, $sformatf(" %0d:%s/%s", n, cplx_text(got.y[n]), cplx_text(want.y[n]))};
      end
    end
    if (diffs != "") $display("  y samples (sample:got/expected)%s", diffs);
  endfunction

  task automatic load_expected();
    string path;
    string line;
    int file;
    int line_number;
    beat_t beat;

    segment_first.push_back(0);
    segment_length.push_back(0);
    if (!$value$plusargs("case_dir=%s", path)) begin
      fail("no +case_dir");
      return;
    end
    file = $fopen({path, "/expect.txt"}, "r");
    if (file == 0) begin
      fail({"cannot open ", path, "/expect.txt"});
      return;
    end
    line_number = 0;
    while ($fgets(
        line, file
    ) != 0) begin
      line_number++;
      line = strip(line);
      if (line.len() == 0 || line[0] == "#") continue;
      if (line == "X") begin
        segment_first.push_back(expected.size());
        segment_length.push_back(0);
      end else if (line.len() == BeatDigits && cpr_cd_tb_pkg::is_hex(line)) begin
        void'($sscanf(line, "%h", beat));
        expected.push_back(beat);
        segment_length[segment_length.size()-1]++;
      end else begin
        fail($sformatf("expect.txt line %0d: not a beat or X", line_number));
        break;
      end
    end
    $fclose(file);

    received = $fopen({path, "/received.txt"}, "w");
    if (received == 0) fail({"cannot write ", path, "/received.txt"});
  endtask

  function automatic bit all_arrived();
    return segment == segment_length.size() - 1 && position == segment_length[segment];
  endfunction

  // A reset may cut off only beats that had been accepted and were still in flight
  task automatic close_segment();
    int unsigned missing;
    missing = segment_length[segment] - position;
    if (segment_length[segment] > accepted) begin
      fail($sformatf(
           "segment %0d: expect.txt has %0d beats before reset, only %0d were accepted",
           segment,
           segment_length[segment],
           accepted
           ));
    end else if (accepted - position > Latency + 2) begin
      // The pipeline and the output buffer hold at most Latency + 2 beats
      fail($sformatf(
           "segment %0d: %0d accepted beats were not delivered before reset, more than can be in flight",
           segment,
           accepted - position
           ));
    end else if (missing > 0) begin
      $display("scoreboard: reset %0d cut off the last %0d expected beats of segment %0d in flight",
               resets_o + 1, missing, segment);
    end
    $fwrite(received, "X\n");
    resets_o <= resets_o + 1;
    if (segment + 1 >= segment_length.size()) fail("reset with no X left in expect.txt");
    else begin
      segment++;
      position = 0;
    end
  endtask

  initial begin
    complete_o = 1'b0;
    delivered_o = 0;
    resets_o = 0;
    failed_o = 1'b0;
    reason_o = '0;
    received = 0;
    past_first_edge = 1'b0;
    segment = 0;
    position = 0;
    accepted = 0;
    advanced = 0;
    released = 1'b0;
    held = 1'b0;
    wait (start_i);
    load_expected();
    complete_o = all_arrived();
  end

  // Checks on the values sampled at the edge
  // The power-on reset's first edge is left to the port rules, which skip it
  always @(posedge clk_i) begin
    if (start_i) past_first_edge <= 1'b1;
    if (start_i && !failed_o && segment_length.size() > 0) begin
      if (rst_ni !== 1'b1) begin
        if (out_valid_i !== 1'b0 && past_first_edge) fail("out_valid_o not low in reset");
        if (released) close_segment();
        released = 1'b0;
        held = 1'b0;
        accepted = 0;
        accept_marks.delete();
      end else begin
        released = 1'b1;

        // A waiting beat stays valid and unchanged
        if (held && out_valid_i !== 1'b1) fail("out_valid_o fell before the beat was delivered");
        else if (held && out_beat_i !== held_beat)
          fail("out_beat_o changed while waiting for ready");

        // Latency of a newly presented beat, in cycles in which the pipeline advanced
        if (out_valid_i === 1'b1 && !held && check_latency_i) begin
          if (accept_marks.size() == 0) fail("beat presented with no accepted beat in flight");
          else if (advanced - accept_marks[0] + 1 != longint'(Latency)) begin
            $display("scoreboard: beat %0d presented after %0d advancing cycles, expected %0d",
                     delivered_o, advanced - accept_marks[0] + 1, Latency);
            fail($sformatf("latency %0d, expected %0d", advanced - accept_marks[0] + 1, Latency));
          end
          if (accept_marks.size() > 0) void'(accept_marks.pop_front());
        end
        if (in_ready_i === 1'b1) advanced++;
        if (in_valid_i === 1'b1 && in_ready_i === 1'b1) begin
          accepted++;
          accept_marks.push_back(advanced);
        end
        held = out_valid_i === 1'b1 && out_ready_i !== 1'b1;
        held_beat = out_beat_i;

        if (out_valid_i === 1'b1 && out_ready_i === 1'b1) begin
          $fwrite(received, "%h\n", out_beat_i);
          $fflush(received);
          if (position >= segment_length[segment]) begin
            $display("scoreboard: beat %0d (segment %0d, position %0d) was not expected",
                     delivered_o, segment, position);
            fail($sformatf("unexpected beat %0d in segment %0d", delivered_o, segment));
          end else if (out_beat_i !== expected[segment_first[segment]+position]) begin
            $display("scoreboard: beat %0d (segment %0d, position %0d) differs:", delivered_o,
                     segment, position);
            print_diff(out_beat_i, expected[segment_first[segment]+position]);
            fail($sformatf(
                 "beat %0d (segment %0d, position %0d) differs", delivered_o, segment, position));
          end
          position++;
          delivered_o <= delivered_o + 1;
        end
      end
      complete_o <= all_arrived();
    end
  end

  final begin
    if (received != 0) $fclose(received);
  end

endmodule
