// Unit testbench of cpr_monitors against a reference in unbounded integers
module tb_cpr_monitors;

  import cpr_pkg::*;

  typedef logic [MonitorCountWidth-1:0] count_t;
  typedef logic [MspeWidth-1:0] sum_t;
  typedef logic [ResidualWidth-1:0] residual_t;

  // One judged pilot adds at most 2 * 254^2 to either sum, because soft components lie in [-127, 127]
  localparam int unsigned PilotResidualMax = 129032;
  localparam longint unsigned CountLimit = 65535;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic clear = 1'b0;
  logic window_restart = 1'b0;
  logic [WindowWidth-1:0] window = WindowWidth'(WindowReset);
  logic beat = 1'b0;
  logic [1:0] slip_pilots = '0;
  logic [2:0] pilot_errors = '0;
  logic [1:0] judged_pilots = '0;
  residual_t residual_num = '0;
  residual_t residual_den = '0;
  count_t slip_count;
  count_t pilot_error_count;
  count_t mspe_pilots;
  sum_t mspe_num;
  sum_t mspe_den;

  // Reference
  longint unsigned ref_slips;
  longint unsigned ref_errors;
  longint unsigned ref_open_pilots;
  longint unsigned ref_open_num;
  longint unsigned ref_open_den;
  longint unsigned ref_pilots;
  longint unsigned ref_num;
  longint unsigned ref_den;
  int closes = 0;

  int errors = 0;
  int cycles = 0;

  cpr_monitors dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .clear_i(clear),
      .window_restart_i(window_restart),
      .window_i(window),
      .beat_i(beat),
      .slip_pilots_i(slip_pilots),
      .pilot_errors_i(pilot_errors),
      .judged_pilots_i(judged_pilots),
      .residual_num_i(residual_num),
      .residual_den_i(residual_den),
      .slip_count_o(slip_count),
      .pilot_error_count_o(pilot_error_count),
      .mspe_pilots_o(mspe_pilots),
      .mspe_num_o(mspe_num),
      .mspe_den_o(mspe_den)
  );

  always #5 clk = ~clk;

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("%0t ERROR %s", $time, what);
  endtask

  function automatic longint unsigned saturate(longint unsigned value);
    return value > CountLimit ? CountLimit : value;
  endfunction

  task automatic reference_reset();
    ref_slips = 0;
    ref_errors = 0;
    ref_open_pilots = 0;
    ref_open_num = 0;
    ref_open_den = 0;
    ref_pilots = 0;
    ref_num = 0;
    ref_den = 0;
  endtask

  // The beat of the cycle is counted first, then a restart empties the window in progress, then CLEAR
  // empties everything
  task automatic reference_step();
    if (beat) begin
      ref_slips  = saturate(ref_slips + slip_pilots);
      ref_errors = saturate(ref_errors + pilot_errors);
      ref_open_pilots += judged_pilots;
      ref_open_num += residual_num;
      ref_open_den += residual_den;
      if (ref_open_pilots >= (64'd1 << window)) begin
        ref_pilots = ref_open_pilots;
        ref_num = ref_open_num;
        ref_den = ref_open_den;
        ref_open_pilots = 0;
        ref_open_num = 0;
        ref_open_den = 0;
        closes++;
      end
    end
    if (window_restart) begin
      ref_open_pilots = 0;
      ref_open_num = 0;
      ref_open_den = 0;
    end
    if (clear) reference_reset();
  endtask

  task automatic check(string where);
    if (slip_count !== count_t'(ref_slips))
      fail($sformatf("%s: SLIP_COUNT %0d, expected %0d", where, slip_count, ref_slips));
    if (pilot_error_count !== count_t'(ref_errors))
      fail($sformatf("%s: PILOT_ERRORS %0d, expected %0d", where, pilot_error_count, ref_errors));
    if (mspe_pilots !== count_t'(ref_pilots))
      fail($sformatf("%s: MSPE_PILOTS %0d, expected %0d", where, mspe_pilots, ref_pilots));
    if (mspe_num !== sum_t'(ref_num))
      fail($sformatf("%s: MSPE_NUM %0d, expected %0d", where, mspe_num, ref_num));
    if (mspe_den !== sum_t'(ref_den))
      fail($sformatf("%s: MSPE_DEN %0d, expected %0d", where, mspe_den, ref_den));
    if (ref_num >= 64'd1 << MspeWidth || ref_den >= 64'd1 << MspeWidth)
      fail($sformatf("%s: a window sum beyond 32 bits", where));
  endtask

  // One clock cycle with the given inputs, checked against the reference afterwards
  task automatic cycle(bit beat_now, int judged = 0, int slips = 0, int pilot_errs = 0,
                       longint unsigned num = 0, longint unsigned den = 0, bit clear_now = 0,
                       bit restart_now = 0, string where = "cycle");
    beat = beat_now;
    judged_pilots = 2'(judged);
    slip_pilots = 2'(slips);
    pilot_errors = 3'(pilot_errs);
    residual_num = residual_t'(num);
    residual_den = residual_t'(den);
    clear = clear_now;
    window_restart = restart_now;
    @(posedge clk);
    reference_step();
    #1;
    cycles++;
    beat = 1'b0;
    judged_pilots = '0;
    slip_pilots = '0;
    pilot_errors = '0;
    residual_num = '0;
    residual_den = '0;
    clear = 1'b0;
    window_restart = 1'b0;
    check(where);
  endtask

  // A new W takes effect the cycle after its write, which restarts the window, as the register file does it
  task automatic set_window(int w);
    cycle(1'b0, .restart_now(1'b1), .where("window write"));
    window = WindowWidth'(w);
  endtask

  task automatic expect_values(longint unsigned slips, longint unsigned errs,
                               longint unsigned pilots, longint unsigned num, longint unsigned den,
                               string where);
    if (slip_count !== count_t'(slips) || pilot_error_count !== count_t'(errs) ||
        mspe_pilots !== count_t'(pilots) || mspe_num !== sum_t'(num) || mspe_den !== sum_t'(den)) begin
      fail($sformatf(
           "%s: read %0d %0d %0d %0d %0d, expected %0d %0d %0d %0d %0d",
           where,
           slip_count,
           pilot_error_count,
           mspe_pilots,
           mspe_num,
           mspe_den,
           slips,
           errs,
           pilots,
           num,
           den
           ));
    end
  endtask

  task automatic clear_all();
    cycle(1'b0, .clear_now(1'b1), .where("clear"));
    expect_values(0, 0, 0, 0, 0, "after CLEAR");
  endtask

  task automatic reset_phase();
    #1 rst_n = 1'b0;
    reference_reset();
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    expect_values(0, 0, 0, 0, 0, "after reset");
    cycle(1'b0);
  endtask

  // Both counters reach 65535 and stay there
  task automatic saturation();
    clear_all();
    set_window(15);
    for (int i = 0; i < 10922; i++) cycle(1'b1, 3, 3, 6, 0, 0, .where("saturation"));
    expect_values(32766, 65532, 0, 0, 0, "pilot errors one beat short");
    cycle(1'b1, 3, 3, 5, .where("error carry"));
    expect_values(32769, 65535, 32769, 0, 0, "pilot errors saturated by a carry");
    for (int i = 0; i < 10921; i++) cycle(1'b1, 3, 3, 6, .where("saturation"));
    expect_values(65532, 65535, 32769, 0, 0, "slips three short");
    cycle(1'b1, 2, 2, 0, .where("slip exact"));
    expect_values(65534, 65535, 32769, 0, 0, "slips one short");
    cycle(1'b1, 1, 1, 2, .where("slip to the limit"));
    expect_values(65535, 65535, 32769, 0, 0, "slips at the limit");
    cycle(1'b1, 3, 3, 6, .where("beyond"));
    cycle(1'b1, 0, 0, 0, .where("empty beat"));
    expect_values(65535, 65535, 32769, 0, 0, "held at the limit");
    clear_all();
    cycle(1'b1, 3, 3, 6, .where("after clear"));
    expect_values(3, 6, 0, 0, 0, "counting again after CLEAR");
    // The slip counter saturates through its carry as well
    clear_all();
    for (int i = 0; i < 21845; i++) cycle(1'b1, 3, 3, 0, .where("slips"));
    expect_values(65535, 0, 32769, 0, 0, "slips at 3 x 21845");
    clear_all();
    for (int i = 0; i < 21844; i++) cycle(1'b1, 3, 3, 0, .where("slips"));
    cycle(1'b1, 2, 2, 0, .where("slips"));
    cycle(1'b1, 3, 3, 0, .where("slip carry"));
    expect_values(65535, 0, 32768, 0, 0, "slips saturated by a carry");
  endtask

  // A window closes at the end of the first beat whose count reaches 2^W, whatever it holds beyond
  task automatic window_rule();
    clear_all();
    set_window(2);
    cycle(1'b1, 1, 0, 0, 10, 20, .where("w2 a"));
    cycle(1'b1, 0, 0, 0, 0, 0, .where("w2 empty"));
    cycle(1'b0);
    cycle(1'b1, 2, 1, 1, 30, 40, .where("w2 b"));
    expect_values(1, 1, 0, 0, 0, "three of four pilots");
    cycle(1'b1, 3, 0, 2, 100, 200, .where("w2 c"));
    expect_values(1, 3, 6, 140, 260, "closed with six pilots");
    cycle(1'b1, 2, 0, 0, 5, 6, .where("w2 d"));
    expect_values(1, 3, 6, 140, 260, "closed values held");
    cycle(1'b1, 2, 0, 0, 7, 8, .where("w2 e"));
    expect_values(1, 3, 4, 12, 14, "closed at exactly four");
    cycle(1'b1, 3, 0, 0, 1, 1, .where("w2 f"));
    cycle(1'b1, 1, 0, 0, 2, 2, .where("w2 g"));
    expect_values(1, 3, 4, 3, 3, "three then one");

    // With W = 0 every beat with a judged pilot closes, and an empty beat never does
    set_window(0);
    cycle(1'b1, 0, 0, 0, 0, 0, .where("w0 empty"));
    expect_values(1, 3, 4, 3, 3, "W = 0, empty beat");
    cycle(1'b1, 1, 0, 0, 9, 11, .where("w0 one"));
    expect_values(1, 3, 1, 9, 11, "W = 0, one pilot");
    cycle(1'b1, 3, 0, 0, 90, 110, .where("w0 three"));
    expect_values(1, 3, 3, 90, 110, "W = 0, three pilots");
    cycle(1'b0, 3, 0, 0, 1, 1, .where("w0 no beat"));
    expect_values(1, 3, 3, 90, 110, "W = 0, inputs without a beat");
    cycle(1'b1, 2, 0, 0, 0, 0, .where("w0 zero sums"));
    expect_values(1, 3, 2, 0, 0, "W = 0, zero sums");

    // W = 1 after W = 0, whose restart drops nothing that was closed
    set_window(1);
    expect_values(1, 3, 2, 0, 0, "window write keeps the closed values");
    cycle(1'b1, 1, 0, 0, 4, 4, .where("w1 a"));
    expect_values(1, 3, 2, 0, 0, "W = 1, one pilot");
    cycle(1'b1, 1, 0, 0, 4, 4, .where("w1 b"));
    expect_values(1, 3, 2, 8, 8, "W = 1, two pilots");
  endtask

  // W = 15 with the largest residuals, whose sums stay within 32 bits
  task automatic largest_window();
    longint unsigned beat_max;
    beat_max = 3 * PilotResidualMax;
    clear_all();
    set_window(15);
    for (int i = 0; i < 10922; i++) cycle(1'b1, 3, 0, 0, beat_max, beat_max, .where("w15"));
    expect_values(0, 0, 0, 0, 0, "W = 15 after 32766 pilots");
    cycle(1'b1, 1, 0, 0, PilotResidualMax, PilotResidualMax, .where("w15 one"));
    expect_values(0, 0, 0, 0, 0, "W = 15 after 32767 pilots");
    cycle(1'b1, 3, 0, 0, beat_max, beat_max, .where("w15 close"));
    expect_values(0, 0, 32770, 64'd4228378640, 64'd4228378640, "W = 15, the largest window");
    for (int i = 0; i < 10923; i++) cycle(1'b1, 3, 0, 0, beat_max, 0, .where("w15 again"));
    expect_values(0, 0, 32769, 64'd4228249608, 0, "W = 15, second window");
  endtask

  // CLEAR wins over a beat in the same cycle, a restart acts after it
  task automatic clear_and_restart();
    clear_all();
    set_window(2);
    cycle(1'b1, 3, 1, 1, 50, 60, .where("before clear"));
    cycle(1'b1, 3, 2, 3, 70, 80, .where("close before clear"));
    expect_values(3, 4, 6, 120, 140, "closed before the CLEAR");
    cycle(1'b1, 3, 0, 0, 1, 2, .where("open before clear"));
    // This beat would close the window
    cycle(1'b1, 3, 2, 4, 10, 20, .clear_now(1'b1), .where("clear with a closing beat"));
    expect_values(0, 0, 0, 0, 0, "CLEAR with a closing beat");
    // The window in progress is empty too, so four fresh pilots are needed
    cycle(1'b1, 3, 0, 0, 3, 3, .where("after clear a"));
    expect_values(0, 0, 0, 0, 0, "three pilots after CLEAR");
    cycle(1'b1, 1, 0, 0, 1, 1, .where("after clear b"));
    expect_values(0, 0, 4, 4, 4, "four pilots after CLEAR");
    cycle(1'b1, 1, 1, 1, 5, 5, .clear_now(1'b1), .where("clear with an open beat"));
    expect_values(0, 0, 0, 0, 0, "CLEAR with a beat");
    cycle(1'b1, 1, 1, 0, 5, 5, .clear_now(1'b1), .restart_now(1'b1), .where("clear and restart"));
    expect_values(0, 0, 0, 0, 0, "CLEAR and restart with a beat");

    // A restart alone empties the window in progress and keeps the closed values and the counters
    cycle(1'b1, 3, 1, 2, 30, 30, .where("r a"));
    cycle(1'b1, 2, 0, 0, 20, 20, .where("r b"));
    expect_values(1, 2, 5, 50, 50, "closed before the restart");
    cycle(1'b1, 3, 0, 0, 9, 9, .where("r c"));
    cycle(1'b0, .restart_now(1'b1), .where("restart"));
    expect_values(1, 2, 5, 50, 50, "restart keeps the closed values");
    cycle(1'b1, 3, 0, 0, 7, 7, .where("r d"));
    expect_values(1, 2, 5, 50, 50, "three fresh pilots after the restart");
    cycle(1'b1, 1, 0, 0, 1, 1, .where("r e"));
    expect_values(1, 2, 4, 8, 8, "window of the pilots after the restart");

    // A restart with a beat that does not close counts the beat, and its pilots leave with the window
    cycle(1'b1, 2, 1, 1, 6, 6, .restart_now(1'b1), .where("restart with a beat"));
    expect_values(2, 3, 4, 8, 8, "restart with an open beat");
    cycle(1'b1, 3, 0, 0, 2, 2, .where("r f"));
    expect_values(2, 3, 4, 8, 8, "three pilots after that restart");
    cycle(1'b1, 1, 0, 0, 2, 2, .where("r g"));
    expect_values(2, 3, 4, 4, 4, "four pilots after that restart");

    // A restart with a closing beat closes the window, and the next one starts empty
    cycle(1'b1, 3, 0, 0, 3, 3, .where("r h"));
    cycle(1'b1, 2, 0, 1, 4, 4, .restart_now(1'b1), .where("restart with a closing beat"));
    expect_values(2, 4, 5, 7, 7, "restart with a closing beat");
    cycle(1'b1, 3, 0, 0, 1, 1, .where("r i"));
    expect_values(2, 4, 5, 7, 7, "window empty after that restart");
  endtask

  // Random beats, window writes, restarts and clears against the reference
  task automatic random_run(int count);
    int judged;
    int w;
    for (int i = 0; i < count; i++) begin
      judged = $urandom_range(0, 3);
      if ($urandom_range(0, 199) == 0) begin
        w = $urandom_range(0, 5);
        set_window(w);
      end
      cycle($urandom_range(0, 3) != 0, judged, $urandom_range(0, judged), $urandom_range(
            0, 2 * judged), judged * $urandom_range(0, PilotResidualMax), judged * $urandom_range(
            0, PilotResidualMax), $urandom_range(0, 499) == 0, $urandom_range(0, 149) == 0,
            "random");
    end
  endtask

  initial begin
    reset_phase();
    saturation();
    window_rule();
    largest_window();
    clear_and_restart();
    random_run(20000);
    // A reset in the middle returns every value to zero
    cycle(1'b1, 3, 3, 6, 9, 9, .where("before reset"));
    rst_n = 1'b0;
    reference_reset();
    #1;
    expect_values(0, 0, 0, 0, 0, "in reset");
    @(posedge clk);
    #1;
    rst_n  = 1'b1;
    window = WindowWidth'(WindowReset);
    cycle(1'b0);
    $display("tb_cpr_monitors: %0d cycles, %0d windows closed, %0d errors", cycles, closes, errors);
    if (closes < 100) fail("too few windows closed");
    if (errors != 0) begin
      $fatal(1, "TEST FAILED tb_cpr_monitors");
    end
    $display("TEST PASSED tb_cpr_monitors");
    $finish;
  end

endmodule
