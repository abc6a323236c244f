// This is the APB4 register file of the compensator. It decides each refusal in the access cycle from the
// state of that cycle and turns an accepted access into a command pulse, a setting or a coefficient write
// for the coefficient unit. Both banks are read through one multiplexer. The monitors keep SAT_COUNT and the
// input power, which sums re^2 + im^2 of each accepted beat in three cycles (group sums, beat total and
// window accumulator).
module cpr_cd_regs #(
    parameter cpr_cd_pkg::cpr_cd_cfg_t CFG = cpr_cd_pkg::CPR_CD_CFG_DEFAULT,
    parameter type beat_t = cpr_cd_beat_pkg::beat_t,
    parameter type apb_req_t = cpr_cd_beat_pkg::apb_req_t,
    parameter type apb_resp_t = cpr_cd_beat_pkg::apb_resp_t
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  apb_req_t                                             apb_req_i,
    output apb_resp_t                                            apb_resp_o,
    output cpr_cd_pkg::settings_t                                settings_o,
    output logic                                                 apply_o,
    output logic                                                 generate_o,
    output logic                                                 coef_write_o,
    output logic                   [     $clog2(CFG.points)-1:0] coef_index_o,
    output cpr_cd_pkg::cplx_coef_t                               coef_wdata_o,
    input  cpr_cd_pkg::cplx_coef_t [             CFG.points-1:0] shadow_i,
    input  cpr_cd_pkg::cplx_coef_t [             CFG.points-1:0] active_i,
    input  logic                                                 busy_i,
    input  logic                                                 pending_i,
    input  logic                                                 accept_i,
    input  beat_t                                                in_beat_i,
    input  logic                                                 started_i,
    input  logic                   [ cpr_cd_pkg::CountWidth-1:0] beat_count_i,
    input  logic                                                 saturated_valid_i,
    input  logic                   [$clog2(4*CFG.samples+1)-1:0] saturated_count_i
);

  import cpr_cd_pkg::*;

  localparam int unsigned Samples = CFG.samples;
  localparam int unsigned Points = CFG.points;
  localparam int unsigned IndexWidth = $clog2(Points);
  localparam int unsigned WordWidth = ApbAddrWidth - 2;
  localparam int unsigned IndexFieldWidth = 8;
  localparam int unsigned PartWidth = 16;  // RE and IM in COEF_DATA

  // Input power widths
  localparam int unsigned GroupSamples = 8;
  localparam int unsigned Groups = Samples / GroupSamples;
  localparam int unsigned SquareWidth = 2 * SampleWidth - 1;  // (-128)^2 = 2^14
  localparam int unsigned EnergyWidth = SquareWidth + 1;  // re^2 + im^2
  localparam int unsigned GroupWidth = EnergyWidth + $clog2(GroupSamples);
  localparam int unsigned TotalWidth = EnergyWidth + $clog2(Samples);
  localparam int unsigned WindowCountWidth = PowerLogMax;

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [IndexFieldWidth-1:0] index_field_t;
  typedef logic signed [PartWidth-1:0] part_t;
  typedef logic [EnergyWidth-1:0] energy_t;
  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [TotalWidth-1:0] total_t;
  typedef logic [PowerWidth-1:0] power_t;
  typedef logic [WindowCountWidth-1:0] window_count_t;
  typedef logic [PowerLogWidth-1:0] power_log_t;

  // Word offsets
  localparam word_t WordId = word_t'('h000 >> 2);
  localparam word_t WordCommand = word_t'('h004 >> 2);
  localparam word_t WordChirp = word_t'('h008 >> 2);
  localparam word_t WordEdge = word_t'('h00c >> 2);
  localparam word_t WordPowerWindow = word_t'('h010 >> 2);
  localparam word_t WordCoefIndex = word_t'('h020 >> 2);
  localparam word_t WordCoefData = word_t'('h024 >> 2);
  localparam word_t WordStatus = word_t'('h030 >> 2);
  localparam word_t WordBeatCount = word_t'('h034 >> 2);
  localparam word_t WordSatCount = word_t'('h038 >> 2);
  localparam word_t WordPowerX = word_t'('h040 >> 2);
  localparam word_t WordPowerY = word_t'('h044 >> 2);
  localparam word_t WordPowerCount = word_t'('h048 >> 2);

  // Field positions
  localparam int unsigned CommandApply = 0;
  localparam int unsigned CommandGenerate = 1;
  localparam int unsigned CommandClear = 2;
  localparam int unsigned CommandBits = 3;
  localparam int unsigned CoefIndexActive = 16;
  localparam int unsigned CoefDataRe = 0;
  localparam int unsigned CoefDataIm = 16;
  localparam int unsigned StatusBusy = 0;
  localparam int unsigned StatusPending = 1;
  localparam int unsigned StatusStarted = 2;

  localparam part_t PartMax = part_t'(CoefLimit);
  localparam part_t PartMin = part_t'(-CoefLimit);
  localparam coef_t CoefMax = coef_t'(CoefLimit);
  localparam coef_t CoefMin = coef_t'(-CoefLimit);

  function automatic logic [31:0] coef_word(cplx_coef_t value);
    logic [31:0] data;
    data = '0;
    data[CoefDataRe+:PartWidth] = PartWidth'(value.re);
    data[CoefDataIm+:PartWidth] = PartWidth'(value.im);
    return data;
  endfunction

  function automatic logic part_in_range(part_t value);
    return value >= PartMin && value <= PartMax;
  endfunction

  function automatic energy_t energy_of(cplx8_t sample);
    logic [SquareWidth-1:0] re_square;
    logic [SquareWidth-1:0] im_square;
    re_square = SquareWidth'(sample.re * sample.re);
    im_square = SquareWidth'(sample.im * sample.im);
    return energy_t'(re_square) + energy_t'(im_square);
  endfunction

  function automatic group_t group_of(cplx8_t [Samples-1:0] samples, int unsigned group);
    group_t sum;
    sum = '0;
    for (int unsigned j = 0; j < GroupSamples; j++) begin
      sum += group_t'(energy_of(samples[group*GroupSamples+j]));
    end
    return sum;
  endfunction

  function automatic total_t total_of(group_t [Groups-1:0] groups);
    total_t sum;
    sum = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      sum += total_t'(groups[g]);
    end
    return sum;
  endfunction

  // Last beat count of a window of 2^log beats
  function automatic window_count_t window_end(power_log_t log);
    return window_count_t'((1 << log) - 1);
  endfunction

  logic pready_q;

  // Decode
  word_t word;
  logic mapped;
  logic read_only;
  logic access_phase;
  logic access;
  logic write;
  logic read;
  logic error;
  logic taken;
  logic [31:0] write_mask;
  logic [31:0] register_value;
  logic [31:0] write_data;
  logic [31:0] read_data;
  logic [CommandBits-1:0] command;
  logic command_error;
  logic coef_error;
  logic index_in_bank;
  logic clear;

  // Registers
  settings_t settings_q;
  settings_t settings_d;
  index_field_t coef_index_q;
  logic [IndexWidth-1:0] index_next;
  logic coef_active_q;
  cplx_coef_t [2*Points-1:0] banks;
  cplx_coef_t coef_rdata;

  // Monitors
  count_t sat_count_q;
  logic [CountWidth:0] sat_sum;
  logic window_first;
  logic window_last;
  power_log_t window_log;
  power_log_t window_log_q;
  window_count_t window_count_q;
  group_t [Groups-1:0] group_x_q;
  group_t [Groups-1:0] group_y_q;
  logic group_valid_q;
  logic group_last_q;
  total_t total_x_q;
  total_t total_y_q;
  logic total_valid_q;
  logic total_last_q;
  logic [PowerWidth:0] sum_x;
  logic [PowerWidth:0] sum_y;
  power_t accumulator_x_q;
  power_t accumulator_y_q;
  power_t power_x_q;
  power_t power_y_q;
  count_t power_count_q;

  // Ready after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
    end
  end

  // Unused byte offset and protection
  logic unused_inputs;
  assign unused_inputs = ^{apb_req_i.paddr[1:0], apb_req_i.pprot};

  // Address decode
  assign word = apb_req_i.paddr[ApbAddrWidth-1:2];

  always_comb begin
    read_only = 1'b0;
    unique case (word)
      WordId, WordStatus, WordBeatCount, WordSatCount, WordPowerX, WordPowerY, WordPowerCount: begin
        mapped = 1'b1;
        read_only = 1'b1;
      end
      WordCommand, WordChirp, WordEdge, WordPowerWindow, WordCoefIndex, WordCoefData: begin
        mapped = 1'b1;
      end
      default: begin
        mapped = 1'b0;
      end
    endcase
  end

  assign access_phase = apb_req_i.psel && apb_req_i.penable;
  assign access = access_phase && pready_q;
  assign write = access && apb_req_i.pwrite;
  assign read = access && !apb_req_i.pwrite;

  // Byte lanes with a low strobe keep their value
  for (genvar b = 0; b < 4; b++) begin : g_strobe
    assign write_mask[8*b+:8] = {8{apb_req_i.pstrb[b]}};
  end

  always_comb begin
    register_value = '0;
    unique case (word)
      WordChirp: begin
        register_value = settings_q.chirp;
      end
      WordEdge: begin
        register_value[EdgeWidth-1:0] = settings_q.band_edge;
      end
      WordPowerWindow: begin
        register_value[PowerLogWidth-1:0] = settings_q.power_log;
      end
      WordCoefIndex: begin
        register_value[IndexFieldWidth-1:0] = coef_index_q;
        register_value[CoefIndexActive] = coef_active_q;
      end
      default: begin
        register_value = '0;
      end
    endcase
  end

  assign write_data = (register_value & ~write_mask) | (apb_req_i.pwdata & write_mask);

  // Refusals. Command bits come only from a strobed byte.
  assign command = apb_req_i.pwdata[CommandBits-1:0] & {CommandBits{apb_req_i.pstrb[0]}};
  assign command_error = (command[CommandApply] && command[CommandGenerate]) ||
      ((command[CommandApply] || command[CommandGenerate]) && (busy_i || pending_i));
  assign index_in_bank = coef_index_q < index_field_t'(Points);

  always_comb begin
    coef_error = !index_in_bank;
    if (apb_req_i.pwrite) begin
      if (coef_active_q || apb_req_i.pstrb != 4'hf || busy_i || pending_i || !part_in_range(
              part_t'(apb_req_i.pwdata[CoefDataRe+:PartWidth])
          ) || !part_in_range(
              part_t'(apb_req_i.pwdata[CoefDataIm+:PartWidth])
          )) begin
        coef_error = 1'b1;
      end
    end else if (!coef_active_q && busy_i) begin
      coef_error = 1'b1;
    end
  end

  assign error = !mapped || (apb_req_i.pwrite && read_only) ||
      (apb_req_i.pwrite && word == WordCommand && command_error) ||
      (word == WordCoefData && coef_error);
  assign taken = access && !error;

  // Both banks through one multiplexer, shadow below active
  assign banks = {active_i, shadow_i};
  assign coef_rdata = banks[{coef_active_q, coef_index_q[IndexWidth-1:0]}];

  // Read data
  always_comb begin
    read_data = '0;
    unique case (word)
      WordId: begin
        read_data = IdValue;
      end
      WordChirp, WordEdge, WordPowerWindow, WordCoefIndex: begin
        read_data = register_value;
      end
      WordCoefData: begin
        read_data = coef_word(coef_rdata);
      end
      WordStatus: begin
        read_data[StatusBusy] = busy_i;
        read_data[StatusPending] = pending_i;
        read_data[StatusStarted] = started_i;
      end
      WordBeatCount: begin
        read_data = beat_count_i;
      end
      WordSatCount: begin
        read_data = sat_count_q;
      end
      WordPowerX: begin
        read_data = power_x_q;
      end
      WordPowerY: begin
        read_data = power_y_q;
      end
      WordPowerCount: begin
        read_data = power_count_q;
      end
      default: begin
        read_data = '0;
      end
    endcase
  end

  // Refused reads and writes read as zero
  always_comb begin
    apb_resp_o = '0;
    apb_resp_o.pready = pready_q;
    if (access) begin
      apb_resp_o.pslverr = error;
      apb_resp_o.prdata  = (read && !error) ? read_data : '0;
    end
  end

  // Settings
  always_comb begin
    settings_d = settings_q;
    if (write && taken) begin
      unique case (word)
        WordChirp: begin
          settings_d.chirp = write_data;
        end
        WordEdge: begin
          settings_d.band_edge = write_data[EdgeWidth-1:0];
        end
        WordPowerWindow: begin
          settings_d.power_log = write_data[PowerLogWidth-1:0];
        end
        default: begin
          settings_d = settings_q;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settings_q <= settings_reset(CFG);
    end else begin
      settings_q <= settings_d;
    end
  end

  assign settings_o = settings_q;

  // Coefficient index, stepping after each taken COEF_DATA access and wrapping from N - 1 to 0
  assign index_next = coef_index_q[IndexWidth-1:0] + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_index_q  <= '0;
      coef_active_q <= 1'b0;
    end else if (write && taken && word == WordCoefIndex) begin
      coef_index_q  <= write_data[IndexFieldWidth-1:0];
      coef_active_q <= write_data[CoefIndexActive];
    end else if (taken && word == WordCoefData) begin
      coef_index_q <= index_field_t'(index_next);
    end
  end

  // Coefficient writes and commands
  assign coef_write_o = write && taken && word == WordCoefData;
  assign coef_index_o = coef_index_q[IndexWidth-1:0];
  assign coef_wdata_o.re = coef_t'(apb_req_i.pwdata[CoefDataRe+:CoefWidth]);
  assign coef_wdata_o.im = coef_t'(apb_req_i.pwdata[CoefDataIm+:CoefWidth]);

  assign apply_o = write && taken && word == WordCommand && command[CommandApply];
  assign generate_o = write && taken && word == WordCommand && command[CommandGenerate];
  assign clear = write && taken && word == WordCommand && command[CommandClear];

  // Saturated components. A CLEAR in the cycle of a beat's count keeps that count. We select with CLEAR
  // after the adder instead of feeding it in, because CLEAR comes late from the address decode.
  assign sat_sum = {1'b0, sat_count_q} + (CountWidth + 1)'(saturated_count_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_count_q <= '0;
    end else if (saturated_valid_i && clear) begin
      sat_count_q <= count_t'(saturated_count_i);
    end else if (saturated_valid_i) begin
      sat_count_q <= sat_sum[CountWidth] ? '1 : sat_sum[CountWidth-1:0];
    end else if (clear) begin
      sat_count_q <= '0;
    end
  end

  // Power windows. The length is taken at each window's first beat, including a POWER_WINDOW write in that
  // cycle.
  assign window_first = window_count_q == '0;
  assign window_log = !window_first ? window_log_q :
      (settings_d.power_log > power_log_t'(PowerLogMax)) ? power_log_t'(PowerLogMax) :
      settings_d.power_log;
  assign window_last = window_count_q == window_end(window_log);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q <= '0;
      window_log_q   <= '0;
    end else if (accept_i) begin
      window_count_q <= window_last ? '0 : window_count_q + 1'b1;
      window_log_q   <= window_log;
    end
  end

  // Group sums in the acceptance cycle, then the beat's total
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
      group_last_q  <= 1'b0;
      total_valid_q <= 1'b0;
      total_last_q  <= 1'b0;
    end else begin
      group_valid_q <= accept_i;
      group_last_q  <= accept_i && window_last;
      total_valid_q <= group_valid_q;
      total_last_q  <= group_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_i) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        group_x_q[g] <= group_of(in_beat_i.x, g);
        group_y_q[g] <= group_of(in_beat_i.y, g);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_valid_q) begin
      total_x_q <= total_of(group_x_q);
      total_y_q <= total_of(group_y_q);
    end
  end

  // Window accumulator, and the three results together
  assign sum_x = (PowerWidth + 1)'(accumulator_x_q) + (PowerWidth + 1)'(total_x_q);
  assign sum_y = (PowerWidth + 1)'(accumulator_y_q) + (PowerWidth + 1)'(total_y_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accumulator_x_q <= '0;
      accumulator_y_q <= '0;
      power_x_q <= '0;
      power_y_q <= '0;
      power_count_q <= '0;
    end else if (total_valid_q) begin
      if (total_last_q) begin
        accumulator_x_q <= '0;
        accumulator_y_q <= '0;
        power_x_q <= sum_x[PowerWidth-1:0];
        power_y_q <= sum_y[PowerWidth-1:0];
        power_count_q <= power_count_q + 1'b1;
      end else begin
        accumulator_x_q <= sum_x[PowerWidth-1:0];
        accumulator_y_q <= sum_y[PowerWidth-1:0];
      end
    end
  end

  // Configuration
  if (Samples % GroupSamples != 0) begin : g_config_check
    $error("cpr_cd_regs: the samples of a beat must fill whole groups of eight");
  end

  // Assertions
`ifndef SYNTHESIS
  // No disable, because this checks reset itself
  // verilator lint_off SYNCASYNCNET
  // Checked from the edge after one in reset, because a two-state simulation that starts the synchronizer
  // low gives the flip-flops behind it no reset edge before the first clock
  a_pready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !apb_resp_o.pready);
  // verilator lint_on SYNCASYNCNET

  // The release edge is left out through $past, because the simulator evaluates the disable condition
  // after that edge has raised the reset
  a_pready_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> apb_resp_o.pready);
  a_response_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !access_phase |-> !apb_resp_o.pslverr && apb_resp_o.prdata == '0);
  a_actions_only_when_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply_o || generate_o || coef_write_o || clear |-> write && !error);
  a_commands_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(apply_o && generate_o));
  a_commands_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply_o || generate_o || coef_write_o |-> !busy_i && !pending_i);
  a_coef_write_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coef_write_o |-> !coef_active_q && index_in_bank && coef_wdata_o.re >= CoefMin &&
      coef_wdata_o.re <= CoefMax && coef_wdata_o.im >= CoefMin && coef_wdata_o.im <= CoefMax);
  a_refused_changes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access && error |=> $stable(
      settings_q
  ) && $stable(
      coef_index_q
  ) && $stable(
      coef_active_q
  ));
  a_settings_only_by_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write && taken) |-> settings_d == settings_q);
  a_sat_count_never_falls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear |=> sat_count_q >= $past(
      sat_count_q
  ));
  a_power_only_at_window_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(total_valid_q && total_last_q) |=> $stable(
      power_x_q
  ) && $stable(
      power_y_q
  ) && $stable(
      power_count_q
  ));
  a_power_sums_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      total_valid_q |-> !sum_x[PowerWidth] && !sum_y[PowerWidth]);
  a_window_log_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_log_q <= power_log_t'(PowerLogMax));
`endif

endmodule
