// Checks delivered beats against expect.txt and writes received.txt
module cpr_tb_scoreboard #(
    parameter type out_beat_t = logic,
    parameter int unsigned Lanes = 48
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                start_i,
    input  logic                check_latency_i,
    input  logic                in_valid_i,
    input  logic                in_ready_i,
    input  logic                out_valid_i,
    input  logic                out_ready_i,
    input  out_beat_t           out_beat_i,
    output logic                complete_o,
    output int unsigned         delivered_o,
    output int unsigned         resets_o,
    output logic                failed_o,
    output cpr_tb_pkg::reason_t reason_o
);

  import cpr_tb_pkg::*;

  localparam int unsigned BeatBits = $bits(out_beat_t);
  localparam int unsigned BeatDigits = (BeatBits + 3) / 4;

  // Expected beats, one queue per reset segment
  out_beat_t   expected      [$];
  int unsigned segment_length[$];
  int unsigned segment_first [$];

  int unsigned segment;
  int unsigned position;
  longint      cycle;
  longint      accept_cycles [$];
  bit          released;
  bit          held;
  int          received;

  task automatic fail(input string text);
    if (!failed_o) begin
      reason_o = to_reason(text);
      failed_o = 1'b1;
    end
    if (received != 0) $fflush(received);
  endtask

  function automatic string lane_list(input string field, input string diffs);
    string padded;
    padded = field;
    while (padded.len() < 14) padded = {padded, " "};
    return {"  ", padded, "lanes (lane:got/expected)", diffs};
  endfunction

  // Copied through int, because a member of a wide packed struct printed signed came out wrong
  function automatic string cplx_text(input cpr_pkg::cplx8_t value);
    int re;
    int im;
    re = int'($signed(value.re));
    im = int'($signed(value.im));
    return $sformatf("(%0d,%0d)", re, im);
  endfunction

  // Field-level difference of two beats
  function automatic void print_diff(input out_beat_t got, input out_beat_t want);
    string diffs;
    if (got.slip !== want.slip) $display("  slip          got %b expected %b", got.slip, want.slip);
    if (got.pilot_error_y !== want.pilot_error_y) begin
      $display("  pilot_error_y got %b expected %b", got.pilot_error_y, want.pilot_error_y);
    end
    if (got.pilot_error_x !== want.pilot_error_x) begin
      $display("  pilot_error_x got %b expected %b", got.pilot_error_x, want.pilot_error_x);
    end

    diffs = "";
    for (int k = 0; k < Lanes; k++) begin
      if (got.pilot_mask[k] !== want.pilot_mask[k]) begin
        diffs = {diffs, $sformatf(" %0d:%b/%b", k, got.pilot_mask[k], want.pilot_mask[k])};
      end
    end
    if (diffs != "") $display("%s", lane_list("pilot_mask", diffs));

    diffs = "";
    for (int k = 0; k < Lanes; k++) begin
      if (got.frame_start[k] !== want.frame_start[k]) begin
        diffs = {diffs, $sformatf(" %0d:%b/%b", k, got.frame_start[k], want.frame_start[k])};
      end
    end
    if (diffs != "") $display("%s", lane_list("frame_start", diffs));

    diffs = "";
    for (int k = 0; k < Lanes; k++) begin
      if (got.hard_y[k] !== want.hard_y[k]) begin
        diffs = {diffs, $sformatf(" %0d:%h/%h", k, got.hard_y[k], want.hard_y[k])};
      end
    end
    if (diffs != "") $display("%s", lane_list("hard_y", diffs));

    diffs = "";
    for (int k = 0; k < Lanes; k++) begin
      if (got.hard_x[k] !== want.hard_x[k]) begin
        diffs = {diffs, $sformatf(" %0d:%h/%h", k, got.hard_x[k], want.hard_x[k])};
      end
    end
    if (diffs != "") $display("%s", lane_list("hard_x", diffs));

    diffs = "";
    for (int k = 0; k < Lanes; k++) begin
      if (got.soft_y[k] !== want.soft_y[k]) begin
        diffs = {
          diffs, $sformatf(" %0d:%s/%s", k, cplx_text(got.soft_y[k]), cplx_text(want.soft_y[k]))
        };
      end
    end
    if (diffs != "") $display("%s", lane_list("soft_y", diffs));

    diffs = "";
    for (int k = 0; k < Lanes; k++) begin
      if (got.soft_x[k] !== want.soft_x[k]) begin
        diffs = {
          diffs, $sformatf(" %0d:%s/%s", k, cplx_text(got.soft_x[k]), cplx_text(want.soft_x[k]))
        };
      end
    end
    if (diffs != "") $display("%s", lane_list("soft_x", diffs));
  endfunction

  task automatic load_expected();
    string path;
    string line;
    int file;
    int line_number;
    out_beat_t beat;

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
      end else if (line.len() == BeatDigits && is_lower_hex(line)) begin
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

  initial begin
    complete_o = 1'b0;
    delivered_o = 0;
    resets_o = 0;
    failed_o = 1'b0;
    reason_o = '0;
    received = 0;
    segment = 0;
    position = 0;
    cycle = 0;
    released = 1'b0;
    held = 1'b0;
    wait (start_i);
    load_expected();
    complete_o = all_arrived();
  end

  // Deliveries, resets and latency, from the values sampled at each edge
  always @(posedge clk_i) begin
    if (start_i && !failed_o && segment_length.size() > 0) begin
      if (rst_ni !== 1'b1) begin
        if (released) begin
          resets_o <= resets_o + 1;
          $fwrite(received, "X\n");
          if (segment + 1 >= segment_length.size()) fail("reset with no X left in expect.txt");
          else begin
            segment++;
            position = 0;
          end
        end
        released = 1'b0;
        held = 1'b0;
        accept_cycles.delete();
      end else begin
        released = 1'b1;
        if (in_valid_i === 1'b1 && in_ready_i === 1'b1) accept_cycles.push_back(cycle);

        // A beat is first presented when out_valid_o rises or follows a delivery
        if (out_valid_i === 1'b1 && !held && check_latency_i) begin
          if (accept_cycles.size() == 0) fail("beat presented with no accepted beat in flight");
          else if (cycle - accept_cycles[0] != longint'(cpr_pkg::Latency)) begin
            $display("scoreboard: beat %0d presented %0d cycles after acceptance, expected %0d",
                     delivered_o, cycle - accept_cycles[0], cpr_pkg::Latency);
            fail($sformatf("latency %0d, expected %0d", cycle - accept_cycles[0], cpr_pkg::Latency
                 ));
          end
          void'(accept_cycles.pop_front());
        end
        held = out_valid_i === 1'b1 && out_ready_i !== 1'b1;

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
      cycle++;
    end
  end

  final begin
    if (received != 0) $fclose(received);
  end

endmodule
