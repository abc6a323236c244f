// Input register, near tag, pilot counter and settings tags
//
// Each accepted beat is registered with its sideband, which tells whether it followed its predecessor
// closely enough to serve as look-ahead, which lanes carry pilots and what they should hold, and where a
// pending APPLY or RESTART takes over. The pilot counter keeps the lane of the next pilot of the running
// frame, counted from lane 0 of the next beat, and its pilot number. The lowest frame-start bit of a beat
// restarts the count at its lane, and pilots of the old count below that lane still stand. A restarted
// beat is treated as if no frame start had been seen before it.
module cpr_ingress #(
    parameter cpr_pkg::cpr_cfg_t CFG = cpr_pkg::CPR_CFG_DEFAULT,
    parameter type in_beat_t = cpr_beat_pkg::in_beat_t,
    parameter type info_t = cpr_beat_pkg::info_t
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               advance_i,
    input  logic                               in_valid_i,
    output logic                               in_ready_o,
    input  in_beat_t                           in_beat_i,
    input  cpr_pkg::settings_t                 settings_i,
    input  logic                               apply_request_i,
    output logic                               apply_tagged_o,
    input  logic                               restart_request_i,
    output logic                               restart_tagged_o,
    output logic                               sync_o,
    output info_t                              info_o,
    output cpr_pkg::cplx8_t    [CFG.lanes-1:0] x_o,
    output cpr_pkg::cplx8_t    [CFG.lanes-1:0] y_o
);

  import cpr_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned Slots = pilot_slots(Lanes);
  // Most pilots of one count in a beat
  localparam int unsigned RunPilots = (Lanes + 31) / 32;
  localparam int unsigned RunWidth = $clog2(RunPilots + 1);
  localparam int unsigned PositionWidth = LaneWidth + 2;
  localparam int unsigned IndexWidth = $clog2(PilotTableDepth);
  localparam int unsigned IdleLimit = CFG.gap_slack + 1;
  localparam int unsigned IdleWidth = $clog2(IdleLimit + 1);
  localparam int unsigned LaneIndexWidth = $clog2(Lanes);

  typedef logic [PositionWidth-1:0] position_t;
  typedef logic [IndexWidth-1:0] pilot_index_t;
  typedef logic [RunWidth-1:0] run_count_t;

  // Pilot spacing in lanes
  function automatic position_t spacing(logic spacing_64);
    return spacing_64 ? position_t'(64) : position_t'(32);
  endfunction

  logic accept;

  logic [IdleWidth-1:0] idle_q;
  logic near;

  logic frame_found;
  lane_t frame_lane;

  logic synced_q;
  logic synced;
  logic synced_d;
  position_t position_q;
  pilot_index_t index_q;
  logic spacing_64_q;
  pilot_entry_t [PilotTableDepth-1:0] table_q;

  logic tag_due;
  logic tag_symbol;
  logic estimator_due;
  logic estimator_pending_q;
  lane_t switch_lane;

  logic new_spacing_64;
  pilot_entry_t [RunPilots-1:0] new_entry;

  position_t old_limit;
  position_t [RunPilots-1:0] old_lane;
  logic [RunPilots-1:0] old_valid;
  position_t [RunPilots-1:0] new_lane;
  logic [RunPilots-1:0] new_valid;
  pilot_slot_t [Slots-1:0] old_slot;
  pilot_slot_t [Slots-1:0] new_slot;
  run_count_t old_count;
  pilot_slot_t [Slots-1:0] slot;
  logic [Lanes-1:0] pilot_mask;

  position_t run_start;
  pilot_index_t run_base;
  run_count_t run_count;
  position_t position_d;
  pilot_index_t index_d;

  info_t info_d;

  // Settings used by later units
  logic unused_settings;
  assign unused_settings = ^{
      settings_i.mod_16qam,
      settings_i.differential,
      settings_i.ring_inner,
      settings_i.ring_outer,
      settings_i.outer_shift,
      settings_i.slice_threshold,
      settings_i.lag,
      settings_i.u_shift,
      settings_i.delta,
      settings_i.loop_enable,
      settings_i.loop_gain,
      settings_i.keep_delta,
      settings_i.signal_threshold
  };

  // Handshake
  assign in_ready_o = advance_i;
  assign accept = in_valid_i && advance_i;

  // Idle cycles since the last accepted beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= IdleWidth'(IdleLimit);
    end else if (accept) begin
      idle_q <= '0;
    end else if (!in_valid_i && idle_q != IdleWidth'(IdleLimit)) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  assign near = idle_q <= IdleWidth'(CFG.gap_slack);

  // Restart tag
  // A restart forgets the frame before its beat, so the tag and pilot logic below reads synced rather
  // than synced_q. The request comes straight from a register, which keeps it off the pilot path.
  assign restart_tagged_o = accept && restart_request_i;
  assign synced = synced_q && !restart_request_i;

  // Lowest frame start
  always_comb begin
    frame_found = |in_beat_i.frame_start;
    frame_lane  = '0;
    for (int k = Lanes - 1; k >= 0; k--) begin
      if (in_beat_i.frame_start[k]) begin
        frame_lane = lane_t'(k);
      end
    end
  end

  // Apply tags
  assign tag_due = apply_request_i && (!synced || frame_found);
  assign tag_symbol = accept && tag_due;
  assign estimator_due = tag_due && (!synced || frame_lane == '0);
  assign switch_lane = synced ? frame_lane : '0;
  assign apply_tagged_o = tag_symbol;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estimator_pending_q <= 1'b0;
    end else if (accept) begin
      estimator_pending_q <= tag_due && !estimator_due;
    end
  end

  // Symbol settings of the frame that starts in this beat
  // These select on the tag without the handshake, which only gates the register, to keep advance_i
  // off the pilot path.
  assign new_spacing_64 = tag_due ? settings_i.pilot_spacing_64 : spacing_64_q;

  always_comb begin
    for (int i = 0; i < RunPilots; i++) begin
      new_entry[i] = tag_due ? settings_i.pilot_table[i] : table_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_64_q <= SettingsReset.pilot_spacing_64;
      table_q <= SettingsReset.pilot_table;
    end else if (tag_symbol) begin
      spacing_64_q <= settings_i.pilot_spacing_64;
      table_q <= settings_i.pilot_table;
    end
  end

  // Pilots of the old count, below the frame start
  assign old_limit = frame_found ? position_t'(frame_lane) : position_t'(Lanes);

  always_comb begin
    old_slot  = '0;
    old_count = '0;
    for (int i = 0; i < RunPilots; i++) begin
      old_lane[i]  = position_q + position_t'(i) * spacing(spacing_64_q);
      old_valid[i] = synced && old_lane[i] < old_limit;
      if (old_valid[i]) begin
        old_slot[i].valid = 1'b1;
        old_slot[i].lane = lane_t'(old_lane[i]);
        old_slot[i].value_y = table_q[index_q+pilot_index_t'(i)].y;
        old_slot[i].value_x = table_q[index_q+pilot_index_t'(i)].x;
        old_count = old_count + 1'b1;
      end
    end
  end

  // Pilots of the new count, from the frame start on
  always_comb begin
    new_slot = '0;
    for (int i = 0; i < RunPilots; i++) begin
      new_lane[i]  = position_t'(frame_lane) + position_t'(i) * spacing(new_spacing_64);
      new_valid[i] = frame_found && new_lane[i] < position_t'(Lanes);
      if (new_valid[i]) begin
        new_slot[i].valid = 1'b1;
        new_slot[i].lane = lane_t'(new_lane[i]);
        new_slot[i].value_y = new_entry[i].y;
        new_slot[i].value_x = new_entry[i].x;
      end
    end
  end

  // Slots in lane order, old pilots first
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot[s] = '0;
      for (int k = 0; k <= RunPilots; k++) begin
        if (old_count == run_count_t'(k)) begin
          if (s < k) begin
            slot[s] = old_slot[s];
          end else begin
            slot[s] = new_slot[s-k];
          end
        end
      end
    end
  end

  always_comb begin
    pilot_mask = '0;
    for (int i = 0; i < RunPilots; i++) begin
      for (int k = 0; k < Lanes; k++) begin
        if ((old_valid[i] && old_lane[i] == position_t'(k)) ||
            (new_valid[i] && new_lane[i] == position_t'(k))) begin
          pilot_mask[k] = 1'b1;
        end
      end
    end
  end

  // Next pilot after this beat
  assign run_start = frame_found ? position_t'(frame_lane) : position_q;
  assign run_base  = frame_found ? '0 : index_q;

  always_comb begin
    run_count = '0;
    for (int i = 0; i < RunPilots; i++) begin
      if (run_start + position_t'(i) * spacing(new_spacing_64) < position_t'(Lanes)) begin
        run_count = run_count + 1'b1;
      end
    end
    position_d = run_start + position_t'(run_count) * spacing(new_spacing_64) - position_t'(Lanes);
    index_d = run_base + pilot_index_t'(run_count);
  end

  assign synced_d = synced || frame_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_q <= 1'b0;
      position_q <= '0;
      index_q <= '0;
    end else if (accept) begin
      synced_q <= synced_d;
      position_q <= position_d;
      index_q <= index_d;
    end
  end

  assign sync_o = synced_q;

  // Output register
  // The register loads only when advancing, so in_valid_i stands for the handshake here and keeps the
  // heavily loaded advance_i off the pilot path.
  always_comb begin
    info_d = '0;
    info_d.valid = in_valid_i;
    info_d.sync = synced_q;
    if (in_valid_i) begin
      info_d.sync = synced_d;
      info_d.near_tag = near;
      info_d.restart = restart_request_i;
      info_d.sym_switch = tag_due;
      info_d.sym_switch_lane = tag_due ? switch_lane : '0;
      info_d.est_switch = estimator_due || estimator_pending_q;
      info_d.frame_start = in_beat_i.frame_start;
      info_d.pilot_mask = pilot_mask;
      info_d.slot = slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_o <= '0;
    end else if (advance_i) begin
      info_o <= info_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      x_o <= in_beat_i.x;
      y_o <= in_beat_i.y;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  function automatic logic [Slots-1:0] slot_valid_bits(pilot_slot_t [Slots-1:0] slots);
    for (int s = 0; s < Slots; s++) begin
      slot_valid_bits[s] = slots[s].valid;
    end
  endfunction

  // Reset itself is checked here, so this one has no disable
  // verilator lint_off SYNCASYNCNET
  a_no_accept_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !in_ready_o);
  // verilator lint_on SYNCASYNCNET

  a_ready_is_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o == advance_i);
  a_tag_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply_tagged_o |-> apply_request_i && in_valid_i && in_ready_o);
  a_tag_at_frame_start_when_synced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_tagged_o && synced |-> frame_found);
  a_restart_tag_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart_tagged_o |-> restart_request_i && in_valid_i && in_ready_o);
  a_restart_forgets_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart_tagged_o && !frame_found |=> !synced_q);
  a_no_request_while_estimator_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) estimator_pending_q |-> !apply_request_i);
  a_pilots_fit_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> $countones(
      old_valid
  ) + $countones(
      new_valid
  ) <= Slots);
  a_position_in_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) synced_q |-> position_q < spacing(
      spacing_64_q
  ));
  a_mask_needs_sync :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !info_o.sync |-> info_o.pilot_mask == '0);
  a_bubble_carries_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !info_o.valid |-> !info_o.sym_switch && !info_o.est_switch && !info_o.restart &&
          info_o.pilot_mask == '0);
  a_mask_counts_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      info_o.pilot_mask
  ) == $countones(
      slot_valid_bits(info_o.slot)
  ));

  for (genvar s = 0; s < Slots; s++) begin : g_slot_checks
    a_slot_in_lanes :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        info_o.slot[s].valid |-> 32'(info_o.slot[s].lane) < Lanes &&
            info_o.pilot_mask[LaneIndexWidth'(info_o.slot[s].lane)]);
    a_invalid_slot_is_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !info_o.slot[s].valid |-> info_o.slot[s] == '0);
    if (s + 1 < Slots) begin : g_pair
      a_slots_packed :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          info_o.slot[s+1].valid |-> info_o.slot[s].valid);
      a_slots_sorted :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          info_o.slot[s+1].valid |-> info_o.slot[s].lane < info_o.slot[s+1].lane);
    end
  end
`endif

endmodule
