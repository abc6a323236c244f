// APPLY, PENDING, BUSY and the bank load at the ports of the compensator's layout top
module cpr_cd_bank_fv
  import cpr_cd_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    in_valid_i,
    input  logic                    out_ready_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic                    pwrite_i,
    input  logic [            31:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    output logic                    in_ready_o,
    output logic                    out_valid_o,
    output logic                    pready_o
);

  localparam cpr_cd_cfg_t Cfg = CPR_CD_CFG_LAYOUT;
  localparam int unsigned Points = Cfg.points;
  localparam int unsigned IndexWidth = $clog2(Points);
  localparam int unsigned LoadDelay = load_delay(Cfg);
  localparam int unsigned BusyCycles = Points + GenerateLatency;
  localparam int unsigned AgeWidth = $clog2(LoadDelay + 1);
  localparam int unsigned BusyWidth = $clog2(BusyCycles + 1);
  localparam logic [ApbAddrWidth-3:0] CommandWord = 'h004 >> 2;
  localparam logic [ApbAddrWidth-3:0] StatusWord = 'h030 >> 2;
  localparam int unsigned CommandApply = 0;
  localparam int unsigned CommandGenerate = 1;
  localparam int unsigned StatusBusy = 0;
  localparam int unsigned StatusPending = 1;

  // Bins whose entries are checked: the first, the last and one with mixed index bits. Every bin has the
  // same logic, and checking a few keeps the other banks' flip-flops out of the proof.
  localparam int unsigned Checked = 3;
  typedef logic [Checked-1:0][IndexWidth-1:0] bins_t;
  localparam bins_t CheckedBins = {IndexWidth'(Points - 1), IndexWidth'(21), IndexWidth'(0)};

  typedef cplx_coef_t [Checked-1:0] entries_t;

  cpr_cd_beat_pkg::beat_layout_t in_beat;
  cpr_cd_beat_pkg::beat_layout_t out_beat;
  cpr_cd_beat_pkg::apb_req_t apb_req;
  cpr_cd_beat_pkg::apb_resp_t apb_resp;

  logic advance;
  logic accept;
  logic done;
  logic command_write;
  logic apply_asked;
  logic generate_asked;
  logic apply_taken;
  logic generate_taken;
  logic status_read;
  logic busy;
  logic pending;
  logic load;
  logic tag_entering;

  entries_t shadow;
  entries_t active;
  entries_t old_q;
  entries_t new_q;
  entries_t past_active_q;

  logic armed_q;
  logic [AgeWidth-1:0] age_q;
  logic load_due;
  logic past_load_q;
  logic past_valid_q;
  logic [BusyWidth-1:0] busy_left_q;
  logic busy_expected;
  logic stalled_q;
  logic beat_seen_q;
  logic generated_q;

  // Register traffic. The samples are zero, because no check reads the data path.
  always_comb begin
    apb_req = '0;
    apb_req.psel = psel_i;
    apb_req.penable = penable_i;
    apb_req.paddr = paddr_i;
    apb_req.pwrite = pwrite_i;
    apb_req.pwdata = pwdata_i;
    apb_req.pstrb = pstrb_i;
  end

  assign in_beat  = '0;
  assign pready_o = apb_resp.pready;

  cpr_cd_top_layout u_top (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(in_valid_i),
      .in_ready_o(in_ready_o),
      .in_beat_i(in_beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_beat_o(out_beat),
      .apb_req_i(apb_req),
      .apb_resp_o(apb_resp)
  );

  // Inside the top: the banks, BUSY, PENDING, the load and the slot entering the multiply
  always_comb begin
    for (int c = 0; c < Checked; c++) begin
      shadow[c] = u_top.u_top.shadow[CheckedBins[c]];
      active[c] = u_top.u_top.active[CheckedBins[c]];
    end
  end

  assign busy = u_top.u_top.busy;
  assign pending = u_top.u_top.pending;
  assign load = u_top.u_top.load;
  assign tag_entering = u_top.u_top.u_mult.advance_i && u_top.u_top.u_mult.info_i.apply;

  // The ingress is ready exactly in the advancing cycles
  assign advance = in_ready_o;
  assign accept = in_valid_i && in_ready_o;

  // Completed accesses
  assign done = psel_i && penable_i && apb_resp.pready;
  assign command_write = done && pwrite_i && paddr_i[ApbAddrWidth-1:2] == CommandWord && pstrb_i[0];
  assign apply_asked = command_write && pwdata_i[CommandApply];
  assign generate_asked = command_write && pwdata_i[CommandGenerate];
  assign apply_taken = apply_asked && !apb_resp.pslverr;
  assign generate_taken = generate_asked && !apb_resp.pslverr;
  assign status_read = done && !pwrite_i && paddr_i[ApbAddrWidth-1:2] == StatusWord;

  // Expected APPLY. The age counts advancing cycles from the first one at or after the write, and the load
  // falls at the end of the LoadDelay-th.
  assign load_due = armed_q && advance && age_q == AgeWidth'(LoadDelay - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      age_q <= '0;
      stalled_q <= 1'b0;
      beat_seen_q <= 1'b0;
    end else if (apply_taken) begin
      armed_q <= 1'b1;
      age_q <= AgeWidth'(advance);
      stalled_q <= !advance;
      beat_seen_q <= accept;
    end else if (armed_q) begin
      if (load_due) begin
        armed_q <= 1'b0;
      end else if (advance) begin
        age_q <= age_q + 1'b1;
      end
      stalled_q <= stalled_q || !advance;
      beat_seen_q <= beat_seen_q || accept;
    end
  end

  // Banks as they stood at the APPLY
  always_ff @(posedge clk_i) begin
    if (apply_taken) begin
      old_q <= active;
      new_q <= shadow;
    end
    past_active_q <= active;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      past_load_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      past_load_q <= load_due;
    end
  end

  // Expected BUSY
  assign busy_expected = busy_left_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_left_q <= '0;
      generated_q <= 1'b0;
    end else if (generate_taken) begin
      busy_left_q <= BusyWidth'(BusyCycles);
      generated_q <= 1'b1;
    end else if (busy_expected) begin
      busy_left_q <= busy_left_q - 1'b1;
    end
  end

  // Properties for the prover, in the one-expression form it takes
`ifdef FORMAL
  logic first_q = 1'b1;
  logic access_q = 1'b0;
  cpr_cd_beat_pkg::apb_req_t access_req_q = '0;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    access_q <= psel_i && !(penable_i && apb_resp.pready);
    access_req_q <= apb_req;
  end

  // Reset first, and the APB4 protocol: a setup cycle, then the access phase held until PREADY
  always_comb begin
    if (first_q) begin
      assume_reset_first : assume (!rst_ni);
    end
    assume_enable_in_select : assume (!penable_i || psel_i);
    assume_enable_after_setup : assume (access_q || !penable_i);
    if (access_q && rst_ni) begin
      assume_access_held :
      assume (psel_i && penable_i && paddr_i == access_req_q.paddr &&
              pwrite_i == access_req_q.pwrite && pwdata_i == access_req_q.pwdata &&
              pstrb_i == access_req_q.pstrb);
    end
  end

  always_comb begin
    if (rst_ni) begin
      p_busy_exact : assert (busy == busy_expected);
      p_pending_exact : assert (pending == armed_q);
      p_status_read : assert (!status_read || apb_resp.pslverr ||
                              (apb_resp.prdata[StatusBusy] == busy_expected &&
                               apb_resp.prdata[StatusPending] == armed_q));
      p_apply_refused :
      assert (!(command_write && (pwdata_i[CommandApply] || pwdata_i[CommandGenerate])) ||
              apb_resp.pslverr == ((pwdata_i[CommandApply] && pwdata_i[CommandGenerate]) ||
                                   busy_expected || armed_q));
      p_load_exact : assert (load == load_due);
      p_tag_enters_multiply : assert (tag_entering == load_due);
      p_shadow_held : assert (!armed_q || shadow == new_q);
      p_old_bank_until_load : assert (!armed_q || active == old_q);
      p_bank_changes_at_load : assert (!past_valid_q || past_load_q || active == past_active_q);
      p_bank_loaded : assert (!past_valid_q || !past_load_q || active == new_q);
      c_apply_in_stall : cover (apply_taken && !advance);
      c_apply_with_beat : cover (apply_taken && accept);
      c_load_after_stall : cover (load_due && stalled_q);
      c_load_input_idle : cover (load_due && !beat_seen_q);
      c_apply_refused_busy : cover (apply_asked && apb_resp.pslverr && busy_expected);
      c_apply_after_generate : cover (apply_taken && generated_q);
      c_refused_in_load_cycle : cover (apply_asked && load_due);
      c_bank_changed : cover (past_valid_q && past_load_q && active != past_active_q);
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
`ifndef FORMAL
  a_busy_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy == busy_expected);
  a_pending_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending == armed_q);
  a_status_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_read && !apb_resp.pslverr |->
      apb_resp.prdata[StatusBusy] == busy_expected && apb_resp.prdata[StatusPending] == armed_q);
  a_apply_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      command_write && (pwdata_i[CommandApply] || pwdata_i[CommandGenerate]) |->
      apb_resp.pslverr == ((pwdata_i[CommandApply] && pwdata_i[CommandGenerate]) ||
                           busy_expected || armed_q));
  a_load_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load == load_due);
  a_tag_enters_multiply :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_entering == load_due);
  a_shadow_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed_q |-> shadow == new_q);
  a_old_bank_until_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed_q |-> active == old_q);
  a_bank_changes_at_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid_q && !past_load_q |-> active == past_active_q);
  a_bank_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid_q && past_load_q |-> active == new_q);
`endif
`endif

endmodule
