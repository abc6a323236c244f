// Pilot slots of the ingress with free inputs, for the slot order that the pilot judgement relies on
`include "cpr_typedef.svh"

module cpr_ingress_slots_fv #(
    parameter int unsigned Lanes = 48
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic                                                 advance_i,
    input logic                                                 in_valid_i,
    input logic                  [                   Lanes-1:0] frame_start_i,
    input logic                                                 apply_request_i,
    input logic                                                 pilot_spacing_64_i,
    input cpr_pkg::pilot_entry_t [cpr_pkg::PilotTableDepth-1:0] pilot_table_i
);

  import cpr_pkg::*;

  localparam cpr_cfg_t Cfg = '{lanes: Lanes, d_max: 16, gap_slack: 2, k_delay: 18};
  localparam int unsigned Slots = pilot_slots(Lanes);

  `CPR_TYPEDEF_IN_BEAT(in_beat_t, Lanes)
  `CPR_TYPEDEF_INFO(info_t, Lanes)

  in_beat_t in_beat;
  settings_t settings;
  info_t info;
  logic [Lanes-1:0] slot_lanes;
  logic slots_ok;

  always_comb begin
    in_beat = '0;
    in_beat.frame_start = frame_start_i;
    settings = SettingsReset;
    settings.pilot_spacing_64 = pilot_spacing_64_i;
    settings.pilot_table = pilot_table_i;
  end

  cpr_ingress #(
      .CFG(Cfg),
      .in_beat_t(in_beat_t),
      .info_t(info_t)
  ) u_ingress (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance_i),
      .in_valid_i(in_valid_i),
      .in_ready_o(),
      .in_beat_i(in_beat),
      .settings_i(settings),
      .apply_request_i(apply_request_i),
      .apply_tagged_o(),
      .restart_request_i(1'b0),
      .restart_tagged_o(),
      .sync_o(),
      .info_o(info),
      .x_o(),
      .y_o()
  );

  // Slots packed from slot 0, in rising lane order, inside the beat, and the same lanes as the mask
  always_comb begin
    slots_ok   = 1'b1;
    slot_lanes = '0;
    for (int s = 0; s < Slots; s++) begin
      if (info.slot[s].valid) begin
        slots_ok &= 32'(info.slot[s].lane) < Lanes;
        if (s > 0) begin
          slots_ok &= info.slot[s-1].valid && info.slot[s-1].lane < info.slot[s].lane;
        end
        for (int k = 0; k < Lanes; k++) begin
          if (32'(info.slot[s].lane) == k) begin
            slot_lanes[k] = 1'b1;
          end
        end
      end else begin
        slots_ok &= info.slot[s] == '0;
      end
    end
    slots_ok &= slot_lanes == info.pilot_mask;
  end

  // Properties for the prover, in the one-expression form it takes
`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      p_slots_ordered : assert (slots_ok);
      p_bubble_empty : assert (info.valid || info.pilot_mask == '0);
      c_full_slots : cover (info.slot[Slots-1].valid);
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
`ifndef FORMAL
  a_slots_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_ok);
  a_bubble_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !info.valid |-> info.pilot_mask == '0);
`endif
`endif

endmodule
