// Unit testbench of cpr_ingress against a per-symbol model
`include "cpr_typedef.svh"

module tb_cpr_ingress #(
    parameter int unsigned Lanes = 48,
    parameter int unsigned Seed = 1,
    parameter int unsigned RandomCycles = 20000
);

  import cpr_pkg::*;

  localparam cpr_cfg_t Cfg = '{
      lanes: Lanes,
      d_max: (Lanes > 16) ? 16 : Lanes - 1,
      gap_slack: 2,
      k_delay: 18
  };
  localparam int unsigned Slots = pilot_slots(Lanes);
  localparam int unsigned GapSlack = 2;

  `CPR_TYPEDEF_IN_BEAT(in_beat_t, Lanes)
  `CPR_TYPEDEF_INFO(info_t, Lanes)

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic advance = 1'b0;
  logic in_valid = 1'b0;
  logic in_ready;
  in_beat_t in_beat = '0;
  settings_t settings = SettingsReset;
  logic apply_request = 1'b0;
  logic apply_tagged;
  logic restart_request = 1'b0;
  logic restart_tagged;
  logic sync;
  info_t info;
  cplx8_t [Lanes-1:0] x_out;
  cplx8_t [Lanes-1:0] y_out;

  int errors = 0;
  int beats = 0;
  int tags = 0;
  int restarts = 0;
  int three_pilot_beats = 0;
  // Cycles until the emulated register file takes another APPLY
  int apply_busy = 0;

  // Model state, one symbol at a time
  bit m_synced;
  int m_offset;
  int m_spacing;
  pilot_entry_t m_table[PilotTableDepth];
  bit m_est_pending;
  int m_idle;
  bit m_first;

  cpr_ingress #(
      .CFG(Cfg),
      .in_beat_t(in_beat_t),
      .info_t(info_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .advance_i(advance),
      .in_valid_i(in_valid),
      .in_ready_o(in_ready),
      .in_beat_i(in_beat),
      .settings_i(settings),
      .apply_request_i(apply_request),
      .apply_tagged_o(apply_tagged),
      .restart_request_i(restart_request),
      .restart_tagged_o(restart_tagged),
      .sync_o(sync),
      .info_o(info),
      .x_o(x_out),
      .y_o(y_out)
  );

  always #5 clk = ~clk;

  // Test tables
  function automatic pilot_entry_t entry_a(int j);
    return pilot_entry_t'(j % 16);
  endfunction

  function automatic pilot_entry_t entry_b(int j);
    return pilot_entry_t'(15 - (j % 16));
  endfunction

  function automatic settings_t make_settings(bit spacing_64, bit table_b);
    settings_t s;
    s = SettingsReset;
    s.pilot_spacing_64 = spacing_64;
    for (int i = 0; i < PilotTableDepth; i++) begin
      s.pilot_table[i] = table_b ? entry_b(i) : entry_a(i);
    end
    return s;
  endfunction

  task automatic fail(string what);
    errors++;
    $display("%0t ERROR %s", $time, what);
  endtask

  task automatic model_reset();
    m_synced  = 0;
    m_offset  = 0;
    m_spacing = 32;
    foreach (m_table[i]) m_table[i] = '0;
    m_est_pending = 0;
    m_idle = 0;
    m_first = 1;
  endtask

  function automatic in_beat_t random_beat(int frame_a, int frame_b);
    in_beat_t b;
    for (int k = 0; k < Lanes; k++) begin
      b.x[k] = cplx8_t'($urandom);
      b.y[k] = cplx8_t'($urandom);
    end
    b.frame_start = '0;
    if (frame_a >= 0) b.frame_start[frame_a] = 1'b1;
    if (frame_b >= 0) b.frame_start[frame_b] = 1'b1;
    return b;
  endfunction

  // One clock cycle with the model beside it
  task automatic step(bit valid, bit adv, in_beat_t beat);
    bit accept;
    bit exp_restart;
    bit synced_before;
    bit exp_tag;
    bit exp_est;
    bit exp_near;
    int f;
    int offset;
    int spacing;
    pilot_entry_t table_now[PilotTableDepth];
    bit synced_now;
    logic [Lanes-1:0] exp_mask;
    pilot_slot_t exp_slot[Slots];
    int count;
    info_t held;

    in_valid = valid;
    advance  = adv;
    in_beat  = beat;
    #1;
    held   = info;
    accept = valid && adv;
    if (in_ready !== adv) fail("in_ready differs from advance");

    f = -1;
    for (int k = Lanes - 1; k >= 0; k--) if (beat.frame_start[k]) f = k;
    // A restarted beat sees an unsynchronized engine
    exp_restart = accept && restart_request;
    synced_before = m_synced && !exp_restart;
    exp_tag = accept && apply_request && (!synced_before || f >= 0);
    exp_est = accept && ((exp_tag && (!synced_before || f == 0)) || m_est_pending);
    exp_near = !m_first && m_idle <= GapSlack;
    if (apply_tagged !== exp_tag)
      fail($sformatf("apply_tagged %0b, expected %0b", apply_tagged, exp_tag));
    if (restart_tagged !== exp_restart)
      fail($sformatf("restart_tagged %0b, expected %0b", restart_tagged, exp_restart));

    // Walk the beat symbol by symbol
    offset = m_offset;
    spacing = m_spacing;
    table_now = m_table;
    synced_now = synced_before;
    if (exp_tag && !synced_before) begin
      spacing = settings.pilot_spacing_64 ? 64 : 32;
      foreach (table_now[i]) table_now[i] = settings.pilot_table[i];
    end
    exp_mask = '0;
    foreach (exp_slot[s]) exp_slot[s] = '0;
    count = 0;
    for (int k = 0; k < Lanes; k++) begin
      if (k == f) begin
        offset = 0;
        synced_now = 1;
        if (exp_tag) begin
          spacing = settings.pilot_spacing_64 ? 64 : 32;
          foreach (table_now[i]) table_now[i] = settings.pilot_table[i];
        end
      end
      if (synced_now && offset % spacing == 0) begin
        exp_mask[k] = 1'b1;
        if (count < Slots) begin
          exp_slot[count].valid = 1'b1;
          exp_slot[count].lane = lane_t'(k);
          exp_slot[count].value_x = table_now[(offset/spacing)%PilotTableDepth].x;
          exp_slot[count].value_y = table_now[(offset/spacing)%PilotTableDepth].y;
        end
        count++;
      end
      offset++;
    end
    if (accept && count > Slots) fail($sformatf("model beat has %0d pilots", count));

    @(posedge clk);
    #1;

    // Registered outputs
    if (!adv) begin
      if (info !== held) fail("info changed without advance");
    end else if (!accept) begin
      if (info.valid !== 1'b0) fail("bubble marked valid");
    end else begin
      beats++;
      if (count == 3) three_pilot_beats++;
      if (exp_tag) tags++;
      if (exp_restart) restarts++;
      if (info.restart !== exp_restart)
        fail($sformatf("restart %0b, expected %0b", info.restart, exp_restart));
      if (info.valid !== 1'b1) fail("accepted beat not valid");
      if (info.near_tag !== exp_near)
        fail($sformatf("near %0b, expected %0b", info.near_tag, exp_near));
      if (info.sync !== synced_now)
        fail($sformatf("sync %0b, expected %0b", info.sync, synced_now));
      if (info.sym_switch !== exp_tag) fail("sym_switch");
      if (exp_tag && info.sym_switch_lane !== lane_t'(synced_before ? f : 0)) begin
        fail($sformatf("sym_switch_lane %0d", info.sym_switch_lane));
      end
      if (info.est_switch !== exp_est)
        fail($sformatf("est_switch %0b, expected %0b", info.est_switch, exp_est));
      if (info.frame_start !== beat.frame_start) fail("frame_start");
      if (info.pilot_mask !== exp_mask)
        fail($sformatf("pilot_mask %h, expected %h", info.pilot_mask, exp_mask));
      for (int s = 0; s < Slots; s++) begin
        if (info.slot[s] !== exp_slot[s]) begin
          fail($sformatf("slot %0d is %p, expected %p", s, info.slot[s], exp_slot[s]));
        end
      end
      if (x_out !== beat.x || y_out !== beat.y) fail("symbols");
    end

    // Model update
    if (accept) begin
      m_offset = offset;
      m_spacing = spacing;
      m_table = table_now;
      m_est_pending = exp_tag && synced_before && f > 0;
      m_synced = synced_now;
      m_idle = 0;
      m_first = 0;
    end else if (!valid) begin
      m_idle++;
    end
    if (apply_busy > 0) apply_busy--;
    if (exp_tag) begin
      apply_request = 1'b0;
      apply_busy = 2 * Latency;
    end
    if (exp_restart) restart_request = 1'b0;
  endtask

  task automatic beat_step(int frame_a = -1, int frame_b = -1);
    step(1'b1, 1'b1, random_beat(frame_a, frame_b));
  endtask

  task automatic idle_step(int cycles = 1);
    repeat (cycles) step(1'b0, 1'b1, random_beat(-1, -1));
  endtask

  // Hand-written pilot expectations, at most three pilots
  task automatic expect_pilots(int lane0 = -1, pilot_entry_t value0 = '0, int lane1 = -1,
                               pilot_entry_t value1 = '0, int lane2 = -1,
                               pilot_entry_t value2 = '0);
    int lanes[3];
    pilot_entry_t values[3];
    logic [Lanes-1:0] mask;
    lanes  = '{lane0, lane1, lane2};
    values = '{value0, value1, value2};
    mask   = '0;
    for (int i = 0; i < 3; i++) begin
      if (lanes[i] >= 0) mask[lanes[i]] = 1'b1;
    end
    if (info.pilot_mask !== mask)
      fail($sformatf("directed mask %h, expected %h", info.pilot_mask, mask));
    for (int s = 0; s < Slots; s++) begin
      if (s < 3 && lanes[s] >= 0) begin
        if (!info.slot[s].valid || info.slot[s].lane != lane_t'(lanes[s]) ||
            {info.slot[s].value_y, info.slot[s].value_x} != values[s]) begin
          fail($sformatf(
               "directed slot %0d is %p, expected lane %0d value %h",
               s,
               info.slot[s],
               lanes[s],
               values[s]
               ));
        end
      end else if (info.slot[s] !== '0) begin
        fail($sformatf("directed slot %0d should be empty, is %p", s, info.slot[s]));
      end
    end
  endtask

  task automatic expect_tags(bit sym_switch, int lane, bit est_switch);
    if (info.sym_switch !== sym_switch || (sym_switch && info.sym_switch_lane != lane_t'(lane)) ||
        info.est_switch !== est_switch) begin
      fail($sformatf(
           "directed tags %0b/%0d/%0b, expected %0b/%0d/%0b",
           info.sym_switch,
           info.sym_switch_lane,
           info.est_switch,
           sym_switch,
           lane,
           est_switch
           ));
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    advance = 1'b0;
    in_valid = 1'b1;
    apply_request = 1'b0;
    restart_request = 1'b0;
    repeat (3) begin
      @(posedge clk);
      #1;
      if (in_ready !== 1'b0) fail("ready in reset");
      if (info.valid !== 1'b0) fail("valid in reset");
    end
    model_reset();
    rst_n = 1'b1;
  endtask

  task automatic directed_full();
    // No pilots while unsynchronized, and the first beat is never near
    beat_step();
    if (info.near_tag !== 1'b0 || info.sync !== 1'b0) fail("first beat near or synced");
    expect_pilots();
    beat_step();
    if (info.near_tag !== 1'b1) fail("back-to-back beat not near");

    // APPLY while unsynchronized tags the next beat at lane 0
    settings = make_settings(1'b0, 1'b0);
    apply_request = 1'b1;
    beat_step();
    expect_tags(1'b1, 0, 1'b1);
    expect_pilots();
    if (info.sync !== 1'b0) fail("synced without frame start");

    // P = 32 from a frame start at lane 0
    beat_step(0);
    expect_pilots(0, entry_a(0), 32, entry_a(1));
    expect_tags(1'b0, 0, 1'b0);
    if (info.sync !== 1'b1 || sync !== 1'b1) fail("not synced after frame start");
    beat_step();
    expect_pilots(16, entry_a(2));

    // Resynchronization at lane 8 keeps the old pilot at lane 0
    beat_step(8);
    expect_pilots(0, entry_a(3), 8, entry_a(0), 40, entry_a(1));
    beat_step();
    expect_pilots(24, entry_a(2));

    // Two frame starts, of which only lane 10 acts
    beat_step(10, 30);
    expect_pilots(8, entry_a(3), 10, entry_a(0), 42, entry_a(1));
    beat_step();
    expect_pilots(26, entry_a(2));

    // APPLY while synchronized waits for the frame start at lane 30
    settings = make_settings(1'b1, 1'b1);
    apply_request = 1'b1;
    beat_step();
    expect_pilots(10, entry_a(3), 42, entry_a(4));
    expect_tags(1'b0, 0, 1'b0);
    idle_step(3);
    beat_step(30);
    expect_tags(1'b1, 30, 1'b0);
    expect_pilots(26, entry_a(5), 30, entry_b(0));
    if (info.near_tag !== 1'b0) fail("beat after three idle cycles near");

    // A stalled cycle with valid high is not idle, and the estimator switch follows
    step(1'b1, 1'b0, random_beat(-1, -1));
    beat_step();
    expect_tags(1'b0, 0, 1'b1);
    expect_pilots(46, entry_b(1));
    if (info.near_tag !== 1'b1) fail("beat after a stall not near");
    beat_step();
    expect_pilots();
    idle_step(2);
    beat_step();
    expect_pilots(14, entry_b(2));
    expect_tags(1'b0, 0, 1'b0);
    if (info.near_tag !== 1'b1) fail("beat after two idle cycles not near");

    // P = 64 from lane 5
    beat_step(5);
    expect_pilots(5, entry_b(0));
    beat_step();
    expect_pilots(21, entry_b(1));
    beat_step();
    expect_pilots(37, entry_b(2));
    beat_step();
    expect_pilots();
    beat_step();
    expect_pilots(5, entry_b(3));

    // APPLY at a frame start in lane 0 switches both groups in that beat
    settings = make_settings(1'b0, 1'b0);
    apply_request = 1'b1;
    beat_step(0);
    expect_tags(1'b1, 0, 1'b1);
    expect_pilots(0, entry_a(0), 32, entry_a(1));
    beat_step();
    expect_tags(1'b0, 0, 1'b0);
  endtask

  task automatic directed_layout();
    beat_step();
    expect_pilots();

    settings = make_settings(1'b0, 1'b0);
    apply_request = 1'b1;
    beat_step();
    expect_tags(1'b1, 0, 1'b1);

    // P = 32 over 12-lane beats
    beat_step(0);
    expect_pilots(0, entry_a(0));
    beat_step();
    expect_pilots();
    beat_step();
    expect_pilots(8, entry_a(1));
    beat_step();
    beat_step();
    expect_pilots();

    // Resynchronization at lane 6 behind the old pilot at lane 4
    beat_step(6);
    expect_pilots(4, entry_a(2), 6, entry_a(0));
    beat_step();
    beat_step();
    expect_pilots();
    beat_step();
    expect_pilots(2, entry_a(1));

    // Two frame starts
    beat_step(9, 11);
    expect_pilots(9, entry_a(0));

    // APPLY while synchronized with the frame start at lane 3
    settings = make_settings(1'b1, 1'b1);
    apply_request = 1'b1;
    beat_step();
    expect_tags(1'b0, 0, 1'b0);
    beat_step(3);
    expect_tags(1'b1, 3, 1'b0);
    expect_pilots(3, entry_b(0));
    idle_step(1);
    beat_step();
    expect_tags(1'b0, 0, 1'b1);
    for (int m = 0; m < 3; m++) beat_step();
    expect_pilots();
    beat_step();
    expect_pilots(7, entry_b(1));
  endtask

  task automatic expect_restart(bit restart, bit synced);
    if (info.restart !== restart || info.sync !== synced || sync !== synced) begin
      fail($sformatf(
           "directed restart %0b sync %0b/%0b, expected %0b sync %0b",
           info.restart,
           info.sync,
           sync,
           restart,
           synced
           ));
    end
  endtask

  // Restarts, from reset on, lane numbers for 48 lanes
  task automatic directed_restart_full();
    do_reset();

    // The first beat after reset takes the restart
    restart_request = 1'b1;
    beat_step();
    expect_restart(1'b1, 1'b0);
    expect_pilots();
    beat_step();
    expect_restart(1'b0, 1'b0);

    settings = make_settings(1'b0, 1'b0);
    apply_request = 1'b1;
    beat_step();
    expect_tags(1'b1, 0, 1'b1);
    beat_step(0);
    expect_pilots(0, entry_a(0), 32, entry_a(1));
    beat_step();
    expect_pilots(16, entry_a(2));

    // Held over bubbles and a stall, then the old pilots at 0 and 32 are dropped
    restart_request = 1'b1;
    idle_step(2);
    step(1'b1, 1'b0, random_beat(-1, -1));
    beat_step();
    expect_restart(1'b1, 1'b0);
    expect_pilots();
    if (info.near_tag !== 1'b1) fail("restart beat after two idle cycles and a stall not near");
    beat_step();
    expect_restart(1'b0, 1'b0);
    expect_pilots();

    // A frame start in the restarted beat synchronizes again from its own lane
    beat_step(0);
    expect_pilots(0, entry_a(0), 32, entry_a(1));
    beat_step();
    expect_pilots(16, entry_a(2));
    restart_request = 1'b1;
    beat_step(10);
    expect_restart(1'b1, 1'b1);
    expect_pilots(10, entry_a(0), 42, entry_a(1));
    beat_step();
    expect_pilots(26, entry_a(2));

    // A pending APPLY takes the restarted beat at lane 0, for both groups
    settings = make_settings(1'b1, 1'b1);
    apply_request = 1'b1;
    beat_step();
    expect_tags(1'b0, 0, 1'b0);
    expect_pilots(10, entry_a(3), 42, entry_a(4));
    restart_request = 1'b1;
    beat_step();
    expect_restart(1'b1, 1'b0);
    expect_tags(1'b1, 0, 1'b1);
    expect_pilots();

    // APPLY, RESTART and a frame start at lane 20 in one beat
    settings = make_settings(1'b0, 1'b0);
    apply_request = 1'b1;
    restart_request = 1'b1;
    beat_step(20);
    expect_restart(1'b1, 1'b1);
    expect_tags(1'b1, 0, 1'b1);
    expect_pilots(20, entry_a(0));
    beat_step();
    expect_pilots(4, entry_a(1), 36, entry_a(2));

    // The estimator switch behind a tag at lane 30 still lands on the restarted beat after it
    settings = make_settings(1'b1, 1'b1);
    apply_request = 1'b1;
    beat_step(30);
    expect_tags(1'b1, 30, 1'b0);
    expect_pilots(20, entry_a(3), 30, entry_b(0));
    restart_request = 1'b1;
    beat_step();
    expect_restart(1'b1, 1'b0);
    expect_tags(1'b0, 0, 1'b1);
    expect_pilots();
    beat_step();
    expect_restart(1'b0, 1'b0);
    expect_tags(1'b0, 0, 1'b0);
  endtask

  task automatic directed_restart_layout();
    do_reset();
    restart_request = 1'b1;
    beat_step();
    expect_restart(1'b1, 1'b0);

    settings = make_settings(1'b0, 1'b0);
    apply_request = 1'b1;
    beat_step();
    expect_tags(1'b1, 0, 1'b1);
    beat_step(0);
    expect_pilots(0, entry_a(0));
    beat_step();
    beat_step();
    expect_pilots(8, entry_a(1));

    // The old pilot at lane 4 is dropped, the new count starts at lane 6
    beat_step();
    beat_step();
    expect_pilots();
    restart_request = 1'b1;
    beat_step(6);
    expect_restart(1'b1, 1'b1);
    expect_pilots(6, entry_a(0));

    // Pending APPLY with the restart
    settings = make_settings(1'b1, 1'b1);
    apply_request = 1'b1;
    beat_step();
    expect_tags(1'b0, 0, 1'b0);
    restart_request = 1'b1;
    idle_step(4);
    beat_step();
    expect_restart(1'b1, 1'b0);
    expect_tags(1'b1, 0, 1'b1);
    expect_pilots();
  endtask

  // Random stream with rare frame starts, applies and restarts
  task automatic random_run(int cycles);
    for (int c = 0; c < cycles; c++) begin
      int frame_a;
      int frame_b;
      bit valid;
      bit adv;
      frame_a = -1;
      frame_b = -1;
      if ($urandom_range(60) == 0) frame_a = $urandom_range(Lanes - 1);
      if (frame_a >= 0 && $urandom_range(4) == 0) frame_b = $urandom_range(Lanes - 1);
      valid = $urandom_range(9) != 0;
      adv   = $urandom_range(7) != 0;
      if (!apply_request && apply_busy == 0 && $urandom_range(150) == 0) begin
        settings = make_settings(1'($urandom), 1'($urandom));
        for (int i = 0; i < PilotTableDepth; i++)
        settings.pilot_table[i] = pilot_entry_t'($urandom);
        apply_request = 1'b1;
      end
      if (!restart_request && $urandom_range(120) == 0) restart_request = 1'b1;
      step(valid, adv, random_beat(frame_a, frame_b));
    end
  endtask

  initial begin
    void'($urandom(Seed));
    model_reset();
    #1 rst_n = 1'b0;
    do_reset();
    if (Lanes == 48) begin
      directed_full();
    end else begin
      directed_layout();
    end
    if (Lanes == 48) begin
      directed_restart_full();
    end else begin
      directed_restart_layout();
    end
    random_run(RandomCycles);

    // Reset in the middle of a stream
    do_reset();
    step(1'b1, 1'b1, random_beat(-1, -1));
    if (info.sync !== 1'b0 || sync !== 1'b0) fail("synced after reset");
    random_run(RandomCycles / 4);

    $display(
        "tb_cpr_ingress lanes %0d: %0d beats, %0d tags, %0d restarts, %0d beats with three pilots, %0d errors",
        Lanes, beats, tags, restarts, three_pilot_beats, errors);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED tb_cpr_ingress");
    end
    $display("TEST PASSED tb_cpr_ingress");
    $finish;
  end

endmodule
