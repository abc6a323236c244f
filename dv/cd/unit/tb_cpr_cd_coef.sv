// Unit testbench of cpr_cd_coef in both builds, against banks from coef_vectors.py
module tb_cpr_cd_coef;

  timeunit 1ns; timeprecision 1ps;

  logic clk = 1'b0;
  logic [1:0] done;
  int unsigned errors[2];

  always #1.389 clk = ~clk;

  tb_cpr_cd_coef_build #(
      .CFG(cpr_cd_pkg::CPR_CD_CFG_DEFAULT)
  ) u_full (
      .clk_i(clk),
      .done_o(done[0]),
      .errors_o(errors[0])
  );

  tb_cpr_cd_coef_build #(
      .CFG(cpr_cd_pkg::CPR_CD_CFG_LAYOUT)
  ) u_layout (
      .clk_i(clk),
      .done_o(done[1]),
      .errors_o(errors[1])
  );

  initial begin
    wait (done == 2'b11);
    if (errors[0] == 0 && errors[1] == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches in the full build, %0d in the layout build", errors[0],
               errors[1]);
    end
    $finish;
  end

endmodule

// One build's coefficient unit, its reference and its stimulus
module tb_cpr_cd_coef_build #(
    parameter cpr_cd_pkg::cpr_cd_cfg_t CFG = cpr_cd_pkg::CPR_CD_CFG_DEFAULT
) (
    input logic clk_i,
    output logic done_o,
    output int unsigned errors_o
);

  timeunit 1ns; timeprecision 1ps;

  import cpr_cd_pkg::*;

  localparam int unsigned Points = CFG.points;
  localparam int unsigned IndexWidth = $clog2(Points);
  localparam int unsigned BusyCycles = Points + GenerateLatency;
  localparam int unsigned LoadDelay = load_delay(CFG);
  localparam string Build = (Points == 128) ? "full" : "layout";
  localparam int unsigned RandomCycles = 40000;

  typedef cplx_coef_t [Points-1:0] bank_t;

  logic rst_n = 1'b1;
  logic advance = 1'b0;
  settings_t settings;
  logic apply = 1'b0;
  logic generate_start = 1'b0;
  logic coef_write = 1'b0;
  logic [IndexWidth-1:0] coef_index = '0;
  cplx_coef_t coef_wdata = '0;
  logic load = 1'b0;
  bank_t shadow;
  logic busy;
  logic pending;
  logic apply_tag;

  cpr_cd_coef #(
      .CFG(CFG)
  ) dut (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance),
      .settings_i(settings),
      .apply_i(apply),
      .generate_i(generate_start),
      .coef_write_i(coef_write),
      .coef_index_i(coef_index),
      .coef_wdata_i(coef_wdata),
      .load_i(load),
      .shadow_o(shadow),
      .busy_o(busy),
      .pending_o(pending),
      .apply_tag_o(apply_tag)
  );

  // Vectors
  bank_t reset_bank;
  bank_t case_bank[$];
  logic [31:0] case_chirp[$];
  logic [7:0] case_edge[$];

  task automatic load_vectors(input string directory);
    string path;
    string line;
    string word;
    int fd;
    int fields;
    int k;
    int re;
    int im;
    int declared;
    int filled;
    int section;  // -1 none, 0 the reset bank, 1 a generator case
    logic [31:0] chirp;
    int edge_value;
    bank_t bank;
    logic ended;

    path = {directory, "/coef_", Build, ".txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    section = -1;
    filled = 0;
    ended = 1'b0;
    bank = '0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() <= 1 || line[0] == "#") continue;
      if (ended) $fatal(1, "%s: line after the end: %s", path, line);
      fields = $sscanf(line, "%s", word);
      if (fields != 1) $fatal(1, "%s: unparsed line: %s", path, line);
      if (word == "reset" || word == "case" || word == "end") begin
        if (section >= 0 && filled != int'(Points)) begin
          $fatal(1, "%s: a bank with %0d entries", path, filled);
        end
        if (section == 0) reset_bank = bank;
        if (section == 1) case_bank.push_back(bank);
        filled = 0;
        if (word == "reset") begin
          section = 0;
        end else if (word == "case") begin
          fields = $sscanf(line, "case %h %d", chirp, edge_value);
          if (fields != 2) $fatal(1, "%s: unparsed case line: %s", path, line);
          case_chirp.push_back(chirp);
          case_edge.push_back(8'(edge_value));
          section = 1;
        end else begin
          fields = $sscanf(line, "end %d", declared);
          if (fields != 1) $fatal(1, "%s: unparsed end line: %s", path, line);
          if (declared != case_bank.size()) begin
            $fatal(1, "%s: %0d cases read, %0d declared", path, case_bank.size(), declared);
          end
          ended = 1'b1;
        end
      end else begin
        fields = $sscanf(line, "%d %d %d", k, re, im);
        if (fields != 3 || section < 0 || k != filled || k >= int'(Points)) begin
          $fatal(1, "%s: unparsed bank line: %s", path, line);
        end
        if (re < -CoefLimit || re > CoefLimit || im < -CoefLimit || im > CoefLimit) begin
          $fatal(1, "%s: coefficient outside the range: %s", path, line);
        end
        bank[k].re = coef_t'(re);
        bank[k].im = coef_t'(im);
        filled++;
      end
    end
    $fclose(fd);
    if (!ended) $fatal(1, "%s: no end line", path);
    if (case_bank.size() == 0) $fatal(1, "%s: no generator cases", path);
  endtask

  // Reference
  bank_t bank_q;
  bank_t target_q;
  int unsigned busy_left;
  logic pending_q;
  logic waiting_q;
  int unsigned flight;  // advancing cycles of the tagged slot so far, 0 without one
  int unsigned target_case;

  int unsigned errors = 0;
  int unsigned generations = 0;
  int unsigned applies = 0;
  int unsigned tags = 0;
  int unsigned tags_waited = 0;
  int unsigned loads = 0;
  int unsigned writes = 0;
  int unsigned resets_busy = 0;
  int unsigned resets_pending = 0;
  int unsigned mixed_entries = 0;

  assign errors_o = errors;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("%0t %s: %s", $time, Build, message);
  endtask

  task automatic model_reset();
    bank_q = reset_bank;
    target_q = reset_bank;
    busy_left = 0;
    pending_q = 1'b0;
    waiting_q = 1'b0;
    flight = 0;
  endtask

  always @(posedge clk_i) begin
    logic tag;
    int unsigned mixed;
    if (!rst_n) begin
      if (busy !== 1'b0 || pending !== 1'b0 || apply_tag !== 1'b0) fail("outputs in reset");
      if (shadow !== reset_bank) fail("shadow bank in reset");
      model_reset();
    end else begin
      tag = advance && (apply || waiting_q);

      // Compare
      if (busy !== (busy_left != 0)) fail($sformatf("BUSY %b, expected %b", busy, busy_left != 0));
      if (pending !== pending_q) fail($sformatf("PENDING %b, expected %b", pending, pending_q));
      if (apply_tag !== tag) fail($sformatf("tag %b, expected %b", apply_tag, tag));
      if (busy_left != 0) begin
        mixed = 0;
        for (int unsigned k = 0; k < Points; k++) begin
          if (shadow[k] !== bank_q[k] && shadow[k] !== target_q[k]) begin
            fail($sformatf(
                 "bin %0d during generation holds %h, neither %h nor %h",
                 k,
                 shadow[k],
                 bank_q[k],
                 target_q[k]
                 ));
          end
          mixed += int'(bank_q[k] != target_q[k] && shadow[k] === target_q[k]);
        end
        if (mixed != 0 && busy_left > 1) mixed_entries++;
      end else begin
        for (int unsigned k = 0; k < Points; k++) begin
          if (shadow[k] !== bank_q[k]) begin
            fail($sformatf("bin %0d holds %h, expected %h", k, shadow[k], bank_q[k]));
          end
        end
      end

      // Step
      tags += int'(tag);
      tags_waited += int'(tag && !apply);
      if (load) begin
        pending_q = 1'b0;
        flight = 0;
        loads++;
      end else if (tag) begin
        flight = 1;
      end else if (flight != 0 && advance) begin
        flight++;
      end
      if (apply) begin
        pending_q = 1'b1;
        applies++;
      end
      waiting_q = (waiting_q || apply) && !advance;
      if (busy_left != 0) begin
        busy_left--;
        if (busy_left == 0) begin
          bank_q = target_q;
          generations++;
        end
      end
      if (generate_start) begin
        busy_left = BusyCycles;
        target_q  = case_bank[target_case];
      end
      if (coef_write) begin
        bank_q[coef_index] = coef_wdata;
        writes++;
      end
    end
  end

  // Stimulus
  int unsigned advance_percent = 100;

  function automatic settings_t random_settings();
    settings_t value;
    value.chirp = $urandom();
    value.band_edge = 8'($urandom());
    value.power_log = 4'($urandom());
    return value;
  endfunction

  function automatic logic idle();
    return busy_left == 0 && !pending_q;
  endfunction

  // Inputs of one cycle, then the next falling edge. The load follows the tagged slot as the multiply
  // unit's would, in its load_delay-th advancing cycle.
  task automatic cycle(input logic apply_value, input logic generate_value,
                       input logic write_value);
    advance = ($urandom % 100) < advance_percent;
    settings = random_settings();
    apply = apply_value;
    generate_start = generate_value;
    coef_write = write_value;
    coef_index = IndexWidth'($urandom());
    coef_wdata.re = coef_t'(int'($urandom % (2 * CoefLimit + 1)) - CoefLimit);
    coef_wdata.im = coef_t'(int'($urandom % (2 * CoefLimit + 1)) - CoefLimit);
    load = rst_n && flight != 0 && advance && flight + 1 == LoadDelay;
    @(negedge clk_i);
  endtask

  task automatic idle_cycles(input int unsigned count);
    repeat (count) cycle(1'b0, 1'b0, 1'b0);
  endtask

  // GENERATE of one vector case, with the case's settings in the command's cycle only
  task automatic start_generation(input int unsigned index);
    target_case = index;
    advance = ($urandom % 100) < advance_percent;
    settings = random_settings();
    settings.chirp = case_chirp[index];
    settings.band_edge = case_edge[index];
    apply = 1'b0;
    generate_start = 1'b1;
    coef_write = 1'b0;
    load = rst_n && flight != 0 && advance && flight + 1 == LoadDelay;
    @(negedge clk_i);
    generate_start = 1'b0;
  endtask

  task automatic wait_idle();
    while (!idle()) cycle(1'b0, 1'b0, 1'b0);
  endtask

  task automatic do_apply();
    wait_idle();
    cycle(1'b1, 1'b0, 1'b0);
  endtask

  task automatic do_reset(input int unsigned cycles);
    rst_n = 1'b0;
    apply = 1'b0;
    generate_start = 1'b0;
    coef_write = 1'b0;
    load = 1'b0;
    repeat (cycles) @(negedge clk_i);
    rst_n = 1'b1;
  endtask

  initial begin
    string directory;
    int unsigned seed;
    int unsigned cases;

    done_o = 1'b0;
    if (!$value$plusargs("vectors=%s", directory)) $fatal(1, "+vectors=DIR is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed + Points));
    load_vectors(directory);
    cases = case_bank.size();
    settings = settings_reset(CFG);
    model_reset();

    // Reset, then a GENERATE in the first cycle after it
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;
    start_generation(0);
    wait_idle();

    // Each vector case, with the pipeline advancing always, sometimes or seldom, an APPLY or direct
    // writes between some of them and a GENERATE in the cycle after BUSY falls in others
    for (int unsigned index = 0; index < cases; index++) begin
      advance_percent = (index % 3 == 0) ? 100 : (index % 3 == 1) ? 60 : 15;
      wait_idle();
      if (index % 4 != 3) idle_cycles($urandom % 3);
      start_generation(index);
      if (index % 5 == 1) begin
        wait_idle();
        do_apply();
      end
      if (index % 7 == 2) begin
        wait_idle();
        repeat (1 + $urandom % 6) cycle(1'b0, 1'b0, 1'b1);
      end
    end
    wait_idle();

    // The tag with the slot advancing in the APPLY's cycle, and after 1 to 6 stopped cycles
    for (int unsigned stopped = 0; stopped <= 6; stopped++) begin
      advance_percent = 100;
      wait_idle();
      advance_percent = 0;
      cycle(1'b1, 1'b0, 1'b0);
      repeat (stopped) cycle(1'b0, 1'b0, 1'b0);
      advance_percent = 100;
      repeat (2 * LoadDelay) cycle(1'b0, 1'b0, 1'b0);
      if (stopped == 0) begin
        advance_percent = 100;
        cycle(1'b1, 1'b0, 1'b0);
        repeat (2 * LoadDelay) cycle(1'b0, 1'b0, 1'b0);
      end
    end

    // Direct writes of all bins, then an APPLY
    advance_percent = 50;
    wait_idle();
    for (int unsigned k = 0; k < Points; k++) begin
      apply = 1'b0;
      generate_start = 1'b0;
      coef_write = 1'b1;
      coef_index = IndexWidth'(k);
      coef_wdata.re = coef_t'((k % 2 == 0) ? CoefLimit : -CoefLimit);
      coef_wdata.im = coef_t'(int'($urandom % (2 * CoefLimit + 1)) - CoefLimit);
      advance = 1'($urandom);
      load = 1'b0;
      @(negedge clk_i);
    end
    coef_write = 1'b0;
    do_apply();
    wait_idle();

    // Reset in each cycle of a generation, and while an APPLY waits or is pending
    advance_percent = 80;
    for (int unsigned offset = 0; offset <= BusyCycles + 1; offset++) begin
      wait_idle();
      start_generation($urandom % cases);
      idle_cycles(offset);
      resets_busy += int'(busy_left != 0);
      do_reset(1 + $urandom % 2);
      if (offset % 4 == 0) start_generation($urandom % cases);
    end
    for (int unsigned offset = 0; offset < LoadDelay + 2; offset++) begin
      wait_idle();
      advance_percent = (offset % 2 == 0) ? 100 : 0;
      cycle(1'b1, 1'b0, 1'b0);
      advance_percent = 50;
      idle_cycles(offset);
      resets_pending += int'(pending_q);
      do_reset(1);
      advance_percent = 100;
      cycle(1'b1, 1'b0, 1'b0);
    end
    wait_idle();

    // Random traffic
    for (int unsigned count = 0; count < RandomCycles; count++) begin
      int unsigned pick;
      if (count % 2000 == 0) advance_percent = $urandom % 101;
      pick = $urandom % 100;
      if (pick < 2 && count > 100 && count % 997 < 200) begin
        do_reset(1 + $urandom % 3);
      end else if (pick < 4 && idle()) begin
        start_generation($urandom % cases);
      end else if (pick < 10 && idle()) begin
        cycle(1'b1, 1'b0, 1'b0);
      end else if (pick < 30 && idle()) begin
        cycle(1'b0, 1'b0, 1'b1);
      end else begin
        cycle(1'b0, 1'b0, 1'b0);
      end
    end
    advance_percent = 100;
    wait_idle();
    idle_cycles(4);

    $display("%s: %0d generations, %0d APPLY, %0d tags (%0d after a wait), %0d loads, %0d writes",
             Build, generations, applies, tags, tags_waited, loads, writes);
    $display(
        "%s: resets during BUSY %0d, during PENDING %0d, cycles with a partly written bank %0d",
        Build, resets_busy, resets_pending, mixed_entries);
    if (generations < cases || tags_waited < 20 || loads < 50 || writes < 1000 ||
        resets_busy < BusyCycles || resets_pending < LoadDelay || mixed_entries < 100) begin
      fail("too little traffic of some kind");
    end
    done_o = 1'b1;
  end

endmodule
