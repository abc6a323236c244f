// Unit testbench of cpr_cd_regs in both builds, against a model of the register rules
module tb_cpr_cd_regs;

  timeunit 1ns; timeprecision 1ps;

  logic clk = 1'b0;
  logic [1:0] done;
  int unsigned errors[2];

  always #1.389 clk = ~clk;

  tb_cpr_cd_regs_build #(
      .CFG(cpr_cd_pkg::CPR_CD_CFG_DEFAULT),
      .beat_t(cpr_cd_beat_pkg::beat_t)
  ) u_full (
      .clk_i(clk),
      .done_o(done[0]),
      .errors_o(errors[0])
  );

  tb_cpr_cd_regs_build #(
      .CFG(cpr_cd_pkg::CPR_CD_CFG_LAYOUT),
      .beat_t(cpr_cd_beat_pkg::beat_layout_t)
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

// One build's register unit, its model and its stimulus
module tb_cpr_cd_regs_build #(
    parameter cpr_cd_pkg::cpr_cd_cfg_t CFG = cpr_cd_pkg::CPR_CD_CFG_DEFAULT,
    parameter type beat_t = cpr_cd_beat_pkg::beat_t
) (
    input logic clk_i,
    output logic done_o,
    output int unsigned errors_o
);

  timeunit 1ns; timeprecision 1ps;

  import cpr_cd_pkg::*;

  localparam int unsigned Samples = CFG.samples;
  localparam int unsigned Points = CFG.points;
  localparam int unsigned IndexWidth = $clog2(Points);
  localparam int unsigned SatCountWidth = $clog2(4 * Samples + 1);
  localparam string Build = (Points == 128) ? "full" : "layout";
  localparam int unsigned RandomCycles = 60000;
  localparam int unsigned MappedCount = 13;

  typedef cpr_cd_beat_pkg::apb_req_t apb_req_t;
  typedef cpr_cd_beat_pkg::apb_resp_t apb_resp_t;
  typedef cplx_coef_t [Points-1:0] bank_t;

  typedef enum int unsigned {
    KindNone,
    KindRw,
    KindRo,
    KindWo
  } kind_e;

  // Offsets
  localparam int unsigned OffId = 'h000;
  localparam int unsigned OffCommand = 'h004;
  localparam int unsigned OffChirp = 'h008;
  localparam int unsigned OffEdge = 'h00c;
  localparam int unsigned OffPowerWindow = 'h010;
  localparam int unsigned OffCoefIndex = 'h020;
  localparam int unsigned OffCoefData = 'h024;
  localparam int unsigned OffStatus = 'h030;
  localparam int unsigned OffBeatCount = 'h034;
  localparam int unsigned OffSatCount = 'h038;
  localparam int unsigned OffPowerX = 'h040;
  localparam int unsigned OffPowerY = 'h044;
  localparam int unsigned OffPowerCount = 'h048;

  localparam int unsigned Mapped[MappedCount] = '{
      OffId,
      OffCommand,
      OffChirp,
      OffEdge,
      OffPowerWindow,
      OffCoefIndex,
      OffCoefData,
      OffStatus,
      OffBeatCount,
      OffSatCount,
      OffPowerX,
      OffPowerY,
      OffPowerCount
  };

  localparam logic [31:0] IdReset = 32'h4344_4310;
  localparam int unsigned LogReset = 10;
  localparam int unsigned LogMax = 10;
  localparam int unsigned CoefBound = 1024;

  logic rst_n = 1'b1;
  apb_req_t apb_req;
  apb_resp_t apb_resp;
  settings_t settings;
  logic apply;
  logic generate_start;
  logic coef_write;
  logic [IndexWidth-1:0] coef_index;
  cplx_coef_t coef_wdata;
  bank_t shadow;
  bank_t active;
  logic busy;
  logic pending;
  logic accept;
  beat_t in_beat;
  logic started;
  logic [CountWidth-1:0] beat_count;
  logic saturated_valid;
  logic [SatCountWidth-1:0] saturated_count;

  cpr_cd_regs #(
      .CFG(CFG),
      .beat_t(beat_t),
      .apb_req_t(apb_req_t),
      .apb_resp_t(apb_resp_t)
  ) dut (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .apb_req_i(apb_req),
      .apb_resp_o(apb_resp),
      .settings_o(settings),
      .apply_o(apply),
      .generate_o(generate_start),
      .coef_write_o(coef_write),
      .coef_index_o(coef_index),
      .coef_wdata_o(coef_wdata),
      .shadow_i(shadow),
      .active_i(active),
      .busy_i(busy),
      .pending_i(pending),
      .accept_i(accept),
      .in_beat_i(in_beat),
      .started_i(started),
      .beat_count_i(beat_count),
      .saturated_valid_i(saturated_valid),
      .saturated_count_i(saturated_count)
  );

  // Register model
  typedef struct {
    longint unsigned due;
    logic [31:0] x;
    logic [31:0] y;
  } publish_t;

  logic ready_q;
  logic [31:0] chirp_q;
  logic [7:0] edge_q;
  logic [3:0] log_q;
  logic [7:0] index_q;
  logic active_q;
  logic [31:0] sat_q;
  logic [31:0] power_x_q;
  logic [31:0] power_y_q;
  logic [31:0] power_count_q;
  longint unsigned window_position;
  int unsigned window_log;
  longint unsigned sum_x;
  longint unsigned sum_y;
  longint unsigned now;
  publish_t publishes[$];

  task automatic model_reset();
    ready_q = 1'b0;
    chirp_q = '0;
    edge_q = 8'(Points / 2);
    log_q = 4'(LogReset);
    index_q = '0;
    active_q = 1'b0;
    sat_q = '0;
    power_x_q = '0;
    power_y_q = '0;
    power_count_q = '0;
    window_position = 0;
    window_log = 0;
    sum_x = 0;
    sum_y = 0;
    now = 0;
    publishes.delete();
  endtask

  function automatic kind_e kind_of(int unsigned offset);
    case (offset & ~32'h3)
      OffId, OffStatus, OffBeatCount, OffSatCount, OffPowerX, OffPowerY, OffPowerCount:
      return KindRo;
      OffCommand: return KindWo;
      OffChirp, OffEdge, OffPowerWindow, OffCoefIndex, OffCoefData: return KindRw;
      default: return KindNone;
    endcase
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strobe);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) begin
      mask[8*b+:8] = {8{strobe[b]}};
    end
    return mask;
  endfunction

  function automatic logic [31:0] coef_word(cplx_coef_t value);
    return {{4{value.im[CoefWidth-1]}}, value.im, {4{value.re[CoefWidth-1]}}, value.re};
  endfunction

  function automatic logic in_coef_range(logic [15:0] part);
    int value;
    value = int'(signed'(part));
    return value >= -int'(CoefBound) && value <= int'(CoefBound);
  endfunction

  // Value of a register as it reads, refusals aside
  function automatic logic [31:0] model_value(int unsigned offset);
    case (offset & ~32'h3)
      OffId: return IdReset;
      OffChirp: return chirp_q;
      OffEdge: return 32'(edge_q);
      OffPowerWindow: return 32'(log_q);
      OffCoefIndex: return {15'd0, active_q, 8'd0, index_q};
      OffCoefData: begin
        if (index_q >= Points) return '0;
        return coef_word(
            active_q ? active[index_q[IndexWidth-1:0]] : shadow[index_q[IndexWidth-1:0]]
        );
      end
      OffStatus: return {29'd0, started, pending, busy};
      OffBeatCount: return beat_count;
      OffSatCount: return sat_q;
      OffPowerX: return power_x_q;
      OffPowerY: return power_y_q;
      OffPowerCount: return power_count_q;
      default: return '0;
    endcase
  endfunction

  // The refusal rules of the interface
  function automatic logic model_error(int unsigned offset, logic write, logic [31:0] data,
                                       logic [3:0] strobe);
    logic [2:0] command;
    case (kind_of(
        offset
    ))
      KindNone: return 1'b1;
      KindRo:   return write;
      default:  ;
    endcase
    if ((offset & ~32'h3) == OffCommand && write) begin
      command = data[2:0] & {3{strobe[0]}};
      if (command[0] && command[1]) return 1'b1;
      if ((command[0] || command[1]) && (busy || pending)) return 1'b1;
    end
    if ((offset & ~32'h3) == OffCoefData) begin
      if (index_q >= Points) return 1'b1;
      if (write) begin
        if (active_q || strobe != 4'hf || busy || pending) return 1'b1;
        if (!in_coef_range(data[15:0]) || !in_coef_range(data[31:16])) return 1'b1;
      end else if (!active_q && busy) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic longint unsigned beat_power(beat_t beat, logic y_part);
    longint unsigned total;
    int re;
    int im;
    total = 0;
    for (int unsigned j = 0; j < Samples; j++) begin
      re = y_part ? int'(beat.y[j].re) : int'(beat.x[j].re);
      im = y_part ? int'(beat.y[j].im) : int'(beat.x[j].im);
      total += longint'(re * re + im * im);
    end
    return total;
  endfunction

  // Scoreboard
  int unsigned errors = 0;
  int unsigned reads[MappedCount];
  int unsigned writes[MappedCount];
  int unsigned unmapped_errors = 0;
  int unsigned read_only_errors = 0;
  int unsigned command_both = 0;
  int unsigned command_refused = 0;
  int unsigned applies = 0;
  int unsigned generates = 0;
  int unsigned clears = 0;
  int unsigned clear_with_count = 0;
  int unsigned coef_writes = 0;
  int unsigned coef_reads = 0;
  int unsigned index_wraps = 0;
  int unsigned refused_index = 0;
  int unsigned refused_active = 0;
  int unsigned refused_strobe = 0;
  int unsigned refused_busy_pending = 0;
  int unsigned refused_range = 0;
  int unsigned refused_read_busy = 0;
  int unsigned active_reads_busy = 0;
  int unsigned strobe_partial = 0;
  int unsigned windows = 0;
  int unsigned windows_read_edge = 0;
  int unsigned sat_saturated = 0;
  int unsigned resets = 0;
  logic [31:0] last_read;
  logic last_pslverr;

  assign errors_o = errors;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("%0t %s: %s", $time, Build, message);
  endtask

  function automatic int unsigned map_slot(int unsigned offset);
    for (int unsigned i = 0; i < MappedCount; i++) begin
      if (Mapped[i] == (offset & ~32'h3)) return i;
    end
    return MappedCount;
  endfunction

  // Compare the outputs with the model, then step the model
  always @(posedge clk_i) begin
    int unsigned offset;
    int unsigned word;
    logic access;
    logic write;
    logic read;
    logic error;
    logic taken;
    logic [31:0] mask;
    logic [31:0] merged;
    logic [31:0] expected;
    logic [2:0] command;
    logic clear;
    logic [32:0] sum;
    int unsigned log_now;

    offset = int'(apb_req.paddr);
    word = offset & ~32'h3;
    access = apb_req.psel && apb_req.penable;
    write = access && ready_q && apb_req.pwrite;
    read = access && ready_q && !apb_req.pwrite;
    error = model_error(offset, apb_req.pwrite, apb_req.pwdata, apb_req.pstrb);
    taken = (write || read) && !error;
    mask = strobe_mask(apb_req.pstrb);
    merged = (model_value(offset) & ~mask) | (apb_req.pwdata & mask);
    command = (write && taken && word == OffCommand) ? merged[2:0] : 3'b000;
    clear = command[2];

    if (!rst_n) begin
      if (apb_resp.pready !== 1'b0) fail("PREADY high in reset");
      if (settings !== settings_reset(CFG)) fail("settings not at their reset values in reset");
      if (apply !== 1'b0 || generate_start !== 1'b0 || coef_write !== 1'b0)
        fail("actions in reset");
      model_reset();
    end else begin
      // Response
      if (apb_resp.pready !== ready_q) begin
        fail($sformatf("PREADY %b, expected %b", apb_resp.pready, ready_q));
      end
      if (access && ready_q) begin
        if (apb_resp.pslverr !== error) begin
          fail($sformatf(
               "PSLVERR %b at 0x%03h write %b data 0x%08h strobe %h, expected %b",
               apb_resp.pslverr,
               offset,
               apb_req.pwrite,
               apb_req.pwdata,
               apb_req.pstrb,
               error
               ));
        end
        expected = (apb_req.pwrite || error) ? '0 : model_value(offset);
        if (!apb_req.pwrite && apb_resp.prdata !== expected) begin
          fail($sformatf(
               "PRDATA 0x%08h at 0x%03h, expected 0x%08h", apb_resp.prdata, offset, expected));
        end
        last_read = expected;
        last_pslverr = error;
      end else if (!access && (apb_resp.pslverr !== 1'b0 || apb_resp.prdata !== '0)) begin
        fail("response outside an access phase");
      end

      // Outputs to the other units
      if (settings.chirp !== chirp_q || settings.band_edge !== edge_q || settings.power_log !== log_q)
      begin
        fail($sformatf("settings %h, expected %h %h %h", settings, chirp_q, edge_q, log_q));
      end
      if (apply !== command[0]) fail($sformatf("apply %b, expected %b", apply, command[0]));
      if (generate_start !== command[1]) begin
        fail($sformatf("generate %b, expected %b", generate_start, command[1]));
      end
      if (coef_write !== (write && taken && word == OffCoefData)) begin
        fail($sformatf("coef_write %b at 0x%03h", coef_write, offset));
      end
      if (write && taken && word == OffCoefData) begin
        if (coef_index !== index_q[IndexWidth-1:0]) begin
          fail($sformatf("coef_index %0d, expected %0d", coef_index, index_q));
        end
        if (coef_wdata.re !== apb_req.pwdata[CoefWidth-1:0] ||
            coef_wdata.im !== apb_req.pwdata[16+:CoefWidth]) begin
          fail($sformatf("coef_wdata %h from 0x%08h", coef_wdata, apb_req.pwdata));
        end
      end

      // Statistics
      if (access && ready_q) begin
        if (map_slot(offset) < MappedCount) begin
          if (apb_req.pwrite) writes[map_slot(offset)]++;
          else reads[map_slot(offset)]++;
        end
        unmapped_errors += int'(kind_of(offset) == KindNone);
        read_only_errors += int'(kind_of(offset) == KindRo && apb_req.pwrite);
        if (word == OffCommand && apb_req.pwrite && apb_req.pstrb[0]) begin
          command_both += int'(apb_req.pwdata[0] && apb_req.pwdata[1]);
          command_refused += int'((apb_req.pwdata[0] ^ apb_req.pwdata[1]) && (busy || pending));
        end
        if (word == OffCoefData) begin
          coef_writes += int'(taken && apb_req.pwrite);
          coef_reads += int'(taken && !apb_req.pwrite);
          index_wraps += int'(taken && index_q == Points - 1);
          refused_index += int'(index_q >= Points);
          if (index_q < Points && apb_req.pwrite) begin
            refused_active += int'(active_q);
            refused_strobe += int'(!active_q && apb_req.pstrb != 4'hf);
            refused_busy_pending += int'(!active_q && apb_req.pstrb == 4'hf && (busy || pending));
            refused_range += int'(!active_q && apb_req.pstrb == 4'hf && !busy && !pending && error);
          end
          if (index_q < Points && !apb_req.pwrite) begin
            refused_read_busy += int'(!active_q && busy);
            active_reads_busy += int'(active_q && busy);
          end
        end
        strobe_partial += int'(taken && apb_req.pwrite && apb_req.pstrb != 4'hf &&
                               apb_req.pstrb != 4'h0);
        windows_read_edge += int'(read && (word == OffPowerX || word == OffPowerCount) &&
                                  publishes.size() != 0 && publishes[0].due <= now + 1);
      end
      applies += int'(command[0]);
      generates += int'(command[1]);
      clears += int'(clear);
      clear_with_count += int'(clear && saturated_valid && saturated_count != 0);

      // The edge: registers
      if (write && taken) begin
        case (word)
          OffChirp: chirp_q = merged;
          OffEdge: edge_q = merged[7:0];
          OffPowerWindow: log_q = merged[3:0];
          OffCoefIndex: begin
            index_q  = merged[7:0];
            active_q = merged[16];
          end
          default: ;
        endcase
      end
      if (taken && word == OffCoefData) begin
        index_q = (index_q == Points - 1) ? 8'd0 : index_q + 8'd1;
      end

      // Saturated components
      if (clear) sat_q = '0;
      if (saturated_valid) begin
        sum   = {1'b0, sat_q} + 33'(saturated_count);
        sat_q = sum[32] ? '1 : sum[31:0];
        sat_saturated += int'(sum[32]);
      end

      // Input power, published two cycles after a window's last beat
      while (publishes.size() != 0 && publishes[0].due == now) begin
        power_x_q = publishes[0].x;
        power_y_q = publishes[0].y;
        power_count_q++;
        void'(publishes.pop_front());
      end
      if (accept) begin
        if (window_position == 0) begin
          log_now = int'(log_q);
          window_log = (log_now > LogMax) ? LogMax : log_now;
        end
        sum_x += beat_power(in_beat, 1'b0);
        sum_y += beat_power(in_beat, 1'b1);
        window_position++;
        if (window_position == (longint'(1) << window_log)) begin
          publishes.push_back('{due: now + 2, x: 32'(sum_x), y: 32'(sum_y)});
          if (sum_x >= (longint'(1) << 32) || sum_y >= (longint'(1) << 32)) begin
            fail("a window's sum does not fit 32 bits");
          end
          windows++;
          window_position = 0;
          sum_x = 0;
          sum_y = 0;
        end
      end
      now++;
      ready_q = 1'b1;
    end
  end

  // Inputs beside the APB port, drawn every cycle unless a directed test holds them
  logic sideband_random = 1'b0;
  int unsigned accept_percent = 50;
  int unsigned busy_percent = 20;
  int unsigned pending_percent = 20;
  int unsigned saturated_percent = 20;
  int unsigned extreme_percent = 5;

  function automatic beat_t random_beat();
    beat_t value;
    for (int unsigned b = 0; b < $bits(beat_t); b += 32) begin
      value[b+:32] = $urandom();
    end
    if (($urandom % 100) < extreme_percent) begin
      for (int unsigned j = 0; j < Samples; j++) begin
        value.x[j] = '{re: -8'sd128, im: -8'sd128};
        value.y[j] = '{re: -8'sd128, im: -8'sd128};
      end
    end
    return value;
  endfunction

  function automatic bank_t random_bank();
    bank_t value;
    for (int unsigned k = 0; k < Points; k++) begin
      value[k] = cplx_coef_t'($urandom());
    end
    return value;
  endfunction

  task automatic draw_sideband();
    int unsigned pick;
    pick = $urandom % 100;
    busy = pick < busy_percent;
    pending = !busy && pick < busy_percent + pending_percent;
    started = 1'($urandom());
    beat_count = $urandom();
    accept = ($urandom % 100) < accept_percent;
    in_beat = random_beat();
    saturated_valid = ($urandom % 100) < saturated_percent;
    saturated_count = SatCountWidth'($urandom % (4 * Samples + 1));
    if ($urandom % 8 == 0) shadow = random_bank();
    if ($urandom % 8 == 0) active = random_bank();
  endtask

  task automatic quiet_sideband();
    busy = 1'b0;
    pending = 1'b0;
    accept = 1'b0;
    saturated_valid = 1'b0;
    saturated_count = '0;
  endtask

  always @(negedge clk_i) begin
    if (sideband_random) draw_sideband();
  end

  // One APB transfer, setup then access until PREADY
  task automatic apb(input int unsigned offset, input logic write, input logic [31:0] data,
                     input logic [3:0] strobe);
    apb_req.paddr = 12'(offset);
    apb_req.pprot = 3'($urandom);
    apb_req.pwrite = write;
    apb_req.pwdata = data;
    apb_req.pstrb = write ? strobe : 4'h0;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    @(negedge clk_i);
    apb_req.penable = 1'b1;
    @(posedge clk_i);
    while (!apb_resp.pready) @(posedge clk_i);
    @(negedge clk_i);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    apb_req.paddr = 12'($urandom);
    apb_req.pwdata = $urandom();
  endtask

  task automatic apb_write(input int unsigned offset, input logic [31:0] data);
    apb(offset, 1'b1, data, 4'hf);
  endtask

  task automatic expect_read(input int unsigned offset, input logic [31:0] value,
                             input string what);
    apb(offset, 1'b0, 32'h0, 4'h0);
    if (last_pslverr !== 1'b0) fail($sformatf("%s: PSLVERR", what));
    if (last_read !== value) begin
      fail($sformatf("%s: 0x%08h, expected 0x%08h", what, last_read, value));
    end
  endtask

  task automatic expect_refused(input int unsigned offset, input logic write,
                                input logic [31:0] data, input logic [3:0] strobe,
                                input string what);
    apb(offset, write, data, strobe);
    if (last_pslverr !== 1'b1) fail($sformatf("%s: answered without PSLVERR", what));
  endtask

  task automatic expect_taken(input int unsigned offset, input logic write, input logic [31:0] data,
                              input logic [3:0] strobe, input string what);
    apb(offset, write, data, strobe);
    if (last_pslverr !== 1'b0) fail($sformatf("%s: answered with PSLVERR", what));
  endtask

  // Access whose access phase meets the given sideband
  task automatic apb_with(input int unsigned offset, input logic write, input logic [31:0] data,
                          input logic [3:0] strobe, input logic accept_value,
                          input logic saturated_value, input int unsigned count_value);
    apb_req.paddr = 12'(offset);
    apb_req.pprot = 3'($urandom);
    apb_req.pwrite = write;
    apb_req.pwdata = data;
    apb_req.pstrb = write ? strobe : 4'h0;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    @(negedge clk_i);
    apb_req.penable = 1'b1;
    accept = accept_value;
    in_beat = random_beat();
    saturated_valid = saturated_value;
    saturated_count = SatCountWidth'(count_value);
    @(negedge clk_i);
    apb_req = '0;
    accept = 1'b0;
    saturated_valid = 1'b0;
  endtask

  task automatic beats(input int unsigned count);
    repeat (count) begin
      accept  = 1'b1;
      in_beat = random_beat();
      @(negedge clk_i);
    end
    accept = 1'b0;
  endtask

  task automatic drain_power();
    repeat (4) @(negedge clk_i);
  endtask

  task automatic do_reset(input int unsigned cycles);
    rst_n = 1'b0;
    resets++;
    repeat (cycles) @(negedge clk_i);
    rst_n = 1'b1;
  endtask

  function automatic int unsigned draw_offset();
    int unsigned pick;
    pick = $urandom % 100;
    if (pick < 80) return Mapped[$urandom%MappedCount] | ($urandom % 4);
    if (pick < 95) return $urandom % 'h80;
    return $urandom % 'h1000;
  endfunction

  function automatic logic [31:0] draw_coef_part();
    int value;
    int unsigned pick;
    pick = $urandom % 8;
    if (pick == 0) return $urandom();
    if (pick == 1) return 32'(int'(CoefBound) + 1 - int'($urandom % 3));
    if (pick == 2) return 32'(-int'(CoefBound) - 1 + int'($urandom % 3));
    value = int'($urandom % (2 * CoefBound + 1)) - int'(CoefBound);
    return 32'(value);
  endfunction

  function automatic logic [31:0] draw_data(int unsigned offset);
    logic [31:0] re;
    logic [31:0] im;
    case (offset & ~32'h3)
      OffCoefIndex: begin
        if ($urandom % 2 == 1) begin
          return 32'(Points - 3 + $urandom % 6) | (($urandom % 3 == 0) ? 32'h1_0000 : 32'h0) |
              (($urandom % 4 == 0) ? ($urandom & 32'hfffe_ff00) : 32'h0);
        end
        return $urandom() & (($urandom % 2 == 1) ? 32'h0000_00ff : 32'hffff_ffff);
      end
      OffCoefData: begin
        im = draw_coef_part();
        re = draw_coef_part();
        return {im[15:0], re[15:0]};
      end
      OffCommand: return ($urandom % 4 != 0) ? 32'($urandom % 8) : $urandom();
      OffPowerWindow: return ($urandom % 2 == 1) ? 32'($urandom % 4) : $urandom();
      default: return $urandom();
    endcase
  endfunction

  function automatic logic [3:0] draw_strobe();
    return ($urandom % 2 == 1) ? 4'hf : 4'($urandom);
  endfunction

  initial begin
    int unsigned seed;

    done_o = 1'b0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed + Points));
    for (int unsigned i = 0; i < MappedCount; i++) begin
      reads[i]  = 0;
      writes[i] = 0;
    end
    apb_req = '0;
    shadow  = random_bank();
    active  = random_bank();
    draw_sideband();
    quiet_sideband();
    started = 1'b0;
    beat_count = '0;
    model_reset();

    // Reset, with an access waiting on PREADY that completes in the first cycle after it
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk_i);
    apb_req.psel  = 1'b1;
    apb_req.paddr = 12'(OffId);
    @(negedge clk_i);
    apb_req.penable = 1'b1;
    repeat (2) @(negedge clk_i);
    rst_n = 1'b1;
    @(posedge clk_i);
    if (apb_resp.pready !== 1'b0) fail("PREADY high at the first edge after reset");
    @(posedge clk_i);
    if (apb_resp.pready !== 1'b1 || apb_resp.prdata !== IdReset || apb_resp.pslverr !== 1'b0) begin
      fail("access held over reset");
    end
    @(negedge clk_i);
    apb_req = '0;

    // Reset values
    expect_read(OffId, IdReset, "ID");
    expect_read(OffCommand, 32'h0, "COMMAND reads as zero");
    expect_read(OffChirp, 32'h0, "CHIRP reset");
    expect_read(OffEdge, 32'(Points / 2), "EDGE reset");
    expect_read(OffPowerWindow, 32'd10, "POWER_WINDOW reset");
    expect_read(OffCoefIndex, 32'h0, "COEF_INDEX reset");
    expect_read(OffStatus, 32'h0, "STATUS reset");
    expect_read(OffBeatCount, 32'h0, "BEAT_COUNT reset");
    expect_read(OffSatCount, 32'h0, "SAT_COUNT reset");
    expect_read(OffPowerX, 32'h0, "POWER_X reset");
    expect_read(OffPowerY, 32'h0, "POWER_Y reset");
    expect_read(OffPowerCount, 32'h0, "POWER_COUNT reset");
    expect_read(OffCoefData, coef_word(shadow[0]), "COEF_DATA reset index");
    expect_read(OffCoefIndex, 32'h1, "COEF_INDEX after one COEF_DATA read");

    // Each register with each strobe pattern, and PPROT and the low address bits ignored
    for (int unsigned i = 0; i < MappedCount; i++) begin
      for (int unsigned s = 0; s < 16; s++) begin
        apb(Mapped[i] | (s % 4), 1'b1, $urandom(), 4'(s));
        apb(Mapped[i], 1'b0, 32'h0, 4'h0);
        if (Mapped[i] != OffCommand && Mapped[i] != OffCoefData) begin
          apb(Mapped[i], 1'b1, 32'hffff_ffff, 4'(s));
        end
        apb(Mapped[i], 1'b0, 32'h0, 4'h0);
      end
      if (Mapped[i] != OffCommand) apb(Mapped[i], 1'b1, 32'h0, 4'hf);
    end
    expect_taken(OffChirp, 1'b1, 32'h89ab_cdef, 4'hf, "CHIRP");
    expect_taken(OffChirp, 1'b1, 32'h1122_3344, 4'b0101, "CHIRP bytes 0 and 2");
    expect_read(OffChirp, 32'h8922_cd44, "CHIRP with two strobes");
    expect_taken(OffEdge, 1'b1, 32'hffff_ff24, 4'hf, "EDGE");
    expect_read(OffEdge, 32'h24, "EDGE reserved bits");
    expect_taken(OffPowerWindow, 1'b1, 32'hffff_fff3, 4'hf, "POWER_WINDOW");
    expect_read(OffPowerWindow, 32'h3, "POWER_WINDOW reserved bits");
    expect_taken(OffCoefIndex, 1'b1, 32'hffff_ffff, 4'hf, "COEF_INDEX");
    expect_read(OffCoefIndex, 32'h1_00ff, "COEF_INDEX reserved bits");
    expect_taken(OffCoefIndex, 1'b1, 32'h0000_0000, 4'b0100, "COEF_INDEX.ACTIVE alone");
    expect_read(OffCoefIndex, 32'h0_00ff, "COEF_INDEX after clearing ACTIVE alone");

    // Unmapped words and writes to read-only registers
    for (int unsigned offset = 0; offset < 'h80; offset += 4) begin
      apb(offset, 1'b1, $urandom(), 4'hf);
      apb(offset, 1'b0, 32'h0, 4'h0);
    end
    for (int unsigned offset = 'h80; offset < 'h1000; offset += 'h7c) begin
      expect_refused(offset, 1'b0, 32'h0, 4'h0, "unmapped read");
    end
    apb_write(OffChirp, 32'h0);
    expect_refused('hffc, 1'b1, 32'h0, 4'hf, "unmapped write");
    expect_refused('h800 | OffChirp, 1'b1, 32'h0, 4'hf, "write above the map");
    expect_read(OffChirp, 32'h0, "CHIRP after a write above the map");
    expect_refused(OffId, 1'b1, 32'h0, 4'hf, "ID write");
    expect_refused(OffStatus, 1'b1, 32'h7, 4'hf, "STATUS write");
    expect_refused(OffSatCount, 1'b1, 32'h0, 4'hf, "SAT_COUNT write");
    expect_refused(OffPowerCount, 1'b1, 32'h0, 4'h0, "POWER_COUNT write without strobes");

    // COMMAND combinations, with and without PSTRB[0], against BUSY and PENDING
    for (int unsigned state = 0; state < 3; state++) begin
      for (int unsigned bits = 0; bits < 8; bits++) begin
        for (int unsigned s = 0; s < 2; s++) begin
          busy = state == 1;
          pending = state == 2;
          apb(OffCommand, 1'b1, 32'(bits) | ($urandom & 32'hffff_fff8), s == 0 ? 4'hf : 4'he);
        end
      end
    end
    quiet_sideband();

    // COEF_DATA over a whole bank each way, the wrap, the index limit and each refusal
    for (int unsigned bank = 0; bank < 2; bank++) begin
      shadow = random_bank();
      active = random_bank();
      apb_write(OffCoefIndex, 32'(bank) << 16);
      for (int unsigned k = 0; k < Points + 2; k++) begin
        expect_read(OffCoefData, coef_word(bank == 1 ? active[(k%Points)] : shadow[(k%Points)]),
                    "COEF_DATA bank read");
      end
      expect_read(OffCoefIndex, (32'(bank) << 16) | 32'd2, "COEF_INDEX after the wrap");
    end
    apb_write(OffCoefIndex, 32'(Points - 2));
    for (int unsigned k = 0; k < 4; k++) begin
      expect_taken(OffCoefData, 1'b1, {16'(-int'(CoefBound)), 16'(CoefBound)}, 4'hf,
                   "COEF_DATA write");
    end
    expect_read(OffCoefIndex, 32'd2, "COEF_INDEX after writes across the wrap");
    for (int unsigned index = Points; index < 256; index += (index < Points + 4) ? 1 : 37) begin
      apb_write(OffCoefIndex, 32'(index));
      expect_refused(OffCoefData, 1'b0, 32'h0, 4'h0, "COEF_DATA read past the bank");
      expect_refused(OffCoefData, 1'b1, 32'h0, 4'hf, "COEF_DATA write past the bank");
      expect_read(OffCoefIndex, 32'(index), "COEF_INDEX held after a refused access");
    end
    apb_write(OffCoefIndex, 32'h1_0000 | 32'(Points - 1));
    expect_refused(OffCoefData, 1'b1, 32'h0, 4'hf, "COEF_DATA write of the active bank");
    expect_read(OffCoefIndex, 32'h1_0000 | 32'(Points - 1), "COEF_INDEX after a refused write");
    apb_write(OffCoefIndex, 32'd5);
    for (int unsigned s = 0; s < 15; s++) begin
      expect_refused(OffCoefData, 1'b1, 32'h0, 4'(s), "COEF_DATA write with partial strobes");
    end
    for (int part = -1030; part <= 1030; part += (part > -1020 && part < 1020) ? 97 : 1) begin
      apb(OffCoefData, 1'b1, {16'(part), 16'(-part)}, 4'hf);
      apb(OffCoefData, 1'b1, {16'(part % 3), 16'(part)}, 4'hf);
    end
    repeat (4) begin
      apb(OffCoefData, 1'b1, {16'h8000, 16'h0400}, 4'hf);
      apb(OffCoefData, 1'b1, {16'h0400, 16'h7fff}, 4'hf);
      apb(OffCoefData, 1'b1, {16'h0c00, 16'h0000}, 4'hf);
      apb(OffCoefData, 1'b1, {16'h0000, 16'hfc00}, 4'hf);
    end
    for (int unsigned state = 1; state < 3; state++) begin
      busy = state == 1;
      pending = state == 2;
      apb_write(OffCoefIndex, 32'd3);
      expect_read(OffCoefIndex, 32'd3, "COEF_INDEX write while BUSY or PENDING");
      expect_refused(OffCoefData, 1'b1, 32'h0, 4'hf, "COEF_DATA write while BUSY or PENDING");
      apb(OffCoefData, 1'b0, 32'h0, 4'h0);
      apb_write(OffCoefIndex, 32'h1_0003);
      expect_read(OffCoefData, coef_word(active[3]), "active bank read while BUSY or PENDING");
      expect_refused(OffCoefData, 1'b1, 32'h0, 4'hf, "active bank write");
    end
    quiet_sideband();

    // SAT_COUNT additions, CLEAR alone, CLEAR with an addition and CLEAR refused with a command
    repeat (5) begin
      saturated_valid = 1'b1;
      saturated_count = SatCountWidth'(4 * Samples);
      @(negedge clk_i);
    end
    saturated_valid = 1'b0;
    expect_read(OffSatCount, 32'(20 * Samples), "SAT_COUNT after five full beats");
    apb_with(OffCommand, 1'b1, 32'h4, 4'hf, 1'b0, 1'b1, 17);
    expect_read(OffSatCount, 32'd17, "SAT_COUNT after CLEAR with an addition");
    apb_write(OffCommand, 32'h4);
    expect_read(OffSatCount, 32'd0, "SAT_COUNT after CLEAR");
    apb_with(OffCommand, 1'b1, 32'h4, 4'h1, 1'b0, 1'b1, 3);
    busy = 1'b1;
    expect_refused(OffCommand, 1'b1, 32'h5, 4'hf, "CLEAR with APPLY while BUSY");
    expect_refused(OffCommand, 1'b1, 32'h7, 4'hf, "CLEAR with both commands");
    busy = 1'b0;
    expect_read(OffSatCount, 32'd3, "SAT_COUNT after refused CLEAR");
    apb_with(OffCommand, 1'b1, 32'h4, 4'he, 1'b0, 1'b1, 2);
    expect_read(OffSatCount, 32'd5, "SAT_COUNT after CLEAR without PSTRB[0]");

    // Saturation, from a count placed just below the top
    @(negedge clk_i);
    force dut.sat_count_q = 32'hffff_ff9b;
    sat_q = 32'hffff_ff9b;
    @(negedge clk_i);
    release dut.sat_count_q;
    repeat (3) begin
      saturated_valid = 1'b1;
      saturated_count = SatCountWidth'(4 * Samples);
      @(negedge clk_i);
    end
    saturated_valid = 1'b0;
    expect_read(OffSatCount, 32'hffff_ffff, "SAT_COUNT saturated");
    apb_with(OffCommand, 1'b1, 32'h4, 4'hf, 1'b0, 1'b1, 4 * Samples);
    expect_read(OffSatCount, 32'(4 * Samples), "SAT_COUNT cleared from saturation");

    // Power windows of 1 to 8 beats, read every cycle around their ends
    for (int unsigned log = 0; log < 4; log++) begin
      apb_write(OffPowerWindow, 32'(log));
      drain_power();
      fork
        beats(3 << log);
        repeat (3 << (log + 1)) begin
          apb(OffPowerX + 4 * ($urandom % 3), 1'b0, 32'h0, 4'h0);
        end
      join
      drain_power();
    end

    // A POWER_WINDOW write inside a window and in the cycle of a window's first beat
    apb_write(OffPowerWindow, 32'd2);
    beats(2);
    apb_write(OffPowerWindow, 32'd0);
    beats(2);
    beats(1);
    apb_with(OffPowerWindow, 1'b1, 32'd1, 4'hf, 1'b1, 1'b0, 0);
    beats(1);
    drain_power();
    expect_read(OffPowerCount, power_count_q, "POWER_COUNT after window length changes");
    apb_with(OffPowerWindow, 1'b1, 32'd2, 4'hf, 1'b1, 1'b0, 0);
    beats(3);
    drain_power();
    expect_read(OffPowerCount, power_count_q, "POWER_COUNT after window length changes");

    // LOG above 10 acts as 10, and full-scale input reaches the top of the sums
    apb_write(OffPowerWindow, 32'd15);
    extreme_percent = 100;
    beats(1 << LogMax);
    extreme_percent = 5;
    drain_power();
    expect_read(OffPowerX, 32'((longint'(1) << (2 * 7 + 1 + LogMax)) * Samples),
                "POWER_X at full scale");
    apb_write(OffPowerWindow, 32'd11);
    fork
      beats(1 << LogMax);
      repeat (600) apb(OffPowerY, 1'b0, 32'h0, 4'h0);
    join
    drain_power();

    // Random traffic, with resets in the middle of transfers
    apb_write(OffPowerWindow, 32'd1);
    sideband_random = 1'b1;
    for (int unsigned count = 0; count < RandomCycles; count++) begin
      int unsigned offset;
      if (count % 5000 == 0) begin
        accept_percent = $urandom % 101;
        busy_percent = $urandom % 40;
        pending_percent = $urandom % 40;
      end
      if (count % 9973 == 9972) begin
        fork
          do_reset(1 + $urandom % 3);
        join_none
      end
      offset = draw_offset();
      if ($urandom % 8 == 0) begin
        // Free phases, which must be ignored outside the access phase
        apb_req.paddr = 12'(offset);
        apb_req.pprot = 3'($urandom());
        apb_req.psel = 1'($urandom());
        apb_req.penable = !apb_req.psel && 1'($urandom());
        apb_req.pwrite = 1'($urandom());
        apb_req.pwdata = draw_data(offset);
        apb_req.pstrb = 4'($urandom());
        @(negedge clk_i);
        apb_req = '0;
      end else begin
        apb(offset, 1'($urandom()), draw_data(offset), draw_strobe());
      end
    end
    sideband_random = 1'b0;
    apb_req = '0;
    quiet_sideband();
    repeat (4) @(negedge clk_i);

    $display("%s: unmapped %0d, read-only writes %0d, partial strobes %0d, resets %0d", Build,
             unmapped_errors, read_only_errors, strobe_partial, resets);
    $display("%s: APPLY %0d, GENERATE %0d, CLEAR %0d (%0d with a count), both set %0d, refused %0d",
             Build, applies, generates, clears, clear_with_count, command_both, command_refused);
    $display("%s: COEF_DATA writes %0d, reads %0d, wraps %0d", Build, coef_writes, coef_reads,
             index_wraps);
    $display(
        "%s: refused by index %0d, ACTIVE %0d, strobe %0d, BUSY or PENDING %0d, range %0d, read %0d",
        Build, refused_index, refused_active, refused_strobe, refused_busy_pending, refused_range,
        refused_read_busy);
    $display(
        "%s: active reads while BUSY %0d, windows %0d, reads at a window's edge %0d, saturated %0d",
        Build, active_reads_busy, windows, windows_read_edge, sat_saturated);
    for (int unsigned i = 0; i < MappedCount; i++) begin
      if (reads[i] < 20 || writes[i] < 20) begin
        fail($sformatf(
             "register 0x%03h seen in %0d reads and %0d writes", Mapped[i], reads[i], writes[i]));
      end
    end
    if (unmapped_errors < 100 || read_only_errors < 100 || strobe_partial < 100 || resets < 5 ||
        applies < 50 || generates < 50 || clear_with_count < 20 || command_both < 20 ||
        command_refused < 50 || coef_writes < 100 || coef_reads < 100 || index_wraps < 6 ||
        refused_index < 50 || refused_active < 20 || refused_strobe < 50 ||
        refused_busy_pending < 20 || refused_range < 50 || refused_read_busy < 20 ||
        active_reads_busy < 5 || windows < 1000 || windows_read_edge < 50 || sat_saturated < 2) begin
      fail("too little traffic of some kind");
    end
    done_o = 1'b1;
  end

endmodule
