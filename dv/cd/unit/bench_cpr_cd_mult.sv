// One build of the cpr_cd_mult testbench, against banks, slots and products from mult_vectors.py
module bench_cpr_cd_mult #(
    parameter cpr_cd_pkg::cpr_cd_cfg_t CFG = cpr_cd_pkg::CPR_CD_CFG_DEFAULT,
    parameter string Build = "full"
) (
    output logic        done_o,
    output int unsigned errors_o
);

  import cpr_cd_pkg::*;

  localparam int unsigned Points = CFG.points;
  localparam int unsigned SpecWidth = fft_out_width(Points, 1'b0);
  localparam int unsigned ProductWidth = fft_width(Points, 1'b1, 0);
  localparam int unsigned MaxBanks = 16;
  localparam int unsigned WatchdogCycles = 500;
  localparam int unsigned DrainCycles = 8;

  typedef logic [Points-1:0][2*SpecWidth-1:0] spec_t;
  typedef logic [Points-1:0][2*ProductWidth-1:0] product_t;
  typedef cplx_coef_t [Points-1:0] bank_t;

  typedef enum int {
    KindBubble = 0,
    KindBeat   = 1,
    KindReset  = 2
  } kind_e;

  typedef struct {
    kind_e    kind;
    logic     apply;
    int       load_bank;
    int       bank;
    spec_t    spec_x;
    spec_t    spec_y;
    product_t product_x;
    product_t product_y;
  } slot_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic stall_q;
  logic stall_request = 1'b0;
  logic advance;

  info_t info_in = '0;
  spec_t spec_x_in;
  spec_t spec_y_in;
  bank_t shadow;
  info_t info_out;
  product_t product_x;
  product_t product_y;
  bank_t active;
  logic load;

  always #1.389 clk = ~clk;

  cpr_cd_mult #(
      .CFG(CFG)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .advance_i(advance),
      .info_i(info_in),
      .spec_x_i(spec_x_in),
      .spec_y_i(spec_y_in),
      .shadow_i(shadow),
      .info_o(info_out),
      .product_x_o(product_x),
      .product_y_o(product_y),
      .active_o(active),
      .load_o(load)
  );

  // Stall register, as the top builds it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 1'b1;
    end else begin
      stall_q <= stall_request;
    end
  end

  assign advance = !stall_q;

  // Vectors
  bank_t banks[MaxBanks];
  int unsigned bank_count = 0;
  slot_t slots[$];

  task automatic load_vectors(input string directory);
    int fd;
    int fields;
    string name;
    bank_t bank;
    slot_t slot;
    int kind;
    int apply;

    name = {directory, "/", Build, "_banks.hex"};
    fd   = $fopen(name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%h\n", bank);
      if (fields == 1) begin
        if (bank_count == MaxBanks) $fatal(1, "too many banks in %s", name);
        banks[bank_count++] = bank;
      end else if (fields > 0 || !$feof(fd)) begin
        $fatal(1, "unparsed line %0d of %s", bank_count + 1, name);
      end
    end
    $fclose(fd);

    name = {directory, "/", Build, "_slots.hex"};
    fd   = $fopen(name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(
          fd,
          "%d %d %d %d %h %h %h %h\n",
          kind,
          apply,
          slot.load_bank,
          slot.bank,
          slot.spec_x,
          slot.spec_y,
          slot.product_x,
          slot.product_y
      );
      if (fields == 8 && kind inside {[0 : 2]} && apply inside {[0 : 1]} &&
          slot.load_bank < int'(bank_count) && slot.bank < int'(bank_count)) begin
        slot.kind  = kind_e'(kind);
        slot.apply = apply[0];
        slots.push_back(slot);
      end else if (fields > 0 || !$feof(fd)) begin
        $fatal(1, "unparsed line %0d of %s", slots.size() + 1, name);
      end
    end
    $fclose(fd);

    if (bank_count < 3 || slots.size() == 0) $fatal(1, "too few banks or slots for %s", Build);
  endtask

  // Reference: slot index per stage, -1 for none, and the bank that should be active
  int stage_first = -1;
  int stage_second = -1;
  int next_slot = 0;
  int presented = -1;
  int active_bank = 0;
  logic checking = 1'b0;

  int unsigned errors = 0;
  logic done = 1'b0;

  assign done_o   = done;
  assign errors_o = errors;

  int unsigned cycles = 0;
  int unsigned stalls = 0;
  int unsigned checks = 0;
  int unsigned loads = 0;
  int unsigned loads_on_bubble = 0;
  int unsigned loads_after_stall = 0;
  int unsigned loads_before_stall = 0;
  int unsigned loads_back_to_back = 0;
  int unsigned loads_near_bubble = 0;
  int unsigned resets = 0;
  int unsigned resets_after_tag = 0;
  logic previous_advance = 1'b0;
  logic previous_load = 1'b0;
  logic previous_bubble = 1'b0;

  task automatic report(input string message);
    errors++;
    if (errors <= 20) $display("%0t: %s build: %s", $time, Build, message);
  endtask

  // Load and sideband of the cycle that ends at this edge, then the reference step
  always @(posedge clk) begin
    if (rst_n && checking) begin
      logic tag_in;
      tag_in = (presented >= 0) && slots[presented].apply;
      cycles++;
      stalls += int'(!advance);

      if (load !== (advance && tag_in)) begin
        report($sformatf("load %b with advance %b and tag %b", load, advance, tag_in));
      end

      if (advance) begin
        if (tag_in) begin
          active_bank = slots[presented].load_bank;
          loads++;
          loads_on_bubble += int'(slots[presented].kind == KindBubble);
          loads_after_stall += int'(!previous_advance);
          loads_back_to_back += int'(previous_load);
          loads_near_bubble += int'(previous_bubble);
        end
        stage_second = stage_first;
        stage_first  = presented;
        if (presented >= 0) begin
          if (slots[presented].bank != active_bank) begin
            report($sformatf(
                   "slot %0d: vectors give bank %0d, reference %0d",
                   presented,
                   slots[presented].bank,
                   active_bank
                   ));
          end
          previous_bubble = (slots[presented].kind == KindBubble);
          next_slot = presented + 1;
        end
      end
      if (previous_load && !advance) loads_before_stall++;
      previous_load = advance && tag_in;
      previous_advance = advance;
    end
  end

  // Registered outputs, half a cycle after the edge
  task automatic check_registers();
    info_t expected_info;
    if (!rst_n) begin
      if (info_out !== '0) report("sideband not cleared in reset");
      if (load !== 1'b0) report("load in reset");
    end
    expected_info = '0;
    if (stage_second >= 0) begin
      expected_info.valid = (slots[stage_second].kind == KindBeat);
      expected_info.apply = slots[stage_second].apply;
    end
    if (info_out !== expected_info) begin
      report($sformatf("info %b, expected %b", info_out, expected_info));
    end
    if (stage_second >= 0 && slots[stage_second].kind == KindBeat) begin
      for (int unsigned k = 0; k < Points; k++) begin
        if (product_x[k] !== slots[stage_second].product_x[k] ||
            product_y[k] !== slots[stage_second].product_y[k]) begin
          report($sformatf(
                 "slot %0d bin %0d: product x %h y %h, expected x %h y %h (bank %0d)",
                 stage_second,
                 k,
                 product_x[k],
                 product_y[k],
                 slots[stage_second].product_x[k],
                 slots[stage_second].product_y[k],
                 slots[stage_second].bank
                 ));
          break;
        end
      end
      checks++;
    end
    if (active !== banks[active_bank]) begin
      report($sformatf("active bank differs from bank %0d", active_bank));
    end
  endtask

  // A bank other than the active one, so that a load at the wrong edge shows
  function automatic bank_t decoy();
    int unsigned pick;
    pick = $urandom_range(bank_count - 1);
    if (pick == active_bank) pick = (pick + 1) % bank_count;
    return banks[pick];
  endfunction

  function automatic spec_t noise();
    logic [$bits(spec_t)-1:0] value;
    for (int unsigned b = 0; b < $bits(spec_t); b += 32)
    value = (value << 32) | $bits(spec_t)'($urandom());
    return spec_t'(value);
  endfunction

  task automatic present(input int index);
    presented = index;
    if (index < 0) begin
      info_in   = '0;
      spec_x_in = noise();
      spec_y_in = noise();
      shadow    = decoy();
      return;
    end
    info_in.valid = (slots[index].kind == KindBeat);
    info_in.apply = slots[index].apply;
    spec_x_in = slots[index].spec_x;
    spec_y_in = slots[index].spec_y;
    shadow = slots[index].apply ? banks[slots[index].load_bank] : decoy();
  endtask

  task automatic apply_reset(input int unsigned cycles_low);
    checking = 1'b0;
    rst_n = 1'b0;
    stage_first = -1;
    stage_second = -1;
    active_bank = 0;
    presented = -1;
    previous_advance = 1'b0;
    previous_load = 1'b0;
    previous_bubble = 1'b0;
    resets++;
    repeat (cycles_low) begin
      @(negedge clk);
      check_registers();
    end
    rst_n = 1'b1;
    checking = 1'b1;
  endtask

  initial begin
    string directory;
    int unsigned stall_percent;
    int unsigned idle_cycles;
    int unsigned waiting;

    if (!$value$plusargs("vectors=%s", directory)) $fatal(1, "+vectors=DIR is required");
    load_vectors(directory);
    present(-1);

    // Reset after time 0, because a simulator can miss a falling edge at time 0
    #1 apply_reset(3);

    stall_percent = 0;
    idle_cycles   = 0;
    waiting       = 0;
    while (next_slot < slots.size() || idle_cycles < DrainCycles) begin
      @(negedge clk);
      check_registers();

      // Watchdog
      if (advance === 1'b1) begin
        waiting = 0;
      end else if (++waiting > WatchdogCycles) begin
        report($sformatf("the pipeline has not advanced for %0d cycles", waiting));
        break;
      end

      if (cycles % 200 == 0) stall_percent = ($urandom_range(3) == 0) ? 0 : $urandom_range(60);
      if (next_slot < slots.size() && slots[next_slot].kind == KindReset) begin
        resets_after_tag += int'(stage_first >= 0 && slots[stage_first].apply);
        next_slot++;
        apply_reset(1 + $urandom_range(2));
        continue;
      end

      // We stall often around a tag to put stalls on both sides of it, and seldom between two tags to get
      // loads at consecutive edges as well
      stall_request = ($urandom_range(99) < stall_percent);
      if (next_slot < slots.size() && slots[next_slot].apply && stage_first >= 0 &&
          slots[stage_first].apply) begin
        stall_request = ($urandom_range(9) == 0);
      end else if ((next_slot < slots.size() && slots[next_slot].apply) ||
                   (stage_first >= 0 && slots[stage_first].apply)) begin
        stall_request = ($urandom_range(1) == 0);
      end

      // A short idle gap now and then, sent as bubbles without a slot of the vectors
      if (next_slot < slots.size() && $urandom_range(19) != 0) begin
        present(next_slot);
      end else begin
        present(-1);
        if (next_slot >= slots.size()) begin
          stall_request = 1'b0;
          idle_cycles++;
        end
      end
    end

    $display(
        "%s build: %0d slots, %0d product checks, %0d cycles, %0d stalled, %0d resets (%0d behind a tag)",
        Build, slots.size(), checks, cycles, stalls, resets, resets_after_tag);
    $display("%s build: %0d loads, %0d on bubbles, %0d after a stall, %0d before one", Build,
             loads, loads_on_bubble, loads_after_stall, loads_before_stall);
    $display("%s build: %0d loads back to back, %0d after a bubble", Build, loads_back_to_back,
             loads_near_bubble);
    if (loads_on_bubble == 0 || loads_after_stall == 0 || loads_before_stall == 0 ||
        loads_back_to_back == 0 || loads_near_bubble == 0 || resets_after_tag == 0) begin
      report("the run missed a directed case");
    end
    done = 1'b1;
  end

endmodule
