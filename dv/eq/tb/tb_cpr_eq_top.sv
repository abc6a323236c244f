// Top-level testbench of cpr_eq_top, or cpr_eq_top_layout with CPR_EQ_TB_LAYOUT, run on one case
module tb_cpr_eq_top;

  import cpr_tb_pkg::*;

`ifdef CPR_EQ_TB_LAYOUT
  typedef cpr_eq_beat_pkg::in_beat_layout_t in_beat_t;
  typedef cpr_eq_beat_pkg::out_beat_layout_t out_beat_t;
  localparam cpr_eq_pkg::cpr_eq_cfg_t Cfg = cpr_eq_pkg::CPR_EQ_CFG_LAYOUT;
`else
  typedef cpr_eq_beat_pkg::in_beat_t in_beat_t;
  typedef cpr_eq_beat_pkg::out_beat_t out_beat_t;
  localparam cpr_eq_pkg::cpr_eq_cfg_t Cfg = cpr_eq_pkg::CPR_EQ_CFG_DEFAULT;
`endif
  typedef cpr_eq_beat_pkg::apb_req_t apb_req_t;
  typedef cpr_eq_beat_pkg::apb_resp_t apb_resp_t;

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Latency = cpr_eq_pkg::Latency;
  localparam int unsigned DrainCycles = Latency + 8;

  // Clock
  logic clk;
  initial clk = 1'b0;
  always #5 clk = !clk;

  // Settings
  string       case_dir;
  string       case_name;
  sink_mode_e  sink_mode;
  int unsigned ready_pct;
  int unsigned seed;
  int unsigned watchdog;
  bit          check_latency;

  // Set before any initial block runs, because Verilator may start the variables at random
  logic        started = 1'b0;

  // Ports
  logic        rst_n;
  logic        in_valid;
  logic        in_ready;
  in_beat_t    in_beat;
  logic        out_valid;
  logic        out_ready;
  out_beat_t   out_beat;
  apb_req_t    apb_req;
  apb_resp_t   apb_resp;

  // Results
  logic        source_done;
  logic        source_failed;
  reason_t     source_reason;
  int unsigned accepted;
  logic        complete;
  int unsigned delivered;
  int unsigned resets;
  logic        scoreboard_failed;
  reason_t     scoreboard_reason;
  int unsigned gap_stall_cycles;
  longint      cycle;
  bit          finished;
  int unsigned waited;
  int unsigned in_flight;

`ifdef CPR_EQ_TB_LAYOUT
  cpr_eq_top_layout dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_beat_i  (in_beat),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_beat_o (out_beat),
      .apb_req_i  (apb_req),
      .apb_resp_o (apb_resp)
  );
`else
  cpr_eq_top dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_beat_i  (in_beat),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_beat_o (out_beat),
      .apb_req_i  (apb_req),
      .apb_resp_o (apb_resp)
  );
`endif

  cpr_eq_tb_stream_source #(
      .in_beat_t (in_beat_t),
      .apb_req_t (apb_req_t),
      .apb_resp_t(apb_resp_t)
  ) u_source (
      .clk_i      (clk),
      .start_i    (started),
      .seed_i     (seed),
      .rst_no     (rst_n),
      .in_valid_o (in_valid),
      .in_ready_i (in_ready),
      .in_beat_o  (in_beat),
      .out_valid_i(out_valid),
      .out_ready_i(out_ready),
      .apb_req_o  (apb_req),
      .apb_resp_i (apb_resp),
      .done_o     (source_done),
      .accepted_o (accepted),
      .failed_o   (source_failed),
      .reason_o   (source_reason)
  );

  cpr_eq_tb_sink u_sink (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .start_i           (started),
      .mode_i            (sink_mode),
      .ready_pct_i       (ready_pct),
      .seed_i            (seed),
      .in_valid_i        (in_valid),
      .in_ready_i        (in_ready),
      .out_valid_i       (out_valid),
      .out_ready_o       (out_ready),
      .gap_stall_cycles_o(gap_stall_cycles)
  );

  cpr_eq_tb_scoreboard #(
      .out_beat_t(out_beat_t),
      .Lanes     (Lanes),
      .Latency   (Latency)
  ) u_scoreboard (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .start_i        (started),
      .check_latency_i(check_latency),
      .in_valid_i     (in_valid),
      .in_ready_i     (in_ready),
      .out_valid_i    (out_valid),
      .out_ready_i    (out_ready),
      .out_beat_i     (out_beat),
      .complete_o     (complete),
      .delivered_o    (delivered),
      .resets_o       (resets),
      .failed_o       (scoreboard_failed),
      .reason_o       (scoreboard_reason)
  );

  cpr_eq_tb_cover #(
      .in_beat_t (in_beat_t),
      .out_beat_t(out_beat_t),
      .apb_req_t (apb_req_t),
      .apb_resp_t(apb_resp_t),
      .Lanes     (Lanes),
      .KUpdate   (Cfg.k_update)
  ) u_cover (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_i (in_ready),
      .in_beat_i  (in_beat),
      .out_valid_i(out_valid),
      .out_ready_i(out_ready),
      .out_beat_i (out_beat),
      .apb_req_i  (apb_req),
      .apb_resp_i (apb_resp)
  );

  // Verdict, printed once
  task automatic finish(input bit passed, input string reason);
    if (finished) return;
    finished = 1'b1;
    $display(
        "tb: %0d cycles, %0d beats accepted, %0d delivered, %0d resets, %0d idle cycles stalled",
        cycle, accepted, delivered, resets, gap_stall_cycles);
    u_source.print_accesses();
    if (passed) begin
      $display("TEST PASSED %s", case_name);
      $finish;
    end else begin
      $display("TEST FAILED %s (%s)", case_name, reason);
      $fatal(1);
    end
  endtask

  function automatic string reason_text(input reason_t reason);
    string text;
    $sformat(text, "%0s", reason);
    return text;
  endfunction

  // case.cfg, where a plusarg of the same key overrides a line
  task automatic read_settings();
    string path;
    string line;
    string key;
    string value;
    int file;
    int line_number;
    int equals;

    sink_mode = SinkAlways;
    ready_pct = 100;
    seed = 1;
    watchdog = 2000;
    check_latency = 1'b0;
    if (!$value$plusargs("case_dir=%s", case_dir)) begin
      case_name = "unknown";
      finish(1'b0, "no +case_dir");
    end
    case_name = basename(case_dir);
    path = {case_dir, "/case.cfg"};
    file = $fopen(path, "r");
    if (file == 0) finish(1'b0, {"cannot open ", path});
    line_number = 0;
    while ($fgets(
        line, file
    ) != 0) begin
      line_number++;
      line = strip(line);
      if (line.len() == 0 || line[0] == "#") continue;
      equals = -1;
      for (int i = line.len() - 1; i >= 0; i--) if (line[i] == "=") equals = i;
      if (equals <= 0) finish(1'b0, $sformatf("case.cfg line %0d: no key=value", line_number));
      key   = line.substr(0, equals - 1);
      value = line.substr(equals + 1, line.len() - 1);
      void'($value$plusargs({key, "=%s"}, value));
      if (!apply_setting(key, value)) begin
        finish(1'b0, $sformatf("case.cfg line %0d: bad setting %s", line_number, line));
      end
    end
    $fclose(file);
    if (check_latency && sink_mode != SinkAlways) finish(1'b0, "check_latency=1 needs sink=always");
  endtask

  function automatic bit apply_setting(input string key, input string value);
    int number;
    bit is_number;
    is_number = $sscanf(value, "%d", number) == 1 && number >= 0 &&
        $sformatf("%0d", number) == value;
    case (key)
      "sink": begin
        case (value)
          "always": sink_mode = SinkAlways;
          "random": sink_mode = SinkRandom;
          "wait_valid": sink_mode = SinkWaitValid;
          "gap_stall": sink_mode = SinkGapStall;
          default: return 1'b0;
        endcase
      end
      "ready_pct": begin
        if (!is_number || number > 100) return 1'b0;
        ready_pct = number;
      end
      "seed": begin
        if (!is_number) return 1'b0;
        seed = number;
      end
      "watchdog": begin
        if (!is_number || number == 0) return 1'b0;
        watchdog = number;
      end
      "check_latency": begin
        if (!is_number || number > 1) return 1'b0;
        check_latency = number[0];
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  initial begin
    started = 1'b0;
    finished = 1'b0;
    cycle = 0;
    waited = 0;
    in_flight = 0;
    read_settings();
    $display(
        "tb: case %s, %0d lanes, sink %s, ready_pct %0d, seed %0d, watchdog %0d, check_latency %0d",
        case_name, Lanes, sink_mode.name(), ready_pct, seed, watchdog, check_latency);
    started = 1'b1;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Failures reported by the BFMs
  always @(negedge clk) begin
    if (source_failed) finish(1'b0, reason_text(source_reason));
    if (scoreboard_failed) finish(1'b0, reason_text(scoreboard_reason));
  end

  // Reset at the ports
  logic quiet;
  assign quiet = !in_ready && !out_valid && !apb_resp.pready;

  // Sampled at every edge while rst_ni is low, from the first edge after its fall, when a beat or an
  // access may still be offered
  in_ready_low_in_reset :
  assert property (@(posedge clk) started && !rst_n |-> in_ready === 1'b0)
  else finish(1'b0, "in_ready_o not low at an edge in reset");

  out_valid_low_in_reset :
  assert property (@(posedge clk) started && !rst_n |-> out_valid === 1'b0)
  else finish(1'b0, "out_valid_o not low at an edge in reset");

  pready_low_in_reset :
  assert property (@(posedge clk) started && !rst_n |-> apb_resp.pready === 1'b0)
  else finish(1'b0, "PREADY not low at an edge in reset");

  // The synchronizer holds the ready outputs low for three edges after the release
  release_after_three_edges :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) started && $rose(
      rst_n
  ) |-> quiet ##1 quiet ##1 quiet ##1 in_ready && apb_resp.pready)
  else
    finish(1'b0, "ready outputs not low for the three edges after release, or not high after them");

  // Output handshake
  out_valid_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      out_valid && !out_ready |=> out_valid)
  else finish(1'b0, "out_valid_o fell before the beat was delivered");

  out_beat_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) out_valid && !out_ready |=> $stable(
      out_beat
  ))
  else finish(1'b0, "out_beat_o changed while waiting for out_ready_i");

  // The flip-flops may start at X, as they do in a gate-level run, so a control register without
  // a reset shows here as an unknown output
  control_outputs_known :
  assert property (@(posedge clk) started && rst_n === 1'b1 |-> !$isunknown(
      {in_ready, out_valid, apb_resp.pready}
  ))
  else finish(1'b0, "in_ready_o, out_valid_o or PREADY unknown after reset");

  pslverr_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      apb_req.psel && apb_req.penable && apb_resp.pready |-> !$isunknown(
      apb_resp.pslverr
  ))
  else finish(1'b0, "PSLVERR unknown at the end of an access");

  // A stopped pipeline held two beats in its output buffer and, without a delivery, stops again in the
  // next cycle. The source relies on this to aim register accesses at stall cycles.
  stall_kept_without_delivery :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !in_ready && out_valid && !out_ready |=> !in_ready)
  else finish(1'b0, "in_ready_o rose after a stopped cycle without a delivery");

  out_beat_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) out_valid |-> !$isunknown(out_beat))
  else finish(1'b0, "out_beat_o unknown while valid");

  // Watchdog, counting while a beat, a register access or a delivery is outstanding
  always @(posedge clk) begin
    if (started) begin
      bit accept;
      bit deliver;
      bit progress;
      bit waiting;
      accept = rst_n === 1'b1 && in_valid === 1'b1 && in_ready === 1'b1;
      deliver = rst_n === 1'b1 && out_valid === 1'b1 && out_ready === 1'b1;
      progress = rst_n !== 1'b1 || accept || deliver ||
          (apb_req.psel && apb_req.penable && apb_resp.pready === 1'b1);
      waiting = source_done || in_valid || apb_req.psel || in_flight > 0;
      if (rst_n !== 1'b1) in_flight = 0;
      else in_flight = in_flight + accept - deliver;
      if (progress || !waiting || (source_done && complete)) waited = 0;
      else if (++waited >= watchdog) begin
        finish(1'b0, $sformatf(
               "watchdog, %0d cycles without progress%s",
               waited,
               source_done ? ", expected beats missing" : ""
               ));
      end
    end
  end

  // End of test
  initial begin
    @(posedge clk);
    wait (started);
    wait (source_done);
    wait (complete);
    repeat (DrainCycles) @(posedge clk);
    if (out_valid === 1'b1) finish(1'b0, "a beat presented after the last expected one");
    if (sink_mode == SinkGapStall && gap_stall_cycles == 0) begin
      finish(1'b0, "gap_stall sink never stopped the pipeline in an idle input cycle");
    end
    finish(1'b1, "");
  end

endmodule
